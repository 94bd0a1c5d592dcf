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
  localparam int unsigned CORR_W = CORR_BITS_W;
  localparam int unsigned BCH_DEC_LATENCY = 1;

  typedef struct packed {
    gf_t s3;
    gf_t s1;
  } bch_synd_t;

  // ---------------------------------------------------------------------------
  // Field arithmetic
  // ---------------------------------------------------------------------------
  typedef gf_t [GF_ORDER-1:0] gf_powers_t;

  function automatic gf_t gf_times_alpha(input gf_t value);
    return {value[GF_W-2:0], 1'b0} ^ (value[GF_W-1] ? GF_POLY[GF_W-1:0] : gf_t'(0));
  endfunction

  function automatic gf_t gf_mul(input gf_t a, input gf_t b);
    gf_t product;
    gf_t shifted;
    product = '0;
    shifted = a;
    for (int unsigned bit_index = 0; bit_index < GF_W; bit_index++) begin
      if (b[bit_index]) product = product ^ shifted;
      shifted = gf_times_alpha(shifted);
    end
    return product;
  endfunction

  function automatic gf_t gf_square(input gf_t value);
    return gf_mul(value, value);
  endfunction

  // alpha^k for k from 0 to 510
  function automatic gf_powers_t build_alpha_powers();
    gf_powers_t powers;
    powers[0] = gf_t'(1);
    for (int unsigned k = 1; k < GF_ORDER; k++) begin
      powers[k] = gf_times_alpha(powers[k-1]);
    end
    return powers;
  endfunction

  localparam gf_powers_t GF_ALPHA = build_alpha_powers();

  // ---------------------------------------------------------------------------
  // Bit positions
  // ---------------------------------------------------------------------------
  // Check bit i of the pair is at position i and data bit i at 18 + i.
  function automatic int unsigned cell_position(input int unsigned line_index,
                                                input int unsigned cell_index);
    if (cell_index >= DATA_W) return line_index * CHECK_W + (cell_index - DATA_W);
    return PAIR_CHECK_W + line_index * DATA_W + cell_index;
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder rows
  // ---------------------------------------------------------------------------
  typedef logic [PAIR_CHECK_W-1:0][PAIR_DATA_W-1:0] enc_rows_t;

  // Column i is x^(18 + i) mod g(x).
  function automatic enc_rows_t build_enc_rows();
    enc_rows_t rows;
    logic [PAIR_CHECK_W:0] remainder;
    remainder = {1'b0, BCH_GEN[PAIR_CHECK_W-1:0]};
    for (int unsigned i = 0; i < PAIR_DATA_W; i++) begin
      for (int unsigned r = 0; r < PAIR_CHECK_W; r++) begin
        rows[r][i] = remainder[r];
      end
      remainder = remainder << 1;
      if (remainder[PAIR_CHECK_W]) remainder = remainder ^ BCH_GEN;
    end
    return rows;
  endfunction

  localparam enc_rows_t BCH_ENC_ROWS = build_enc_rows();

  function automatic pair_check_t bch_linear_check(input pair_data_t data);
    pair_check_t check;
    for (int unsigned r = 0; r < PAIR_CHECK_W; r++) begin
      check[r] = ^(data & BCH_ENC_ROWS[r]);
    end
    return check;
  endfunction

  // ---------------------------------------------------------------------------
  // Syndrome rows of one line
  // ---------------------------------------------------------------------------
  localparam int unsigned BCH_SYND_W = $bits(bch_synd_t);

  typedef logic [1:0][BCH_SYND_W-1:0][CODE_W-1:0] synd_rows_t;

  function automatic synd_rows_t build_synd_rows();
    synd_rows_t  rows;
    int unsigned position;
    bch_synd_t   column;
    for (int unsigned line_index = 0; line_index < 2; line_index++) begin
      for (int unsigned cell_index = 0; cell_index < CODE_W; cell_index++) begin
        position  = cell_position(line_index, cell_index);
        column.s1 = GF_ALPHA[position];
        column.s3 = GF_ALPHA[(3*position)%GF_ORDER];
        for (int unsigned r = 0; r < BCH_SYND_W; r++) begin
          rows[line_index][r][cell_index] = column[r];
        end
      end
    end
    return rows;
  endfunction

  localparam synd_rows_t BCH_SYND_ROWS = build_synd_rows();

  // S1 and S3 contributions of one line as read, mask removed
  function automatic bch_synd_t bch_line_syndrome(input int unsigned line_index,
                                                  input codeword_t code);
    codeword_t unmasked;
    bch_synd_t syndrome;
    unmasked = code ^ {BCH_MASK[line_index*CHECK_W+:CHECK_W], DATA_W'(0)};
    for (int unsigned r = 0; r < BCH_SYND_W; r++) begin
      syndrome[r] = ^(unmasked & BCH_SYND_ROWS[line_index][r]);
    end
    return syndrome;
  endfunction

  // ---------------------------------------------------------------------------
  // Locator columns
  // ---------------------------------------------------------------------------
  // For X = alpha^j, S1 X^2 + S1^2 X is linear in S1. Column b of position j
  // is its value for S1 = alpha^b. Each position is written as one word
  // because bitwise writes made the constant evaluation slow in lint.
  typedef gf_t [GF_W-1:0] loc_map_t;
  typedef loc_map_t [PAIR_CODE_W-1:0] loc_cols_t;

  function automatic loc_cols_t build_loc_columns();
    loc_cols_t columns;
    loc_map_t  map;
    for (int unsigned j = 0; j < PAIR_CODE_W; j++) begin
      for (int unsigned b = 0; b < GF_W; b++) begin
        map[b] = GF_ALPHA[(b+2*j)%GF_ORDER] ^ GF_ALPHA[(2*b+j)%GF_ORDER];
      end
      columns[j] = map;
    end
    return columns;
  endfunction

  localparam loc_cols_t BCH_LOC_COLS = build_loc_columns();

  function automatic gf_t bch_locator_term(input int unsigned position, input gf_t s1);
    gf_t term;
    gf_t row;
    for (int unsigned k = 0; k < GF_W; k++) begin
      for (int unsigned b = 0; b < GF_W; b++) begin
        row[b] = BCH_LOC_COLS[position][b][k];
      end
      term[k] = ^(s1 & row);
    end
    return term;
  endfunction

endpackage
