// =============================================================================
// cbr_secded_enc.sv : affine SECDED encoder, 128 data bits
// =============================================================================

module cbr_secded_enc
  import cbr_pkg::*;
  import cbr_ecc_pkg::*;
(
    input  line_t     data,
    output codeword_t code
);

  assign code = ecc_encode(data);

endmodule
