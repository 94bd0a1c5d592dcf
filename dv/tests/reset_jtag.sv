// =============================================================================
// reset_jtag.sv : TAP clock and reset activity under system traffic
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // TAP pins
  // ---------------------------------------------------------------------------
  // TMS is random and TDI stays high, so the instruction register only ever
  // holds IDCODE or BYPASS and no register access is made. tdo must be low
  // whenever tdo_en is low. TCK runs near 50 MHz with a period that drifts
  // against clk.
  bit          jtag_running;
  int unsigned tap_faults;
  int unsigned trst_pulses;

  task automatic drive_tap(input int half_periods);
    for (int step = 0; step < half_periods && jtag_running; step++) begin
      case ($urandom_range(
          3
      ))
        0: #9.7ns;
        1: #9.9ns;
        2: #10.1ns;
        default: #10.3ns;
      endcase
      cbr_tb.tck = ~cbr_tb.tck;
      if (cbr_tb.tck == 1'b0) begin
        cbr_tb.tms = 1'($urandom);
        cbr_tb.tdi = 1'b1;
      end
      if ($urandom_range(40) == 0) begin
        cbr_tb.trst_n = ~cbr_tb.trst_n;
        if (cbr_tb.trst_n == 1'b0) trst_pulses++;
      end
    end
  endtask

  always @(negedge cbr_tb.clk) begin
    if (cbr_tb.rst_n === 1'b1 && cbr_tb.tdo_en !== 1'b1 && cbr_tb.tdo !== 1'b0) begin
      tap_faults++;
      $display("[%0t] tdo %b with tdo_en %b", $time, cbr_tb.tdo, cbr_tb.tdo_en);
    end
    if ($time != 0 && cbr_tb.trst_n === 1'b0 && cbr_tb.tdo_en !== 1'b0) begin
      tap_faults++;
      $display("[%0t] tdo_en %b with trst_n low", $time, cbr_tb.tdo_en);
    end
  end

  // ---------------------------------------------------------------------------
  // Traffic
  // ---------------------------------------------------------------------------
  logic [31:0] host_addrs[$];
  logic [31:0] irq_values[$];

  function automatic void plan_traffic(input int reads, input int accesses);
    host_addrs.delete();
    irq_values.delete();
    for (int index = 0; index < reads; index++) begin
      host_addrs.push_back(line_addr(
                           index % 2, index % 2 ? 33 : 22, $urandom_range(5), $urandom_range(3)));
    end
    for (int index = 0; index < accesses; index++) begin
      irq_values.push_back($urandom & cbr_regs_pkg::IRQ_EN_ECC_CORR_MASK);
    end
  endfunction

  // Host reads with exact latency from the model. Each read is a miss or a
  // hit of an idle bank, so TAP activity must not move a single cycle.
  task automatic host_traffic(input string tag);
    int cycles;
    foreach (host_addrs[index]) begin
      cbr_tb.host_read_check(host_addrs[index], tag, 1'b1, 3'd2, cycles);
    end
  endtask

  task automatic register_traffic(input string tag);
    logic [31:0] value;
    foreach (irq_values[index]) begin
      reg_write(cbr_regs_pkg::IRQ_EN_OFFSET, irq_values[index], tag);
      reg_read(cbr_regs_pkg::IRQ_EN_OFFSET, value, tag);
      cbr_tb.check_eq(value, irq_values[index], {tag, " IRQ_EN"});
      reg_read(cbr_regs_pkg::ID_OFFSET, value, tag);
      cbr_tb.check_eq(value, cbr_regs_pkg::ID_RESET, {tag, " ID"});
      reg_read(cbr_regs_pkg::STATUS_OFFSET, value, tag);
      cbr_tb.check_eq(value & cbr_regs_pkg::STATUS_BANK_READY_MASK,
                      cbr_regs_pkg::STATUS_BANK_READY_MASK, {tag, " banks stay ready"});
      reg_write(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, 32'(8 + index % 4), tag);
      reg_read(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, value, tag);
      cbr_tb.check_eq(value, 32'(8 + index % 4), {tag, " CFG_SETTLE_MIN"});
    end
  endtask

  // Host and register traffic at once. Returns the cycles the host reads
  // took in all.
  task automatic mixed_traffic(input bit with_tap, input string tag, output longint cycles);
    longint start;
    cbr_tb.wait_banks_idle();
    start = cbr_tb.cycle;
    jtag_running = with_tap;
    if (with_tap) begin
      fork
        drive_tap(1_000_000);
      join_none
    end
    fork
      begin
        host_traffic(tag);
        cycles = cbr_tb.cycle - start;
      end
      register_traffic(tag);
    join
    jtag_running = 1'b0;
    wait fork;
  endtask

  initial begin
    longint quiet_cycles;
    longint busy_cycles;

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("reset_jtag");
    cbr_tb.preload_sector_random(0, 22, 32'hA701);
    cbr_tb.preload_sector_random(1, 33, 32'hA702);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // the same seeded traffic without and with TAP activity
    for (int round = 0; round < 3; round++) begin
      plan_traffic(120, 30);
      mixed_traffic(1'b0, $sformatf("round %0d quiet", round), quiet_cycles);
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      mixed_traffic(1'b1, $sformatf("round %0d with TAP", round), busy_cycles);
      cbr_tb.check_eq(busy_cycles, quiet_cycles, $sformatf("round %0d host cycles", round));
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
    end

    cbr_tb.check(trst_pulses > 0, "trst_n was pulsed");
    cbr_tb.check_eq(tap_faults, 0, "tdo low while tdo_en is low");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
