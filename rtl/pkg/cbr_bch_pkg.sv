// =============================================================================
// cbr_bch_pkg.sv : BCH pair code widths, field and mask
// =============================================================================

package cbr_bch_pkg;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Code and field
  // ---------------------------------------------------------------------------
  localparam int unsigned GF_W = 9;
  localparam int unsigned GF_ORDER = 511;
  localparam logic [GF_W:0] GF_POLY = 10'h211;  // x^9 + x^4 + 1

  localparam int unsigned PAIR_DATA_W = 2 * DATA_W;
  localparam int unsigned PAIR_CHECK_W = 2 * CHECK_W;
  localparam int unsigned PAIR_CODE_W = PAIR_DATA_W + PAIR_CHECK_W;
  localparam logic [PAIR_CHECK_W:0] BCH_GEN = 19'h495C9;  // m1(x) m3(x)
  localparam logic [PAIR_CHECK_W-1:0] BCH_MASK = 18'h1FEDB;

  typedef logic [GF_W-1:0] gf_t;
  typedef logic [PAIR_DATA_W-1:0] pair_data_t;  // [127:0] line 2k, [255:128] line 2k+1
  typedef logic [PAIR_CHECK_W-1:0] pair_check_t;  // [8:0] line 2k, [17:9] line 2k+1
  typedef codeword_t [1:0] pair_code_t;  // [0] line 2k, [1] line 2k+1

  // ---------------------------------------------------------------------------
  // Decoder outcome
  // ---------------------------------------------------------------------------
  localparam int unsigned CORR_W = 2;

endpackage
