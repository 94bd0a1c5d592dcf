// =============================================================================
// jtag_tap.sv : TAP states, instructions, IDCODE, BYPASS and TMS reset
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int unsigned CODES = 16;
  localparam int unsigned EXTRA_BITS = 12;
  localparam int unsigned PAUSE_AT = 11;
  localparam int unsigned PAUSE_CYCLES = 3;
  localparam logic [3:0] LAST_STATE = 4'd15;

  // ---------------------------------------------------------------------------
  // Scans with a chosen tdi
  // ---------------------------------------------------------------------------
  // Walks to a state with tdi held at a given level, so that a pass through
  // Shift-IR leaves a known instruction.
  task automatic walk(input tap_model_e target, input bit level);
    bit path[$];
    logic unused;
    cbr_tb.u_jtag.tms_path(cbr_tb.u_jtag.state, target, path);
    foreach (path[index]) cbr_tb.u_jtag.tick(path[index], level, unused);
  endtask

  // Shifts length + EXTRA_BITS bits, so the tail shows tdi coming back after
  // exactly the register length. The bits left in REG_ACCESS at Update-DR
  // are a read of ID, which changes nothing.
  task automatic check_length(input logic [3:0] code, input string tag);
    logic [63:0] pattern;
    logic [63:0] captured;
    logic [63:0] expected;
    int          length;
    length  = cbr_tb.jtag_model.dr_length(code);
    pattern = {$urandom(), $urandom()};
    if (code == IR_REG_ACCESS) begin
      for (int index = EXTRA_BITS; index < length + EXTRA_BITS; index++) pattern[index] = 1'b0;
    end
    cbr_tb.u_jtag.dr_scan(pattern, length + EXTRA_BITS, captured);
    for (int index = 0; index < EXTRA_BITS; index++) begin
      cbr_tb.check_eq(captured[length+index], pattern[index], $sformatf(
                      "%s tdi back after %0d bits, bit %0d", tag, length, index));
    end
    if (cbr_tb.jtag_model.is_bypass(code)) begin
      expected = cbr_tb.jtag_model.bypass_out(pattern, length + EXTRA_BITS);
      cbr_tb.check_eq(captured, expected, {tag, " BYPASS one-bit delay"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic check_idcode_after_reset(input string tag);
    logic [63:0] captured;
    cbr_tb.check_eq(cbr_tb.u_jtag.state, TEST_LOGIC_RESET, {tag, " model in reset"});
    cbr_tb.u_jtag.dr_scan('0, 32, captured);
    cbr_tb.check_eq(captured[31:0], cbr_tb.jtag_model.idcode(), {tag, " IDCODE"});
  endtask

  // Shift-IR with more bits than the register holds: 0001 first, then tdi
  // back after exactly four bits. The last four bits load BYPASS.
  task automatic check_ir_length(input string tag);
    logic [IR_W+EXTRA_BITS-1:0] pattern;
    logic [IR_W+EXTRA_BITS-1:0] captured;
    logic                       sampled;
    pattern = {IR_BYPASS, EXTRA_BITS'($urandom())};
    walk(SHIFT_IR, 1'b0);
    for (int index = 0; index < IR_W + EXTRA_BITS; index++) begin
      cbr_tb.u_jtag.tick(index == IR_W + EXTRA_BITS - 1, pattern[index], sampled);
      captured[index] = sampled;
    end
    cbr_tb.u_jtag.goto_state(RUN_TEST_IDLE);
    cbr_tb.check_eq(captured[IR_W-1:0], cbr_tb.jtag_model.ir_capture(), {tag, " Capture-IR"});
    cbr_tb.check_eq(captured[IR_W+EXTRA_BITS-1:IR_W], pattern[EXTRA_BITS-1:0], {
                    tag, " tdi back after four IR bits"});
    cbr_tb.check_eq(cbr_tb.u_jtag.ir_shadow, IR_BYPASS, {tag, " model holds BYPASS"});
    check_length(IR_BYPASS, {tag, " BYPASS loaded by the long shift"});
  endtask

  task automatic check_instructions(input string tag);
    logic [3:0] captured;
    for (int code = 0; code < CODES; code++) begin
      cbr_tb.u_jtag.ir_scan(4'(code), captured);
      cbr_tb.check_eq(captured, cbr_tb.jtag_model.ir_capture(), $sformatf(
                      "%s Capture-IR before code %h", tag, code));
      check_length(4'(code), $sformatf("%s code %h", tag, code));
    end
  endtask

  // IDCODE shifted with a stop in Pause-DR, through Exit2-DR
  task automatic check_pause(input string tag);
    logic [31:0] captured;
    logic        sampled;
    logic [ 3:0] unused;
    cbr_tb.u_jtag.ir_scan(IR_IDCODE, unused);
    walk(SHIFT_DR, 1'b0);
    for (int index = 0; index < 32; index++) begin
      cbr_tb.u_jtag.tick(index == PAUSE_AT || index == 31, 1'b0, sampled);
      captured[index] = sampled;
      if (index == PAUSE_AT) begin
        repeat (PAUSE_CYCLES) cbr_tb.u_jtag.tick_mode(1'b0);
        cbr_tb.u_jtag.tick_mode(1'b1);
        cbr_tb.u_jtag.tick_mode(1'b0);
        cbr_tb.check_eq(cbr_tb.u_jtag.state, SHIFT_DR, {tag, " back in Shift-DR"});
      end
    end
    cbr_tb.u_jtag.goto_state(RUN_TEST_IDLE);
    cbr_tb.check_eq(captured, cbr_tb.jtag_model.idcode(), {tag, " IDCODE across Pause-DR"});
  endtask

  // Five TMS-high cycles from every state. BYPASS is loaded first, so only
  // a real Test-Logic-Reset brings IDCODE back.
  task automatic check_tms_reset(input string tag);
    logic       [3:0] unused;
    tap_model_e       start;
    for (int target = 0; target <= LAST_STATE; target++) begin
      start = tap_model_e'(target);
      cbr_tb.u_jtag.ir_scan(IR_BYPASS, unused);
      if (start == UPDATE_IR) walk(SHIFT_IR, 1'b1);
      walk(start, 1'b1);
      cbr_tb.check_eq(cbr_tb.u_jtag.state, start, {tag, " reached ", start.name()});
      cbr_tb.u_jtag.reset_tap();
      check_idcode_after_reset({tag, " five TMS high from ", start.name()});
    end
  endtask

  task automatic run_all(input string tag);
    cbr_tb.u_jtag.trst_pulse();
    check_idcode_after_reset({tag, " after trst_n"});
    check_instructions(tag);
    check_ir_length(tag);
    check_pause(tag);
    check_tms_reset(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_tb.begin_test("jtag_tap");
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // 50 MHz, fixed phase
    cbr_tb.u_jtag.set_period(20ns);
    cbr_tb.u_jtag.set_drift(0ns);
    run_all("50 MHz");

    // just under 50 MHz with the phase wandering against clk
    cbr_tb.u_jtag.set_period(21ns);
    cbr_tb.u_jtag.set_drift(0.5ns);
    run_all("50 MHz drifting");

    // slow tck
    cbr_tb.u_jtag.set_period(310ns);
    cbr_tb.u_jtag.set_drift(40ns);
    run_all("slow drifting");

    for (int state = 0; state <= LAST_STATE; state++) begin
      cbr_tb.check(cbr_tb.u_jtag.visited[state], $sformatf("state %0d visited", state));
    end
    cbr_tb.finish();
  end

endmodule
