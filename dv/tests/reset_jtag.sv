// =============================================================================
// reset_jtag.sv : TAP activity and resets under system traffic
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int unsigned ROUNDS = 3;
  localparam int unsigned SYSTEM_RESETS = 6;
  localparam int unsigned BYPASS_BITS = 16;
  localparam logic [31:0] UPPER_MASK = 32'hFFFF_E000;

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
  // TAP activity
  // ---------------------------------------------------------------------------
  // Every operation checks its own result. A bridge read made while the
  // system was in reset or loading may end SYS_RESET.
  bit          jtag_running;
  int unsigned operations;
  int unsigned trst_pulses;

  task automatic tap_operation();
    logic           [31:0] value;
    logic           [63:0] pattern;
    logic           [63:0] captured;
    logic           [ 3:0] unused;
    bridge_status_e        status;
    bit                    system_up;

    case ($urandom_range(
        5
    ))
      0: begin
        cbr_tb.u_jtag.read_idcode(value);
        cbr_tb.check_eq(value, cbr_tb.jtag_model.idcode(), "IDCODE under traffic");
      end
      1: begin
        cbr_tb.u_jtag.ir_scan(IR_BYPASS, unused);
        pattern = {$urandom(), $urandom()};
        cbr_tb.u_jtag.dr_scan(pattern, BYPASS_BITS, captured);
        cbr_tb.check_eq(captured[BYPASS_BITS-1:0], cbr_tb.jtag_model.bypass_out(pattern, BYPASS_BITS
                        ) & 64'hFFFF, "BYPASS under traffic");
      end
      2: begin
        cbr_tb.u_jtag.read_status(value);
        cbr_tb.check_eq(value & UPPER_MASK, 32'd0, "STATUS bits 31:13 under traffic");
      end
      3: begin
        system_up = cbr_tb.rst_n === 1'b1 && cbr_tb.bank_ready === {NUM_BANKS{1'b1}};
        cbr_tb.u_jtag.reg_read(cbr_regs_pkg::ID_OFFSET, value, status);
        system_up &= cbr_tb.rst_n === 1'b1 && cbr_tb.bank_ready === {NUM_BANKS{1'b1}};
        if (status == BRIDGE_DONE) cbr_tb.check_eq(value, cbr_regs_pkg::ID_RESET, "bridge ID");
        if (system_up) cbr_tb.check_eq(status, BRIDGE_DONE, "bridge ID read DONE");
        else cbr_tb.check(status inside {BRIDGE_DONE, BRIDGE_SYS_RESET}, "bridge ID read status");
      end
      4: begin
        cbr_tb.u_jtag.trst_pulse();
        trst_pulses++;
      end
      default: cbr_tb.u_jtag.reset_tap();
    endcase
    operations++;
  endtask

  task automatic drive_tap();
    while (jtag_running) begin
      if ($urandom_range(3) == 0) cbr_tb.u_jtag.set_period(20ns);
      else cbr_tb.u_jtag.set_period(20ns + 1ns * $urandom_range(60));
      cbr_tb.u_jtag.set_drift(0.5ns);
      tap_operation();
    end
  endtask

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
        drive_tap();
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

  // System resets at random moments with the TAP busy. The APB read in the
  // first cycle after each one and the TAP results must be unaffected.
  task automatic resets_under_tap();
    int cycles;
    jtag_running = 1'b1;
    fork
      drive_tap();
    join_none
    for (int index = 0; index < SYSTEM_RESETS; index++) begin
      cbr_tb.wait_cycles($urandom_range(3000, 200));
      cbr_tb.reset_dut($urandom_range(40, 4));
      cbr_tb.apb_check(cbr_regs_pkg::ID_OFFSET, cbr_regs_pkg::ID_RESET, $sformatf(
                       "ID in the first cycle after system reset %0d", index));
      cbr_tb.wait_bank_ready();
      cbr_tb.jtag_model.banks_ready();
      cbr_tb.wait_banks_idle();
      cbr_tb.host_read_check(line_addr(1, 33, index % 5, 0), $sformatf(
                             "host read after system reset %0d", index), 1'b1, 3'd2, cycles);
    end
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
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();
    operations  = 0;
    trst_pulses = 0;

    // the same seeded traffic without and with TAP activity
    for (int round = 0; round < ROUNDS; round++) begin
      plan_traffic(120, 30);
      mixed_traffic(1'b0, $sformatf("round %0d quiet", round), quiet_cycles);
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      cbr_tb.jtag_model.banks_ready();
      mixed_traffic(1'b1, $sformatf("round %0d with TAP", round), busy_cycles);
      cbr_tb.check_eq(busy_cycles, quiet_cycles, $sformatf("round %0d host cycles", round));
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      cbr_tb.jtag_model.banks_ready();
    end
    resets_under_tap();

    cbr_tb.check(trst_pulses > 0, "trst_n was pulsed");
    cbr_tb.check(operations > 20, $sformatf("%0d TAP operations", operations));
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
