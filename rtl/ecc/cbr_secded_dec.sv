// =============================================================================
// cbr_secded_dec.sv : two-stage SECDED decoder with correction
// =============================================================================

module cbr_secded_dec
  import cbr_pkg::*;
  import cbr_ecc_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic                  in_valid,
    input codeword_t             in_code,
    input logic      [TAG_W-1:0] in_tag,

    output logic [SYND_W-1:0] s1_syndrome,
    output logic              s1_single,
    output logic              s1_double,

    output logic                   out_valid,
    output line_t                  out_data,
    output codeword_t              out_code,
    output codeword_t              out_flip,
    output logic                   out_single,
    output logic                   out_double,
    output logic      [SYND_W-1:0] out_syndrome,
    output logic      [ TAG_W-1:0] out_tag
);

  // ---------------------------------------------------------------------------
  // Stage 1: syndrome
  // ---------------------------------------------------------------------------
  synd_t syndrome;

  assign syndrome    = ecc_syndrome(in_code);
  assign s1_syndrome = syndrome;
  assign s1_single   = syndrome_single(syndrome);
  assign s1_double   = syndrome_double(syndrome);

  // ---------------------------------------------------------------------------
  // Stage register
  // ---------------------------------------------------------------------------
  logic                  valid_q;
  logic      [TAG_W-1:0] tag_q;
  codeword_t             code_q;
  synd_t                 syndrome_q;
  logic                  single_q;
  logic                  double_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q  <= 1'b0;
      tag_q    <= '0;
      single_q <= 1'b0;
      double_q <= 1'b0;
    end else begin
      valid_q <= in_valid;
      if (in_valid) begin
        tag_q    <= in_tag;
        single_q <= s1_single;
        double_q <= s1_double;
      end
    end
  end

  // The codeword and syndrome are not reset because every reader qualifies
  // them with out_valid.
  always_ff @(posedge clk) begin
    if (in_valid) begin
      code_q     <= in_code;
      syndrome_q <= syndrome;
    end
  end

  // ---------------------------------------------------------------------------
  // Stage 2: correction
  // ---------------------------------------------------------------------------
  codeword_t flip;

  always_comb begin
    for (int unsigned c = 0; c < CODE_W; c++) begin
      flip[c] = (syndrome_q == H_COLS[c]);
    end
  end

  assign out_valid    = valid_q;
  assign out_tag      = tag_q;
  assign out_flip     = flip;
  assign out_code     = code_q ^ flip;
  assign out_data     = code_q[DATA_W-1:0] ^ flip[DATA_W-1:0];
  assign out_single   = single_q;
  assign out_double   = double_q;
  assign out_syndrome = syndrome_q;

endmodule
