// =============================================================================
// cbr_ecc_pkg.sv : SECDED code, affine mask and CRC widths
// =============================================================================

package cbr_ecc_pkg;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Code construction
  // ---------------------------------------------------------------------------
  // Extended Hamming (137,128). Codeword bits 1 to 136 of a classic Hamming code
  // are numbered by position p: check bit j (j < 8) sits at p = 2**j and data
  // bit i at the (i+1)-th position from 3 upward that is not a power of two, so
  // data bit 127 is at p = 136. Syndrome bits 7:0 are the XOR of the positions
  // of the set bits, and syndrome bit 8 is the parity of all 137 bits, with
  // check bit 8 holding the overall parity.
  //
  // Erased cells read 1, and 137 ones has odd weight. The encoder therefore
  // XORs ECC_MASK into the check bits and the decoder removes it before the
  // syndrome, so the all-ones line is a codeword of all-ones data.

  localparam int unsigned HAM_W = SYND_W - 1;
  localparam int unsigned PARITY_BIT = SYND_W - 1;

  typedef logic [SYND_W-1:0] synd_t;
  typedef logic [CODE_W-1:0][SYND_W-1:0] hcols_t;
  typedef logic [SYND_W-1:0][CODE_W-1:0] hrows_t;

  // Hamming position of data bit i
  function automatic logic [HAM_W-1:0] data_position(input int unsigned index);
    int unsigned position;
    int unsigned count;
    position = 2;
    count = 0;
    while (count <= index) begin
      position = position + 1;
      if ((position & (position - 1)) != 0) count = count + 1;
    end
    return HAM_W'(position);
  endfunction

  // H column of every codeword bit
  function automatic hcols_t build_columns();
    hcols_t columns;
    for (int unsigned i = 0; i < DATA_W; i++) begin
      columns[i] = {1'b1, data_position(i)};
    end
    for (int unsigned j = 0; j < HAM_W; j++) begin
      columns[DATA_W+j] = {1'b1, HAM_W'(1 << j)};
    end
    columns[DATA_W+HAM_W] = {1'b1, HAM_W'(0)};
    return columns;
  endfunction

  // H rows, one codeword mask per syndrome bit
  function automatic hrows_t build_rows(input hcols_t columns);
    hrows_t rows;
    for (int unsigned r = 0; r < SYND_W; r++) begin
      for (int unsigned c = 0; c < CODE_W; c++) begin
        rows[r][c] = columns[c][r];
      end
    end
    return rows;
  endfunction

  localparam hcols_t H_COLS = build_columns();
  localparam hrows_t H_ROWS = build_rows(H_COLS);

  // ---------------------------------------------------------------------------
  // Linear encode and syndrome
  // ---------------------------------------------------------------------------
  function automatic check_t linear_check(input line_t data);
    check_t check;
    for (int unsigned j = 0; j < HAM_W; j++) begin
      check[j] = ^(data & H_ROWS[j][DATA_W-1:0]);
    end
    check[PARITY_BIT] = ^{data, check[HAM_W-1:0]};
    return check;
  endfunction

  function automatic synd_t linear_syndrome(input codeword_t code);
    synd_t syndrome;
    for (int unsigned r = 0; r < SYND_W; r++) begin
      syndrome[r] = ^(code & H_ROWS[r]);
    end
    return syndrome;
  endfunction

  // Check bits of all-ones data, inverted
  localparam check_t ECC_MASK = ~linear_check('1);

  // ---------------------------------------------------------------------------
  // Affine code helpers
  // ---------------------------------------------------------------------------
  function automatic codeword_t ecc_encode(input line_t data);
    return {linear_check(data) ^ ECC_MASK, data};
  endfunction

  function automatic synd_t ecc_syndrome(input codeword_t code);
    return linear_syndrome(code ^ {ECC_MASK, DATA_W'(0)});
  endfunction

  // Positions 1 to 136 all hold a bit, so any odd syndrome inside that range
  // names exactly one bit. Bit 8 has syndrome 9'h100.
  function automatic logic syndrome_single(input synd_t syndrome);
    return syndrome[PARITY_BIT] && (syndrome[HAM_W-1:0] <= HAM_W'(CODE_W - 1));
  endfunction

  function automatic logic syndrome_double(input synd_t syndrome);
    return (syndrome != '0) && !syndrome_single(syndrome);
  endfunction

  // ---------------------------------------------------------------------------
  // Record CRC
  // ---------------------------------------------------------------------------
  localparam int unsigned CRC_W = 32;
  localparam int unsigned BODY_W = 96;

endpackage
