// =============================================================================
// cbr_bch_dec_chk.sv : BCH pair decoder assertions and bind
// =============================================================================

module cbr_bch_dec_chk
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

    input logic                    out_valid,
    input pair_code_t              out_code,
    input pair_code_t              out_flip,
    input logic       [CORR_W-1:0] out_corrected,
    input logic                    out_uncorrectable,
    input pair_code_t              out_read,
    input pair_code_t              out_roots,
    input logic                    out_fix,
    input gf_t                     out_s1,
    input gf_t                     out_s3,
    input logic       [ TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Pairing of the input lines
  // ---------------------------------------------------------------------------
  logic      first_held;
  codeword_t first_code;
  logic      paired;

  assign paired = in_valid && in_second && first_held;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      first_held <= 1'b0;
    end else if (in_valid) begin
      first_held <= !in_second;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && !in_second) first_code <= in_code;
  end

  // ---------------------------------------------------------------------------
  // Expected output, delayed by the latency
  // ---------------------------------------------------------------------------
  logic       [BCH_DEC_LATENCY-1:0]            expect_valid;
  pair_code_t [BCH_DEC_LATENCY-1:0]            expect_pair;
  logic       [BCH_DEC_LATENCY-1:0][TAG_W-1:0] expect_tag;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid <= '0;
    end else begin
      expect_valid[0] <= paired;
      for (int unsigned stage = 1; stage < BCH_DEC_LATENCY; stage++) begin
        expect_valid[stage] <= expect_valid[stage-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    expect_pair[0] <= {in_code, first_code};
    expect_tag[0]  <= in_tag;
    for (int unsigned stage = 1; stage < BCH_DEC_LATENCY; stage++) begin
      expect_pair[stage] <= expect_pair[stage-1];
      expect_tag[stage]  <= expect_tag[stage-1];
    end
  end

  // ---------------------------------------------------------------------------
  // Timing and tag
  // ---------------------------------------------------------------------------
  a_valid_latency :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == expect_valid[BCH_DEC_LATENCY-1])
  else $error("out_valid is not a paired second line delayed by the latency");

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_tag == expect_tag[BCH_DEC_LATENCY-1])
  else $error("out_tag is not the tag of the second line");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(out_valid))
  else $error("decoder valid unknown after reset");

  // ---------------------------------------------------------------------------
  // Outcome
  // ---------------------------------------------------------------------------
  a_outcome_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown(
      {out_corrected, out_uncorrectable, out_tag}
  ))
  else $error("decoder outcome unknown");

  a_corrected_range :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> out_corrected <= CORR_W'(2))
  else $error("out_corrected above 2");

  a_uncorrectable_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_uncorrectable |-> out_corrected == '0 && out_flip == '0)
  else $error("uncorrectable pair with a correction");

  a_flip_count :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> $countones(
      out_flip
  ) == int'(out_corrected))
  else $error("flip count differs from out_corrected");

  a_code_is_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_code == (expect_pair[BCH_DEC_LATENCY-1] ^ out_flip))
  else $error("out_code is not the pair read XOR out_flip");

  a_read_is_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_read == expect_pair[BCH_DEC_LATENCY-1])
  else $error("out_read is not the pair read");

  a_flip_from_roots :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> out_flip == (out_fix ? out_roots : '0) && out_fix == (out_corrected != '0))
  else $error("out_flip is not the roots gated by out_fix");

  // ---------------------------------------------------------------------------
  // Syndromes
  // ---------------------------------------------------------------------------
  a_syndromes_known :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !$isunknown({out_s1, out_s3}))
  else $error("decoder syndromes unknown");

  a_clean_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid |-> (out_s1 == '0 && out_s3 == '0) == (out_corrected == '0 && !out_uncorrectable))
  else $error("zero syndromes and a clean outcome disagree");

  a_s1_zero_s3_not :
  assert property (@(posedge clk) disable iff (!rst_n)
      out_valid && out_s1 == '0 && out_s3 != '0 |-> out_uncorrectable)
  else $error("S1 zero with S3 nonzero is not uncorrectable");

endmodule

bind cbr_bch_dec cbr_bch_dec_chk #(
    .TAG_W(TAG_W)
) u_bch_dec_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .in_valid         (in_valid),
    .in_second        (in_second),
    .in_code          (in_code),
    .in_tag           (in_tag),
    .out_valid        (out_valid),
    .out_code         (out_code),
    .out_flip         (out_flip),
    .out_corrected    (out_corrected),
    .out_uncorrectable(out_uncorrectable),
    .out_read         (out_read),
    .out_roots        (out_roots),
    .out_fix          (out_fix),
    .out_s1           (out_s1),
    .out_s3           (out_s3),
    .out_tag          (out_tag)
);
