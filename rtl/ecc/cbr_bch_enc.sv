// =============================================================================
// cbr_bch_enc.sv : affine BCH encoder of a line pair
// =============================================================================

module cbr_bch_enc
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
(
    input  pair_data_t data,
    output pair_code_t code
);

  pair_check_t check;

  assign check   = bch_linear_check(data) ^ BCH_MASK;

  assign code[0] = {check[CHECK_W-1:0], data[DATA_W-1:0]};
  assign code[1] = {check[PAIR_CHECK_W-1:CHECK_W], data[PAIR_DATA_W-1:DATA_W]};

endmodule
