// =============================================================================
// cbr_crc32.sv : registered CRC-32 of a record or trim body
// =============================================================================

module cbr_crc32
  import cbr_ecc_pkg::CRC_W;
#(
    // body width in bits, a whole number of bytes
    parameter int unsigned BODY_W = cbr_ecc_pkg::BODY_W
) (
    input logic clk,
    input logic rst_n,

    input logic              in_valid,
    input logic [BODY_W-1:0] in_body,

    output logic             out_valid,
    output logic [CRC_W-1:0] out_crc
);

  localparam int unsigned BYTES = BODY_W / 8;
  localparam int unsigned TERM_W = BODY_W + 1;
  localparam logic [CRC_W-1:0] POLY = 32'hEDB8_8320;

  typedef logic [CRC_W-1:0][TERM_W-1:0] crc_terms_t;

  // ---------------------------------------------------------------------------
  // XOR matrix
  // ---------------------------------------------------------------------------
  // Runs the bit-serial reflected CRC once at elaboration on symbolic state.
  // Term bit k < BODY_W stands for in_body[k] and term bit BODY_W for the
  // constant 1 that the initial value and final XOR bring in.
  function automatic crc_terms_t build_terms();
    crc_terms_t state;
    logic [TERM_W-1:0] feedback;
    int unsigned body_bit;
    for (int unsigned j = 0; j < CRC_W; j++) begin
      state[j] = TERM_W'(1) << BODY_W;
    end
    for (int unsigned b = 0; b < BYTES; b++) begin
      for (int unsigned k = 0; k < 8; k++) begin
        body_bit = BODY_W - 8 * (b + 1) + k;
        feedback = state[0] ^ (TERM_W'(1) << body_bit);
        for (int unsigned j = 0; j < CRC_W - 1; j++) begin
          state[j] = state[j+1];
        end
        state[CRC_W-1] = '0;
        for (int unsigned j = 0; j < CRC_W; j++) begin
          if (POLY[j]) state[j] = state[j] ^ feedback;
        end
      end
    end
    for (int unsigned j = 0; j < CRC_W; j++) begin
      state[j] = state[j] ^ (TERM_W'(1) << BODY_W);
    end
    return state;
  endfunction

  localparam crc_terms_t TERMS = build_terms();

  // ---------------------------------------------------------------------------
  // Parallel CRC
  // ---------------------------------------------------------------------------
  logic [CRC_W-1:0] crc;

  always_comb begin
    for (int unsigned j = 0; j < CRC_W; j++) begin
      crc[j] = ^({1'b1, in_body} & TERMS[j]);
    end
  end

  // ---------------------------------------------------------------------------
  // Output register
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_valid <= 1'b0;
      out_crc   <= '0;
    end else begin
      out_valid <= in_valid;
      if (in_valid) out_crc <= crc;
    end
  end

endmodule
