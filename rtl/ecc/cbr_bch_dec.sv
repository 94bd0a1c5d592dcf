// =============================================================================
// cbr_bch_dec.sv : pipelined two-error BCH decoder of a line pair
// =============================================================================

module cbr_bch_dec
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input logic                  in_second,
    input codeword_t             in_code,
    input logic      [TAG_W-1:0] in_tag,

    output logic                    out_valid,
    output pair_code_t              out_code,
    output pair_code_t              out_flip,
    output logic       [CORR_W-1:0] out_corrected,
    output logic                    out_uncorrectable,
    output pair_code_t              out_read,
    output pair_code_t              out_roots,
    output logic                    out_fix,
    output gf_t                     out_s1,
    output gf_t                     out_s3,
    output logic       [ TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // First line of a pair
  // ---------------------------------------------------------------------------
  logic      first_capture;
  logic      pair_capture;
  logic      first_held_q;
  codeword_t first_code_q;
  bch_synd_t first_partial_q;

  assign first_capture = in_valid && !in_second;
  assign pair_capture  = in_valid && in_second && first_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_held_q <= 1'b0;
    end else if (in_valid) begin
      first_held_q <= !in_second;
    end
  end

  always_ff @(posedge clk) begin
    if (first_capture) begin
      first_code_q    <= in_code;
      first_partial_q <= bch_line_syndrome(0, in_code);
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 1: syndromes of the pair
  // ---------------------------------------------------------------------------
  bch_synd_t syndrome;
  gf_t       cube_sum;

  assign syndrome = first_partial_q ^ bch_line_syndrome(1, in_code);
  assign cube_sum = gf_mul(gf_square(syndrome.s1), syndrome.s1) ^ syndrome.s3;

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  logic                  valid_q;
  logic      [TAG_W-1:0] tag_q;
  codeword_t             second_code_q;
  gf_t                   s1_q;
  gf_t                   s3_q;
  gf_t                   cube_sum_q;

  // Each group of positions of the root search reads its own copies of S1
  // and the cube sum. One register of each drove over a thousand loads, and
  // its buffer tree took half of the second stage. The copies are kept as
  // flops of their own, because synthesis joins equal register bits, and
  // would do so bit by bit even for copies that differ by a constant.
  localparam int unsigned ROOT_GROUPS = 16;

  (* keep *) gf_t [ROOT_GROUPS-1:0] s1_group_q;
  (* keep *) gf_t [ROOT_GROUPS-1:0] cube_sum_group_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= 1'b0;
      tag_q   <= '0;
    end else begin
      valid_q <= pair_capture;
      if (pair_capture) tag_q <= in_tag;
    end
  end

  always_ff @(posedge clk) begin
    if (pair_capture) begin
      second_code_q <= in_code;
      s1_q          <= syndrome.s1;
      s3_q          <= syndrome.s3;
      cube_sum_q    <= cube_sum;
      for (int unsigned group = 0; group < ROOT_GROUPS; group++) begin
        s1_group_q[group]       <= syndrome.s1;
        cube_sum_group_q[group] <= cube_sum;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: roots
  // ---------------------------------------------------------------------------
  logic [PAIR_CODE_W-1:0] root;

  // The roots are formed only in the cycle of a pair. Between pairs the
  // 274 compares are held at zero, which saves their toggling and keeps
  // cycle-based simulation from evaluating them every cycle.
  always_comb begin
    root = '0;
    if (valid_q) begin
      for (int unsigned j = 0; j < PAIR_CODE_W; j++) begin
        root[j] = (bch_locator_term(j, s1_group_q[j%ROOT_GROUPS]) == cube_sum_group_q[j%ROOT_GROUPS]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: outcome
  // ---------------------------------------------------------------------------
  localparam int unsigned COUNT_LEVELS = $clog2(PAIR_CODE_W);
  localparam int unsigned COUNT_LEAVES = 1 << COUNT_LEVELS;

  logic                                    s1_zero;
  logic                                    cube_sum_zero;
  logic                                    any_root;
  logic                                    two_roots;
  logic                                    no_error;
  logic                                    single_fix;
  logic                                    double_fix;
  logic [COUNT_LEVELS:0][COUNT_LEAVES-1:0] one_or_more;
  logic [COUNT_LEVELS:0][COUNT_LEAVES-1:0] two_or_more;

  assign s1_zero       = (s1_q == '0);
  assign cube_sum_zero = (cube_sum_q == '0);

  // Roots counted up to two by a tree of OR and AND-OR nodes. A parity tree
  // over the 274 roots was the slowest path of the stage.
  always_comb begin
    one_or_more = '0;
    two_or_more = '0;
    for (int unsigned j = 0; j < PAIR_CODE_W; j++) begin
      one_or_more[0][j] = root[j];
    end
    for (int unsigned level = 0; level < COUNT_LEVELS; level++) begin
      for (int unsigned node = 0; node < (COUNT_LEAVES >> (level + 1)); node++) begin
        one_or_more[level+1][node] = one_or_more[level][2*node] | one_or_more[level][2*node+1];
        two_or_more[level+1][node] = two_or_more[level][2*node]
                                   | two_or_more[level][2*node+1]
                                   | (one_or_more[level][2*node] & one_or_more[level][2*node+1]);
      end
    end
  end

  assign any_root   = one_or_more[COUNT_LEVELS][0];
  assign two_roots  = two_or_more[COUNT_LEVELS][0];

  // With S1 nonzero the locator has at most two roots, and only X = S1 when
  // S3 = S1^3, so one or two roots give the count.
  assign no_error   = s1_zero && cube_sum_zero;
  assign single_fix = !s1_zero && cube_sum_zero && any_root;
  assign double_fix = !s1_zero && !cube_sum_zero && two_roots;

  // ---------------------------------------------------------------------------
  // Stage 2: correction
  // ---------------------------------------------------------------------------
  logic       fix;
  pair_code_t roots;
  pair_code_t flip;

  assign fix = single_fix || double_fix;

  always_comb begin
    for (int unsigned line_index = 0; line_index < 2; line_index++) begin
      for (int unsigned cell_index = 0; cell_index < CODE_W; cell_index++) begin
        roots[line_index][cell_index] = root[cell_position(line_index, cell_index)];
        flip[line_index][cell_index]  = fix && roots[line_index][cell_index];
      end
    end
  end

  // The first line is read from its capture register. A new first line can
  // be written there only at the end of the output cycle, so it is still the
  // one paired with the second line while out_valid is high. The roots and
  // fix are given apart as well, so that a reader can register them before
  // the wide gating of the correction.
  assign out_valid         = valid_q;
  assign out_tag           = tag_q;
  assign out_flip          = flip;
  assign out_code[0]       = first_code_q ^ flip[0];
  assign out_code[1]       = second_code_q ^ flip[1];
  assign out_corrected     = double_fix ? CORR_W'(2) : (single_fix ? CORR_W'(1) : CORR_W'(0));
  assign out_uncorrectable = !(no_error || fix);
  assign out_read[0]       = first_code_q;
  assign out_read[1]       = second_code_q;
  assign out_roots         = roots;
  assign out_fix           = fix;
  assign out_s1            = s1_q;
  assign out_s3            = s3_q;

endmodule
