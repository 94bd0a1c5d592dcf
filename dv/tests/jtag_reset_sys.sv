// =============================================================================
// jtag_reset_sys.sv : system reset alone against bridge requests
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int unsigned OFFSETS = 16;
  localparam int unsigned OFFSET_STEP = 2;
  localparam int unsigned RESET_CYCLES = 8;
  localparam int unsigned LONG_RESET = 6000;
  localparam int unsigned QUIET_TCK = 200;
  localparam logic [11:0] TARGET = CFG_SETTLE_MIN_OFFSET;

  // ---------------------------------------------------------------------------
  // Register bus monitor
  // ---------------------------------------------------------------------------
  // Takes are counted only with rst_n high, and separately from the last
  // release of rst_n on.
  int unsigned takes;
  int unsigned takes_since_release;
  int unsigned taken_count;

  initial begin
    takes               = 0;
    takes_since_release = 0;
  end

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.rst_n === 1'b1 && cbr_tb.dut.regbus.req_valid === 1'b1
        && cbr_tb.dut.regbus.req_ready === 1'b1) begin
      takes++;
      takes_since_release++;
    end
  end

  always @(posedge cbr_tb.rst_n) takes_since_release = 0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] target_value();
    logic [31:0] value;
    do value = $urandom() & CFG_SETTLE_MIN_VALUE_MASK; while (value == CFG_SETTLE_MIN_RESET);
    return value;
  endfunction

  task automatic ready_again();
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();
  endtask

  // ---------------------------------------------------------------------------
  // Request in flight at a system reset
  // ---------------------------------------------------------------------------
  // The reset falls a given number of clk cycles after the Update-DR. The
  // request is carried out before the reset or never.
  task automatic in_flight(input int offset, input string tag);
    logic           [31:0] value;
    logic           [31:0] data;
    bridge_status_e        status;
    int unsigned           takes_before;
    bit                    taken;

    value        = target_value();
    takes_before = takes;
    fork
      cbr_tb.u_jtag.reg_request(1'b1, TARGET, value);
      begin
        wait (cbr_tb.u_jtag.state == UPDATE_DR);
        @(negedge cbr_tb.tck);
        repeat (offset) @(posedge cbr_tb.clk);
        cbr_tb.reset_dut(RESET_CYCLES);
      end
    join
    taken = takes != takes_before;
    taken_count += taken;

    // APB access in the first cycle after the reset
    cbr_tb.apb_check(TARGET, CFG_SETTLE_MIN_RESET, {tag, " first APB read after the reset"});

    // nothing is carried out after the reset, even with tck running
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.check_eq(takes_since_release, 0, {tag, " no request after the reset"});
    cbr_tb.u_jtag.reg_result(data, status);
    cbr_tb.check_eq(data, 32'd0, {tag, " result data of a write"});
    if (taken) begin
      cbr_tb.check(status inside {BRIDGE_DONE, BRIDGE_SYS_RESET}, $sformatf(
                   "%s taken before the reset, status %0d", tag, status));
    end else begin
      cbr_tb.check_eq(status, BRIDGE_SYS_RESET, {tag, " not taken, status SYS_RESET"});
    end
    ready_again();
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.apb_check(TARGET, CFG_SETTLE_MIN_RESET, {tag, " value after the load, no replay"});
    cbr_tb.measure($sformatf("jtag_reset_sys_taken_%0d", offset), real'(taken));
  endtask

  // ---------------------------------------------------------------------------
  // Requests while the system is in reset and while the banks load
  // ---------------------------------------------------------------------------
  task automatic during_reset();
    logic           [31:0] value;
    logic           [31:0] data;
    bridge_status_e        status;

    value = target_value();
    fork
      cbr_tb.reset_dut(LONG_RESET);
      begin
        cbr_tb.u_jtag.idle(4);
        cbr_tb.u_jtag.read_idcode(data);
        cbr_tb.check_eq(data, cbr_tb.jtag_model.idcode(), "IDCODE during a system reset");
        cbr_tb.u_jtag.reg_write(TARGET, value, status);
        cbr_tb.check_eq(cbr_tb.rst_n, 1'b0, "bridge write inside the reset");
        cbr_tb.check_eq(status, BRIDGE_SYS_RESET, "bridge write during a system reset");
      end
    join
    ready_again();
    cbr_tb.apb_check(TARGET, CFG_SETTLE_MIN_RESET, "write during the reset not carried out");
  endtask

  task automatic during_load();
    logic           [31:0] value;
    bridge_status_e        status;

    value = target_value();
    cbr_tb.reset_dut(RESET_CYCLES);
    cbr_tb.u_jtag.reg_write(TARGET, value, status);
    if (cbr_tb.bank_ready !== {NUM_BANKS{1'b1}}) begin
      cbr_tb.check_eq(status, BRIDGE_SYS_RESET, "bridge write while the banks load");
      ready_again();
      cbr_tb.apb_check(TARGET, CFG_SETTLE_MIN_RESET, "write during the load not carried out");
    end else begin
      cbr_tb.check(1'b0, "banks ready before the bridge write ended, case not reached");
    end
  endtask

  // A system reset with no request in flight makes none, and the TCK side
  // keeps its last result
  task automatic no_request();
    logic           [31:0] data;
    bridge_status_e        status;
    int unsigned           takes_before;

    cbr_tb.u_jtag.reg_write(TARGET, target_value(), status);
    cbr_tb.check_eq(status, BRIDGE_DONE, "write before an idle reset");
    cbr_tb.u_jtag.settle();
    takes_before = takes;
    cbr_tb.reset_dut(RESET_CYCLES);
    ready_again();
    cbr_tb.u_jtag.idle(QUIET_TCK);
    cbr_tb.check_eq(takes, takes_before, "no request from a system reset alone");
    cbr_tb.u_jtag.reg_result(data, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, "last result kept over a system reset");
    cbr_tb.check_eq(data, 32'd0, "last result data of the write kept over a system reset");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic           [31:0] data;
    bridge_status_e        status;

    cbr_tb.begin_test("jtag_reset_sys");
    taken_count = 0;
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    ready_again();

    for (int offset = 0; offset < OFFSETS; offset++) begin
      if (offset % 2 == 1) cbr_tb.u_jtag.set_drift(0.5ns);
      else cbr_tb.u_jtag.set_drift(0ns);
      in_flight(OFFSET_STEP * offset, $sformatf("offset %0d", OFFSET_STEP * offset));
    end
    cbr_tb.check(
        taken_count > 0 && taken_count < OFFSETS, $sformatf(
        "%0d of %0d requests taken before the reset, both sides reached", taken_count, OFFSETS));
    during_reset();
    during_load();
    no_request();

    cbr_tb.u_jtag.reg_read(ID_OFFSET, data, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, "read at the end DONE");
    cbr_tb.check_eq(data, ID_RESET, "read at the end");
    cbr_tb.finish();
  end

endmodule
