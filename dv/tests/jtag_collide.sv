// =============================================================================
// jtag_collide.sv : APB and bridge accesses meeting on one register
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int unsigned OFFSETS = 24;
  localparam int unsigned MODES = 3;
  localparam int unsigned MODE_BOTH_WRITE = 0;
  localparam int unsigned MODE_APB_WRITE = 1;
  localparam int unsigned MODE_BRIDGE_WRITE = 2;
  localparam logic [11:0] TARGETS[4] = '{
      CFG_SETTLE_TIMEOUT_OFFSET,
      IRQ_EN_OFFSET,
      BIST_LIMIT_OFFSET,
      PE_DATA_OFFSET
  };

  // ---------------------------------------------------------------------------
  // Bus monitor
  // ---------------------------------------------------------------------------
  // The bridge request is seen on the register bus inside the top, which is
  // an interface instance. A waiting request is registered at the end of a
  // cycle without an APB setup phase and taken in the next cycle, which is
  // never the first access cycle of an APB transfer (section 11.1 of the
  // interface specification).
  longint unsigned clock_count;
  longint unsigned take_cycle;
  longint unsigned setup_cycle;
  int unsigned     takes;
  int unsigned     met_setup;
  int unsigned     take_in_first_access;
  int unsigned     held_free;
  bit              held_q;
  bit              setup_q;

  initial begin
    clock_count = 0;
    takes       = 0;
    met_setup   = 0;
    setup_cycle = 0;
    held_q      = 1'b0;
    setup_q     = 1'b0;
  end

  always @(posedge cbr_tb.clk) begin
    bit setup;
    bit held;
    clock_count++;
    setup = cbr_tb.psel === 1'b1 && cbr_tb.penable === 1'b0;
    held  = cbr_tb.dut.regbus.req_valid === 1'b1 && cbr_tb.dut.regbus.req_ready !== 1'b1;
    if (cbr_tb.dut.regbus.req_valid === 1'b1 && cbr_tb.dut.regbus.req_ready === 1'b1) begin
      take_cycle = clock_count;
      takes++;
      if (clock_count == setup_cycle + 1) take_in_first_access++;
    end
    if (setup) begin
      setup_cycle = clock_count;
      if (cbr_tb.dut.regbus.req_valid === 1'b1) met_setup++;
    end
    if (held && held_q && !setup_q) held_free++;
    held_q  = held;
    setup_q = setup;
  end

  // ---------------------------------------------------------------------------
  // One meeting
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] masked(input logic [11:0] addr, input logic [31:0] value);
    return value & REG_RW_MASK[cbr_tb.jtag_model.index_of(addr)];
  endfunction

  // The APB transfer starts a given number of clk cycles after the Update-DR
  // of the bridge request, so the sweep moves it across the take.
  task automatic meet(input int mode, input logic [11:0] addr, input int offset, input string tag);
    logic            [31:0] old_value;
    logic            [31:0] apb_value;
    logic            [31:0] bridge_value;
    logic            [31:0] apb_data;
    logic            [31:0] bridge_data;
    logic            [31:0] expected;
    logic                   slverr;
    bridge_status_e         status;
    longint unsigned        takes_before;
    bit                     bridge_later;

    cbr_tb.u_apb.read(addr, old_value, slverr);
    apb_value    = masked(addr, $urandom());
    bridge_value = masked(addr, ~apb_value);
    takes_before = takes;
    fork
      begin
        if (mode == MODE_APB_WRITE) cbr_tb.u_jtag.reg_request(1'b0, addr, '0);
        else cbr_tb.u_jtag.reg_request(1'b1, addr, bridge_value);
      end
      begin
        wait (cbr_tb.u_jtag.state == UPDATE_DR);
        @(negedge cbr_tb.tck);
        repeat (offset) @(posedge cbr_tb.clk);
        if (mode == MODE_BRIDGE_WRITE) cbr_tb.u_apb.read(addr, apb_data, slverr);
        else cbr_tb.u_apb.write(addr, apb_value, 4'hF, slverr);
        cbr_tb.check_eq(slverr, 1'b0, {tag, " APB accepted"});
      end
    join
    cbr_tb.u_jtag.settle();
    cbr_tb.check_eq(takes - takes_before, 1, {tag, " bridge request taken once"});
    // the APB request is carried out in the cycle after its setup phase
    bridge_later = take_cycle > setup_cycle + 1;
    cbr_tb.u_jtag.reg_result(bridge_data, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, {tag, " bridge DONE"});

    case (mode)
      MODE_BOTH_WRITE: expected = bridge_later ? bridge_value : apb_value;
      MODE_APB_WRITE: begin
        cbr_tb.check_eq(bridge_data, bridge_later ? apb_value : old_value, {tag, " bridge read"});
        expected = apb_value;
      end
      default: begin
        cbr_tb.check_eq(apb_data, bridge_later ? old_value : bridge_value, {tag, " APB read"});
        expected = bridge_value;
      end
    endcase
    cbr_tb.apb_check(addr, expected, {tag, " final value over APB"});
    cbr_tb.u_jtag.reg_read(addr, bridge_data, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, {tag, " read back DONE"});
    cbr_tb.check_eq(bridge_data, expected, {tag, " final value over the bridge"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int unsigned trial;

    cbr_tb.begin_test("jtag_collide");
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();
    take_in_first_access = 0;
    held_free            = 0;

    trial         = 0;
    for (int mode = 0; mode < MODES; mode++) begin
      for (int offset = 0; offset < OFFSETS; offset++) begin
        if (trial % 3 == 1) cbr_tb.u_jtag.set_drift(0.4ns);
        else cbr_tb.u_jtag.set_drift(0ns);
        meet(mode, TARGETS[trial%4], offset, $sformatf("mode %0d offset %0d", mode, offset));
        trial++;
      end
    end

    cbr_tb.check_eq(take_in_first_access, 0, "no bridge take in a first APB access cycle");
    cbr_tb.check_eq(held_free, 0, "no bridge request held past a cycle free of an APB setup phase");
    cbr_tb.check(met_setup > 0, $sformatf("%0d setup phases met a waiting request", met_setup));
    cbr_tb.measure("jtag_collide_same_cycle", real'(met_setup));
    cbr_tb.finish();
  end

endmodule
