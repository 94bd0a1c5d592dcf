// =============================================================================
// cbr_failbit_stats.sv : fail-bit popcount, step log and interpolation divider
// =============================================================================

module cbr_failbit_stats
  import cbr_pkg::*;
#(
    localparam int unsigned QUOTIENT_W  = FRAC_W + 1,
    localparam int unsigned NUMERATOR_W = 2 * FRAC_W + 1
) (
    input logic clk,
    input logic rst_n,

    // one line per cycle
    input logic      in_valid,
    input codeword_t in_voted,
    input codeword_t in_expected,

    // per-pass accumulators
    input  logic        count_clear,
    output logic        busy,
    output fail_count_t count_program,
    output fail_count_t count_erase,

    // step log
    input  logic                             log_clear,
    input  logic                             log_write,
    input  ref_t                             log_code,
    output logic            [  SCAN_LOG_W:0] log_count,
    input  logic            [SCAN_LOG_W-1:0] log_index,
    output scan_log_entry_t                  log_entry,

    // interpolation divider
    input  logic                          div_start,
    input  logic        [NUMERATOR_W-1:0] div_numerator,
    input  fail_count_t                   div_denominator,
    output logic                          div_busy,
    output logic                          div_done,
    output logic        [ QUOTIENT_W-1:0] div_quotient
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  localparam int unsigned GROUP_W = 8;
  localparam int unsigned GROUPS = (CODE_W + GROUP_W - 1) / GROUP_W;
  localparam int unsigned PAD_W = GROUPS * GROUP_W;
  localparam int unsigned GROUP_COUNT_W = $clog2(GROUP_W + 1);
  localparam int unsigned BLOCKS = 3;
  localparam int unsigned BLOCK_GROUPS = GROUPS / BLOCKS;
  localparam int unsigned BLOCK_COUNT_W = $clog2(BLOCK_GROUPS * GROUP_W + 1);
  localparam int unsigned LINE_COUNT_W = $clog2(CODE_W + 1);
  localparam int unsigned DIVISOR_W = FAIL_W + FRAC_W;
  localparam int unsigned STEP_W = $clog2(QUOTIENT_W);

  typedef logic [GROUPS-1:0][GROUP_COUNT_W-1:0] group_counts_t;
  typedef logic [BLOCKS-1:0][BLOCK_COUNT_W-1:0] block_counts_t;

  // ---------------------------------------------------------------------------
  // Stage 1: fail bits
  // ---------------------------------------------------------------------------
  logic      fail_valid;
  codeword_t fail_program_bits;
  codeword_t fail_erase_bits;

  always_ff @(posedge clk) begin
    if (!rst_n) fail_valid <= 1'b0;
    else fail_valid <= in_valid;
  end

  always_ff @(posedge clk) begin
    if (in_valid) begin
      fail_program_bits <= in_voted & ~in_expected;
      fail_erase_bits   <= ~in_voted & in_expected;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: counts of 8-bit groups
  // ---------------------------------------------------------------------------
  function automatic group_counts_t count_groups(input codeword_t bits);
    logic          [PAD_W-1:0] padded;
    group_counts_t             counts;
    padded = PAD_W'(bits);
    for (int group = 0; group < GROUPS; group++) begin
      counts[group] = '0;
      for (int i = 0; i < GROUP_W; i++) begin
        counts[group] = counts[group] + GROUP_COUNT_W'(padded[group*GROUP_W+i]);
      end
    end
    return counts;
  endfunction

  logic          group_valid;
  group_counts_t group_program;
  group_counts_t group_erase;

  always_ff @(posedge clk) begin
    if (!rst_n) group_valid <= 1'b0;
    else group_valid <= fail_valid;
  end

  always_ff @(posedge clk) begin
    if (fail_valid) begin
      group_program <= count_groups(fail_program_bits);
      group_erase   <= count_groups(fail_erase_bits);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 3: block sums of six groups
  // ---------------------------------------------------------------------------
  function automatic block_counts_t sum_blocks(input group_counts_t groups);
    block_counts_t sums;
    for (int block = 0; block < BLOCKS; block++) begin
      sums[block] = '0;
      for (int i = 0; i < BLOCK_GROUPS; i++) begin
        sums[block] = sums[block] + BLOCK_COUNT_W'(groups[block*BLOCK_GROUPS+i]);
      end
    end
    return sums;
  endfunction

  logic          block_valid;
  block_counts_t block_program;
  block_counts_t block_erase;

  always_ff @(posedge clk) begin
    if (!rst_n) block_valid <= 1'b0;
    else block_valid <= group_valid;
  end

  always_ff @(posedge clk) begin
    if (group_valid) begin
      block_program <= sum_blocks(group_program);
      block_erase   <= sum_blocks(group_erase);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 4: line totals
  // ---------------------------------------------------------------------------
  function automatic logic [LINE_COUNT_W-1:0] sum_line(input block_counts_t blocks);
    logic [LINE_COUNT_W-1:0] total;
    total = '0;
    for (int block = 0; block < BLOCKS; block++) begin
      total = total + LINE_COUNT_W'(blocks[block]);
    end
    return total;
  endfunction

  logic                    line_valid;
  logic [LINE_COUNT_W-1:0] line_program;
  logic [LINE_COUNT_W-1:0] line_erase;

  always_ff @(posedge clk) begin
    if (!rst_n) line_valid <= 1'b0;
    else line_valid <= block_valid;
  end

  always_ff @(posedge clk) begin
    if (block_valid) begin
      line_program <= sum_line(block_program);
      line_erase   <= sum_line(block_erase);
    end
  end

  // ---------------------------------------------------------------------------
  // Accumulators
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_program <= '0;
      count_erase   <= '0;
    end else if (count_clear) begin
      count_program <= '0;
      count_erase   <= '0;
    end else if (line_valid) begin
      count_program <= count_program + FAIL_W'(line_program);
      count_erase   <= count_erase + FAIL_W'(line_erase);
    end
  end

  assign busy = fail_valid | group_valid | block_valid | line_valid;

  // ---------------------------------------------------------------------------
  // Step log
  // ---------------------------------------------------------------------------
  scan_log_entry_t                  log_q    [SCAN_LOG];
  logic            [SCAN_LOG_W-1:0] log_tail;
  logic                             log_full;

  assign log_tail = log_count[SCAN_LOG_W-1:0];
  assign log_full = log_count[SCAN_LOG_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_count <= '0;
    end else if (log_clear) begin
      log_count <= '0;
    end else if (log_write && !log_full) begin
      log_count <= log_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (log_write && !log_full) begin
      log_q[log_tail] <= '{code: log_code, fail_program: count_program, fail_erase: count_erase};
    end
  end

  // Entries past log_count read as zero, so the array itself needs no reset.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_entry <= '0;
    end else if ((SCAN_LOG_W + 1)'(log_index) < log_count) begin
      log_entry <= log_q[log_index];
    end else begin
      log_entry <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Restoring divider, one quotient bit per cycle
  // ---------------------------------------------------------------------------
  logic [NUMERATOR_W-1:0] remainder;
  logic [  DIVISOR_W-1:0] divisor;
  logic [     STEP_W-1:0] step;
  logic                   fits;

  assign fits = DIVISOR_W'(remainder) >= divisor;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      div_busy     <= 1'b0;
      div_done     <= 1'b0;
      div_quotient <= '0;
      remainder    <= '0;
      divisor      <= '0;
      step         <= '0;
    end else begin
      div_done <= 1'b0;
      if (div_start) begin
        div_busy     <= 1'b1;
        div_quotient <= '0;
        remainder    <= div_numerator;
        divisor      <= DIVISOR_W'(div_denominator) << (QUOTIENT_W - 1);
        step         <= STEP_W'(QUOTIENT_W - 1);
      end else if (div_busy) begin
        if (fits) remainder <= remainder - NUMERATOR_W'(divisor);
        div_quotient[step] <= fits;
        divisor            <= divisor >> 1;
        step               <= step - 1'b1;
        if (step == '0) begin
          div_busy <= 1'b0;
          div_done <= 1'b1;
        end
      end
    end
  end

endmodule
