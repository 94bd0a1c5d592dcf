// =============================================================================
// cbr_jtag_bfm.sv : JTAG master with its own TAP checker
// =============================================================================

module cbr_jtag_bfm (
    input  logic clk,
    output logic tck,
    output logic trst_n,
    output logic tms,
    output logic tdi,
    input  logic tdo,
    input  logic tdo_en
);
  import cbr_pkg::*;
  import cbr_ref_jtag_pkg::*;

  // ---------------------------------------------------------------------------
  // Register layout
  // ---------------------------------------------------------------------------
  localparam int unsigned MAX_DR_W = 64;
  localparam int unsigned RESULT_STATUS_LSB = 32;
  localparam int unsigned WRITE_FLAG_BIT = 42;
  localparam longint unsigned SETTLE_TCK = 4;
  localparam longint unsigned SETTLE_CLK = 12;
  localparam int unsigned RESULT_POLLS = 64;
  localparam realtime PERIOD_DEFAULT = 20ns;
  localparam int unsigned PRINTED_ERRORS = 20;
  localparam int unsigned RESET_EDGES = 8;

  // A read of the last word is never handed over, so a scan that only
  // fetches a result shifts it.
  localparam logic [REG_WORD_W-1:0] POLL_WORD = '1;

  // ---------------------------------------------------------------------------
  // Settings and bookkeeping
  // ---------------------------------------------------------------------------
  realtime                    period = PERIOD_DEFAULT;
  realtime                    drift = 0ns;
  int                         protocol_errors = 0;
  longint unsigned            rising_edges = 0;
  longint unsigned            falling_edges = 0;
  int unsigned                requests = 0;
  int unsigned                poll_scans = 0;
  bit                         verbose;

  tap_model_e                 state = TEST_LOGIC_RESET;
  logic            [IR_W-1:0] ir_shadow = IR_IDCODE;
  bit                         visited                  [TAP_STATES];

  longint unsigned            update_edge;
  longint unsigned            clk_edges;
  longint unsigned            update_clk;

  // trst_n falls just after time 0, so that a design started from a random
  // state sees the edge of its asynchronous reset.
  initial begin
    tck     = 1'b0;
    trst_n  = 1'bx;
    tms     = 1'b1;
    tdi     = 1'b0;
    verbose = $test$plusargs("verbose");
    foreach (visited[index]) visited[index] = 1'b0;
    clk_edges   = 0;
    update_edge = 0;
    update_clk  = 0;
    #1ps;
    trst_n = 1'b0;
  end

  always @(posedge clk) clk_edges++;

  // Only the first errors are printed, because a dead TAP fails every edge.
  function automatic void fail(input string message);
    protocol_errors++;
    if (protocol_errors <= PRINTED_ERRORS) $display("[%0t] JTAG ERROR %s", $time, message);
    if (protocol_errors == PRINTED_ERRORS)
      $display("[%0t] JTAG further errors only counted", $time);
  endfunction

  // ---------------------------------------------------------------------------
  // Navigation
  // ---------------------------------------------------------------------------
  function automatic bit shifting(input tap_model_e current);
    return current == SHIFT_IR || current == SHIFT_DR;
  endfunction

  // Shortest TMS sequence between two states, found breadth first
  function automatic void tms_path(input tap_model_e from, input tap_model_e target,
                                   output bit path[$]);
    tap_model_e queue     [         $];
    int         parent    [TAP_STATES];
    bit         parent_tms[TAP_STATES];
    tap_model_e current;
    tap_model_e following;
    int         walk;
    foreach (parent[index]) parent[index] = -2;
    parent[from] = -1;
    queue.push_back(from);
    while (queue.size() > 0 && parent[target] == -2) begin
      current = queue.pop_front();
      for (int mode = 0; mode < 2; mode++) begin
        following = next_state(current, 1'(mode));
        if (parent[following] == -2) begin
          parent[following]     = int'(current);
          parent_tms[following] = 1'(mode);
          queue.push_back(following);
        end
      end
    end
    path.delete();
    walk = int'(target);
    while (walk != int'(from)) begin
      path.push_front(parent_tms[walk]);
      walk = parent[walk];
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Pin checks
  // ---------------------------------------------------------------------------
  // The model follows TMS at every rising edge and keeps its own copy of the
  // instruction. tdo_en must show the state of the last rising edge from the
  // falling edge after it.
  logic [IR_W-1:0] ir_shift;

  always @(posedge tck or negedge trst_n) begin
    if (trst_n !== 1'b1) begin
      state = TEST_LOGIC_RESET;
      ir_shadow = IR_IDCODE;
    end else begin
      rising_edges++;
      if (tdo_en !== shifting(state)) fail($sformatf("tdo_en %b in %s", tdo_en, state.name()));
      if (tdo_en === 1'b0 && tdo !== 1'b0) fail($sformatf("tdo %b while tdo_en is low", tdo));
      if (tdo_en === 1'b1 && $isunknown(tdo)) fail("tdo unknown while shifting");
      if (state == CAPTURE_IR) ir_shift = IR_CAPTURE;
      if (state == SHIFT_IR) ir_shift = {tdi, ir_shift[IR_W-1:1]};
      state = next_state(state, tms);
      visited[state] = 1'b1;
      if (state == TEST_LOGIC_RESET) ir_shadow = IR_IDCODE;
    end
  end

  always @(negedge tck) begin
    if (trst_n === 1'b1) begin
      falling_edges++;
      if (state == UPDATE_IR) ir_shadow = ir_shift;
      if (state == UPDATE_DR && ir_shadow == IR_REG_ACCESS) begin
        update_edge = rising_edges;
        update_clk  = clk_edges;
      end
    end
  end

  // tdo and tdo_en move only in the low phase of tck, or at once when trst_n
  // is asserted.
  always @(tdo or tdo_en) begin
    if ($time > 0 && tck === 1'b1 && trst_n === 1'b1) begin
      fail($sformatf("tdo %b tdo_en %b changed while tck is high", tdo, tdo_en));
    end
  end

  // ---------------------------------------------------------------------------
  // Clock
  // ---------------------------------------------------------------------------
  task automatic set_period(input realtime value);
    period = value;
  endtask

  // Each half period is stretched or shortened by up to this amount, so the
  // phase of tck against clk wanders.
  task automatic set_drift(input realtime amount);
    drift = amount;
  endtask

  function automatic realtime half_period();
    realtime half;
    half = period / 2.0;
    if (drift > 0ns) half = half - drift + (2.0 * drift * real'($urandom_range(1000)) / 1000.0);
    if (half < 1ns) half = 1ns;
    return half;
  endfunction

  // One tck cycle. tms and tdi are driven in the low phase, tdo is sampled
  // at the rising edge, and the task returns at the falling edge.
  task automatic tick(input bit mode, input bit data, output logic sampled);
    tms = mode;
    tdi = data;
    #(half_period());
    sampled = tdo;
    tck = 1'b1;
    #(half_period());
    tck = 1'b0;
  endtask

  task automatic tick_mode(input bit mode);
    logic unused;
    tick(mode, 1'b0, unused);
  endtask

  task automatic idle(input int cycles);
    goto_state(RUN_TEST_IDLE);
    repeat (cycles) tick_mode(1'b0);
  endtask

  // ---------------------------------------------------------------------------
  // Resets and navigation
  // ---------------------------------------------------------------------------
  // trst_n is released in the low phase of tck. TMS stays high for the two
  // rising edges the reset synchronizer may still swallow.
  // tck makes eight rising edges while trst_n is low, as power-up needs
  // with rst_n low, so the bridge toggles start equal.
  task automatic trst_pulse(input realtime width = 30ns);
    trst_assert();
    #(width);
    repeat (RESET_EDGES) tick_mode(1'b1);
    if (tdo_en !== 1'b0 || tdo !== 1'b0) fail($sformatf("tdo_en %b tdo %b in trst_n", tdo_en, tdo));
    trst_release();
  endtask

  // Asserts trst_n at once, wherever a scan stands
  task automatic trst_assert();
    tms    = 1'b1;
    trst_n = 1'b0;
  endtask

  task automatic trst_release();
    tms    = 1'b1;
    trst_n = 1'b1;
    repeat (2) tick_mode(1'b1);
  endtask

  task automatic reset_tap();
    repeat (5) tick_mode(1'b1);
    if (state != TEST_LOGIC_RESET) fail("model not in Test-Logic-Reset after five TMS-high cycles");
  endtask

  task automatic goto_state(input tap_model_e target);
    bit path[$];
    tms_path(state, target, path);
    foreach (path[index]) tick_mode(path[index]);
  endtask

  // ---------------------------------------------------------------------------
  // Scans
  // ---------------------------------------------------------------------------
  // Shifts an instruction, least significant bit first, and ends in
  // Run-Test/Idle. captured holds what Capture-IR loaded.
  task automatic ir_scan(input logic [IR_W-1:0] code, output logic [IR_W-1:0] captured);
    logic sampled;
    goto_state(SHIFT_IR);
    for (int index = 0; index < IR_W; index++) begin
      tick(index == IR_W - 1, code[index], sampled);
      captured[index] = sampled;
    end
    goto_state(RUN_TEST_IDLE);
  endtask

  // Shifts length bits of a data register and ends in Run-Test/Idle, through
  // Update-DR.
  task automatic dr_scan(input logic [MAX_DR_W-1:0] bits, input int length,
                         output logic [MAX_DR_W-1:0] captured);
    logic sampled;
    captured = '0;
    goto_state(SHIFT_DR);
    for (int index = 0; index < length; index++) begin
      tick(index == length - 1, bits[index], sampled);
      captured[index] = sampled;
    end
    goto_state(RUN_TEST_IDLE);
  endtask

  task automatic select(input logic [IR_W-1:0] code);
    logic [IR_W-1:0] captured;
    if (ir_shadow != code || state == TEST_LOGIC_RESET) ir_scan(code, captured);
  endtask

  // ---------------------------------------------------------------------------
  // Register bridge
  // ---------------------------------------------------------------------------
  logic [MAX_DR_W-1:0] last_captured;

  function automatic logic [MAX_DR_W-1:0] request_bits(input bit write, input logic [11:0] addr,
                                                       input logic [31:0] data);
    logic [MAX_DR_W-1:0] bits;
    bits                 = '0;
    bits[31:0]           = data;
    bits[41:32]          = addr[11:2];
    bits[WRITE_FLAG_BIT] = write;
    return bits;
  endfunction

  // One request: REG_ACCESS is loaded only when another instruction is in
  // force, then the request is shifted and handed over at Update-DR.
  task automatic reg_request(input bit write, input logic [11:0] addr, input logic [31:0] data);
    select(IR_REG_ACCESS);
    dr_scan(request_bits(write, addr, data), REG_ACCESS_DR_W, last_captured);
    requests++;
    if (verbose)
      $display("[%0t] JTAG request %s %h %h", $time, write ? "write" : "read", addr, data);
  endtask

  // Idles in Run-Test/Idle until four tck periods and 12 clk periods have
  // passed since the last request.
  task automatic settle();
    goto_state(RUN_TEST_IDLE);
    while (rising_edges < update_edge + SETTLE_TCK || clk_edges < update_clk + SETTLE_CLK) begin
      tick_mode(1'b0);
    end
  endtask

  // Captures the result of the previous request and shifts in the poll.
  task automatic reg_result(output logic [31:0] data, output bridge_status_e status);
    logic [MAX_DR_W-1:0] captured;
    select(IR_REG_ACCESS);
    dr_scan(request_bits(1'b0, {POLL_WORD, 2'b00}, '0), REG_ACCESS_DR_W, captured);
    poll_scans++;
    data   = captured[31:0];
    status = bridge_status_e'(captured[RESULT_STATUS_LSB+:2]);
    if (captured[REG_ACCESS_DR_W-1:34] !== '0) begin
      fail($sformatf("REG_ACCESS capture bits 42:34 = %h", captured[REG_ACCESS_DR_W-1:34]));
    end
  endtask

  // Request, then capture until the status is not BUSY. A first capture
  // after the settle time must not be BUSY.
  task automatic reg_access(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                            output logic [31:0] rdata, output bridge_status_e status);
    int polls;
    reg_request(write, addr, wdata);
    settle();
    reg_result(rdata, status);
    if (status == BRIDGE_BUSY) fail($sformatf("BUSY after the settle time at %h", addr));
    polls = 1;
    while (status == BRIDGE_BUSY && polls < RESULT_POLLS) begin
      reg_result(rdata, status);
      polls++;
    end
    if (status == BRIDGE_BUSY) fail($sformatf("still BUSY after %0d captures at %h", polls, addr));
  endtask

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data,
                           output bridge_status_e status);
    logic [31:0] unused;
    reg_access(1'b1, addr, data, unused, status);
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data,
                          output bridge_status_e status);
    reg_access(1'b0, addr, '0, data, status);
  endtask

  // ---------------------------------------------------------------------------
  // Identification and status
  // ---------------------------------------------------------------------------
  task automatic read_idcode(output logic [31:0] value);
    logic [MAX_DR_W-1:0] captured;
    select(IR_IDCODE);
    dr_scan('0, IDCODE_DR_W, captured);
    value = captured[31:0];
  endtask

  task automatic read_status(output logic [31:0] value);
    logic [MAX_DR_W-1:0] captured;
    select(IR_STATUS);
    dr_scan('0, STATUS_DR_W, captured);
    value = captured[31:0];
  endtask

endmodule
