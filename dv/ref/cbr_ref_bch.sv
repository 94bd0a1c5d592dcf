// =============================================================================
// cbr_ref_bch.sv : reference model of the BCH pair code
// =============================================================================

package cbr_ref_bch_pkg;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Code
  // ---------------------------------------------------------------------------
  localparam int unsigned REF_BCH_M        = 9;
  localparam int unsigned REF_BCH_ORDER    = 511;
  localparam int unsigned REF_BCH_LENGTH   = 274;
  localparam int unsigned REF_BCH_CHECK_W  = 18;
  localparam int unsigned REF_BCH_LINE_CHK = 9;

  localparam logic [REF_BCH_M:0]         REF_BCH_FIELD_POLY = 10'h211;
  localparam logic [REF_BCH_CHECK_W:0]   REF_BCH_GENERATOR  = 19'h495C9;
  localparam logic [REF_BCH_CHECK_W-1:0] REF_BCH_MASK       = 18'h1FEDB;

  typedef logic [REF_BCH_M-1:0] ref_gf_t;
  typedef logic [REF_BCH_LENGTH-1:0] ref_bch_poly_t;
  typedef cbr_bch_pkg::pair_code_t ref_pair_t;

  typedef struct {
    ref_pair_t                      code;
    ref_pair_t                      flip;
    logic [cbr_bch_pkg::CORR_W-1:0] corrected;
    logic                           uncorrectable;
    ref_gf_t                        s1;
    ref_gf_t                        s3;
  } ref_bch_result_t;

  // ---------------------------------------------------------------------------
  // Field tables
  // ---------------------------------------------------------------------------
  ref_gf_t ref_bch_exp   [2*REF_BCH_ORDER];
  int      ref_bch_log   [1<<REF_BCH_M];
  bit      ref_bch_ready = 1'b0;

  function automatic void ref_bch_build();
    logic [REF_BCH_M:0] element;
    if (ref_bch_ready) return;
    for (int e = 0; e < (1 << REF_BCH_M); e++) ref_bch_log[e] = -1;
    element = 1;
    for (int power = 0; power < REF_BCH_ORDER; power++) begin
      ref_bch_exp[power] = element[REF_BCH_M-1:0];
      ref_bch_exp[power+REF_BCH_ORDER] = element[REF_BCH_M-1:0];
      ref_bch_log[element[REF_BCH_M-1:0]] = power;
      element = element << 1;
      if (element[REF_BCH_M]) element ^= REF_BCH_FIELD_POLY;
    end
    ref_bch_ready = 1'b1;
  endfunction

  function automatic ref_gf_t ref_gf_mul(input ref_gf_t a, input ref_gf_t b);
    ref_bch_build();
    if (a == '0 || b == '0) return '0;
    return ref_bch_exp[ref_bch_log[a]+ref_bch_log[b]];
  endfunction

  function automatic ref_gf_t ref_gf_alpha(input int power);
    ref_bch_build();
    return ref_bch_exp[power%REF_BCH_ORDER];
  endfunction

  // ---------------------------------------------------------------------------
  // Pair layout
  // ---------------------------------------------------------------------------
  // Position in c(x) of bit b of line 2k + line
  function automatic int ref_bch_position(input int line, input int bit_index);
    if (bit_index < DATA_W) return REF_BCH_CHECK_W + line * DATA_W + bit_index;
    return line * REF_BCH_LINE_CHK + bit_index - DATA_W;
  endfunction

  function automatic ref_bch_poly_t ref_bch_to_poly(input ref_pair_t pair);
    ref_bch_poly_t poly;
    poly = '0;
    for (int line = 0; line < 2; line++) begin
      for (int b = 0; b < CODE_W; b++) poly[ref_bch_position(line, b)] = pair[line][b];
    end
    return poly;
  endfunction

  function automatic ref_pair_t ref_bch_to_pair(input ref_bch_poly_t poly);
    ref_pair_t pair;
    for (int line = 0; line < 2; line++) begin
      for (int b = 0; b < CODE_W; b++) pair[line][b] = poly[ref_bch_position(line, b)];
    end
    return pair;
  endfunction

  function automatic cbr_bch_pkg::pair_data_t ref_bch_data(input ref_pair_t pair);
    return {pair[1][DATA_W-1:0], pair[0][DATA_W-1:0]};
  endfunction

  // ---------------------------------------------------------------------------
  // Encoder
  // ---------------------------------------------------------------------------
  function automatic logic [REF_BCH_CHECK_W-1:0] ref_bch_linear_check(
      input cbr_bch_pkg::pair_data_t data);
    ref_bch_poly_t remainder;
    remainder = {data, REF_BCH_CHECK_W'(0)};
    for (int degree = REF_BCH_LENGTH - 1; degree >= REF_BCH_CHECK_W; degree--) begin
      if (remainder[degree]) begin
        remainder ^= ref_bch_poly_t'(REF_BCH_GENERATOR) << (degree - REF_BCH_CHECK_W);
      end
    end
    return remainder[REF_BCH_CHECK_W-1:0];
  endfunction

  function automatic ref_pair_t ref_bch_encode(input cbr_bch_pkg::pair_data_t data);
    return ref_bch_to_pair({data, ref_bch_linear_check(data) ^ REF_BCH_MASK});
  endfunction

  // ---------------------------------------------------------------------------
  // Bounded-distance decoder
  // ---------------------------------------------------------------------------
  // Two errors are found by taking each first position, solving
  // X1 + X2 = S1 for the second and testing X1^3 + X2^3 = S3.
  function automatic ref_bch_result_t ref_bch_decode(input ref_pair_t pair);
    ref_bch_result_t result;
    ref_bch_poly_t   poly;
    ref_bch_poly_t   flip;
    ref_gf_t         cube;
    ref_gf_t         other;
    int              position;
    int              second;
    int              found;

    ref_bch_build();
    poly = ref_bch_to_poly(pair);
    poly[REF_BCH_CHECK_W-1:0] ^= REF_BCH_MASK;

    // syndromes
    result.s1 = '0;
    result.s3 = '0;
    for (int j = 0; j < REF_BCH_LENGTH; j++) begin
      if (poly[j]) begin
        result.s1 ^= ref_bch_exp[j];
        result.s3 ^= ref_bch_exp[(3*j)%REF_BCH_ORDER];
      end
    end
    cube  = ref_gf_mul(result.s1, ref_gf_mul(result.s1, result.s1));

    // locations
    flip  = '0;
    found = -1;
    if (result.s1 == '0) begin
      found = (result.s3 == '0) ? 0 : -1;
    end else if (result.s3 == cube) begin
      position = ref_bch_log[result.s1];
      if (position < REF_BCH_LENGTH) begin
        flip[position] = 1'b1;
        found = 1;
      end
    end else begin
      found = 0;
      for (int first = 0; first < REF_BCH_LENGTH; first++) begin
        other  = result.s1 ^ ref_bch_exp[first];
        second = (other == '0) ? -1 : ref_bch_log[other];
        if (second > first && second < REF_BCH_LENGTH &&
            (ref_bch_exp[3*first] ^ ref_bch_exp[3*second]) == result.s3) begin
          flip[first]  = 1'b1;
          flip[second] = 1'b1;
          found++;
        end
      end
      found = (found == 1) ? 2 : -1;
    end

    // outcome
    if (found < 0) begin
      result.code = pair;
      result.flip = '0;
      result.corrected = '0;
      result.uncorrectable = 1'b1;
    end else begin
      result.flip = ref_bch_to_pair(flip);
      result.code = pair ^ result.flip;
      result.corrected = cbr_bch_pkg::CORR_W'(found);
      result.uncorrectable = 1'b0;
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Construction check
  // ---------------------------------------------------------------------------
  // Returns an empty string when the constants agree with the field.
  function automatic string ref_bch_self_check();
    ref_gf_t at_alpha;
    ref_gf_t at_cube;
    ref_bch_build();
    at_alpha = '0;
    at_cube  = '0;
    for (int i = 0; i <= REF_BCH_CHECK_W; i++) begin
      if (REF_BCH_GENERATOR[i]) begin
        at_alpha ^= ref_gf_alpha(i);
        at_cube ^= ref_gf_alpha(3 * i);
      end
    end
    if (at_alpha != '0 || at_cube != '0) return "generator has no root at alpha or alpha^3";
    if (~ref_bch_linear_check('1) != REF_BCH_MASK) return "mask is not the inverted check of ones";
    if (ref_bch_encode('1) != '1) return "all-ones data is not the erased pair";
    return "";
  endfunction

endpackage
