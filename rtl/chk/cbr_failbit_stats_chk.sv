// =============================================================================
// cbr_failbit_stats_chk.sv : fail-bit statistics assertions and bind
// =============================================================================

module cbr_failbit_stats_chk
  import cbr_pkg::*;
#(
    localparam int unsigned QUOTIENT_W   = FRAC_W + 1,
    localparam int unsigned NUMERATOR_W  = 2 * FRAC_W + 1,
    localparam int unsigned LINE_COUNT_W = $clog2(CODE_W + 1)
) (
    input logic clk,
    input logic rst_n,

    input logic      fail_valid,
    input codeword_t fail_program_bits,
    input codeword_t fail_erase_bits,

    input logic                    line_valid,
    input logic [LINE_COUNT_W-1:0] line_program,
    input logic [LINE_COUNT_W-1:0] line_erase,

    input logic        count_clear,
    input logic        busy,
    input fail_count_t count_program,
    input fail_count_t count_erase,

    input logic                           log_clear,
    input logic                           log_write,
    input logic            [SCAN_LOG_W:0] log_count,
    input scan_log_entry_t                log_q    [SCAN_LOG],

    input logic                          div_start,
    input logic        [NUMERATOR_W-1:0] div_numerator,
    input fail_count_t                   div_denominator,
    input logic                          div_busy,
    input logic                          div_done,
    input logic        [ QUOTIENT_W-1:0] div_quotient
);

  // Popcount pipeline depth from the fail bits to the line totals
  localparam int unsigned TREE_STAGES = 3;
  localparam logic [QUOTIENT_W-1:0] QUOTIENT_MAX = QUOTIENT_W'(1 << FRAC_W);

  // ---------------------------------------------------------------------------
  // Independent popcount and quotient
  // ---------------------------------------------------------------------------
  logic        [TREE_STAGES-1:0][LINE_COUNT_W-1:0] expected_program;
  logic        [TREE_STAGES-1:0][LINE_COUNT_W-1:0] expected_erase;
  logic        [NUMERATOR_W-1:0]                   numerator;
  fail_count_t                                     denominator;

  always_ff @(posedge clk) begin
    expected_program[0] <= LINE_COUNT_W'($countones(fail_program_bits));
    expected_erase[0]   <= LINE_COUNT_W'($countones(fail_erase_bits));
    for (int stage = 1; stage < TREE_STAGES; stage++) begin
      expected_program[stage] <= expected_program[stage-1];
      expected_erase[stage]   <= expected_erase[stage-1];
    end
  end

  always_ff @(posedge clk) begin
    if (div_start) begin
      numerator   <= div_numerator;
      denominator <= div_denominator;
    end
  end

  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Counts
  // ---------------------------------------------------------------------------
  a_fail_disjoint :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && fail_valid |->
      (fail_program_bits & fail_erase_bits) == '0)
  else $error("a cell counted as both a program and an erase fail");

  a_line_popcount :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && line_valid |->
      line_program == expected_program[TREE_STAGES-1] && line_erase == expected_erase[TREE_STAGES-1])
  else $error("adder tree total differs from the fail-bit popcount");

  a_line_cells :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && line_valid |->
      (LINE_COUNT_W + 1)'(line_program) + (LINE_COUNT_W + 1)'(line_erase) <= (LINE_COUNT_W + 1)'(CODE_W))
  else $error("more fails than cells in a line");

  a_no_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && line_valid && !count_clear |->
      (FAIL_W + 1)'(count_program) + (FAIL_W + 1)'(line_program) < (FAIL_W + 1)'(1 << FAIL_W) &&
      (FAIL_W + 1)'(count_erase) + (FAIL_W + 1)'(line_erase) < (FAIL_W + 1)'(1 << FAIL_W))
  else $error("fail-count accumulator wrapped");

  a_clear_empty :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && count_clear |-> !busy)
  else $error("accumulators cleared with a line in the adder tree");

  a_log_room :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && log_write |->
      !log_count[SCAN_LOG_W] && !log_clear)
  else $error("step log written while full or cleared");

  a_log_after_pass :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && log_write |-> !busy)
  else $error("step log written with a line still counting");

  // Slots at and past log_count read as zero, so a stray write there never
  // reaches the port. Every slot is held here instead, because its write
  // enable also gates the clock of its flops.
  scan_log_entry_t log_before[SCAN_LOG];

  always_ff @(posedge clk) log_before <= log_q;

  for (genvar slot = 0; slot < SCAN_LOG; slot++) begin : g_log_slot
    localparam logic [SCAN_LOG_W:0] SLOT = (SCAN_LOG_W + 1)'(slot);

    a_log_slot_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && !(log_write && log_count == SLOT) |=> log_q[slot] === log_before[slot])
    else $error("step log slot %0d written without an append", slot);
  end

  // ---------------------------------------------------------------------------
  // Divider
  // ---------------------------------------------------------------------------
  a_div_idle_start :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && div_start |->
      !div_busy && div_denominator != '0)
  else $error("divider started while busy or with a zero denominator");

  a_quotient_max :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && div_done |-> div_quotient <= QUOTIENT_MAX)
  else $error("interpolation quotient above 16");

  a_quotient_exact :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && div_done |->
      FAIL_W'(div_quotient) == FAIL_W'(FAIL_W'(numerator) / denominator))
  else $error("interpolation quotient differs from the integer quotient");

  a_div_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && div_done |=> !div_done)
  else $error("divider done longer than one cycle");

  c_quotient_full :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && div_done && div_quotient == QUOTIENT_MAX);
  c_quotient_zero :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && div_done && div_quotient == '0);

endmodule

bind cbr_failbit_stats cbr_failbit_stats_chk u_failbit_stats_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .fail_valid       (fail_valid),
    .fail_program_bits(fail_program_bits),
    .fail_erase_bits  (fail_erase_bits),
    .line_valid       (line_valid),
    .line_program     (line_program),
    .line_erase       (line_erase),
    .count_clear      (count_clear),
    .busy             (busy),
    .count_program    (count_program),
    .count_erase      (count_erase),
    .log_clear        (log_clear),
    .log_write        (log_write),
    .log_count        (log_count),
    .log_q            (log_q),
    .div_start        (div_start),
    .div_numerator    (div_numerator),
    .div_denominator  (div_denominator),
    .div_busy         (div_busy),
    .div_done         (div_done),
    .div_quotient     (div_quotient)
);
