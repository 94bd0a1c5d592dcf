// =============================================================================
// cbr_trim_pkg.sv : code arithmetic of the trim unit
// =============================================================================

package cbr_trim_pkg;
  import cbr_pkg::*;

  function automatic logic [TEMP_W-1:0] add_sat(input logic [TEMP_W-1:0] a,
                                                input logic [TEMP_W-1:0] b);
    logic [TEMP_W:0] sum;
    sum = {1'b0, a} + {1'b0, b};
    return sum[TEMP_W] ? '1 : sum[TEMP_W-1:0];
  endfunction

  function automatic logic [TEMP_W-1:0] sub_sat(input logic [TEMP_W-1:0] a,
                                                input logic [TEMP_W-1:0] b);
    return (a > b) ? a - b : '0;
  endfunction

  // Trimmed codes equal to those of eff_codes, from sums the caller forms.
  // Each clamp is decided from sums formed side by side instead of from the
  // clamped nominal code: with the nominal code inside its limits, pv is
  // raised when PV_OFFSET + pv - read is below 1 and ev is lowered when
  // ev - read - EV_OFFSET is above -2.
  typedef logic signed [REF_W+2:0] wide_t;

  typedef struct packed {
    wide_t read_sum;
    ref_t  read_above;
    ref_t  read_below;
    wide_t pv_sum;
    wide_t ev_sum;
    wide_t pv_gap;
    wide_t ev_gap;
  } trim_sums_t;

  function automatic wide_t widen(input ref_t value);
    return wide_t'({1'b0, value});
  endfunction

  function automatic ref_t wide_sat(input wide_t value);
    if (value < 0) return '0;
    if (value > wide_t'(255)) return '1;
    return value[REF_W-1:0];
  endfunction

  // compare results and code values that the trimmed codes are formed from
  typedef struct packed {
    logic low;
    logic high;
    logic raise_low;
    logic raise_high;
    logic raise_mid;
    logic lower_low;
    logic lower_high;
    logic lower_mid;
    logic pv_negative;
    logic pv_over;
    logic ev_negative;
    logic ev_over;
    ref_t read_value;
    ref_t read_above;
    ref_t read_below;
    ref_t pv_value;
    ref_t ev_value;
  } trim_terms_t;

  function automatic trim_terms_t terms_of(input trim_sums_t sums);
    trim_terms_t terms;
    terms.low         = sums.read_sum < wide_t'(NOMINAL_MIN);
    terms.high        = sums.read_sum > wide_t'(NOMINAL_MAX);
    terms.raise_low   = sums.pv_sum < wide_t'(NOMINAL_MIN) + wide_t'(PV_GAP_MIN);
    terms.raise_high  = sums.pv_sum < wide_t'(NOMINAL_MAX) + wide_t'(PV_GAP_MIN);
    terms.raise_mid   = sums.pv_gap < wide_t'(PV_GAP_MIN);
    terms.lower_low   = sums.ev_sum > wide_t'(NOMINAL_MIN) - wide_t'(EV_GAP_MIN);
    terms.lower_high  = sums.ev_sum > wide_t'(NOMINAL_MAX) - wide_t'(EV_GAP_MIN);
    terms.lower_mid   = sums.ev_gap > -wide_t'(EV_GAP_MIN);
    terms.pv_negative = sums.pv_sum < 0;
    terms.pv_over     = sums.pv_sum > wide_t'(255);
    terms.ev_negative = sums.ev_sum < 0;
    terms.ev_over     = sums.ev_sum > wide_t'(255);
    terms.read_value  = sums.read_sum[REF_W-1:0];
    terms.read_above  = sums.read_above;
    terms.read_below  = sums.read_below;
    terms.pv_value    = sums.pv_sum[REF_W-1:0];
    terms.ev_value    = sums.ev_sum[REF_W-1:0];
    return terms;
  endfunction

  function automatic eff_codes_t codes_of_terms(input trim_terms_t terms, output logic clamped);
    eff_codes_t result;
    logic       raise;
    logic       lower;

    raise = terms.low ? terms.raise_low : (terms.high ? terms.raise_high : terms.raise_mid);
    lower = terms.low ? terms.lower_low : (terms.high ? terms.lower_high : terms.lower_mid);

    result.trimmed = 1'b1;
    result.nominal = terms.low ? NOMINAL_MIN : (terms.high ? NOMINAL_MAX : terms.read_value);
    if (raise) begin
      result.pv = terms.low ? NOMINAL_MIN + REF_W'(PV_GAP_MIN) :
          (terms.high ? NOMINAL_MAX + REF_W'(PV_GAP_MIN) : terms.read_above);
    end else begin
      result.pv = terms.pv_negative ? '0 : (terms.pv_over ? '1 : terms.pv_value);
    end
    if (lower) begin
      result.ev = terms.low ? NOMINAL_MIN - REF_W'(EV_GAP_MIN) :
          (terms.high ? NOMINAL_MAX - REF_W'(EV_GAP_MIN) : terms.read_below);
    end else begin
      result.ev = terms.ev_negative ? '0 : (terms.ev_over ? '1 : terms.ev_value);
    end
    result.blank = '0;
    clamped      = terms.low | terms.high | raise | lower;
    return result;
  endfunction

  function automatic eff_codes_t trim_codes(input trim_sums_t sums, output logic clamped);
    return codes_of_terms(terms_of(sums), clamped);
  endfunction

  // Compare of a narrow late value with a limit from flops. The limit is
  // saturated to the range of the value first, which keeps the compare as
  // narrow as the value.
  typedef logic signed [TRIM_W+1:0] narrow_t;

  function automatic logic narrow_below(input narrow_t value, input wide_t limit);
    narrow_t bound;
    if (limit > wide_t'(2 ** (TRIM_W + 1) - 1)) bound = narrow_t'(2 ** (TRIM_W + 1) - 1);
    else if (limit < -wide_t'(2 ** (TRIM_W + 1))) bound = narrow_t'(-(2 ** (TRIM_W + 1)));
    else bound = limit[TRIM_W+1:0];
    return value < bound;
  endfunction

  function automatic logic narrow_above(input narrow_t value, input wide_t limit);
    return !narrow_below(value, limit + wide_t'(1));
  endfunction

  // Compare of a late code with a limit from flops, saturated to the code
  // range so that no adder precedes the compare.
  function automatic logic code_below(input ref_t value, input wide_t limit);
    logic [REF_W:0] bound;
    if (limit > wide_t'(2 ** REF_W)) bound = (REF_W + 1)'(2 ** REF_W);
    else if (limit < 0) bound = '0;
    else bound = limit[REF_W:0];
    return {1'b0, value} < bound;
  endfunction

  function automatic logic code_above(input ref_t value, input wide_t limit);
    return !code_below(value, limit + wide_t'(1));
  endfunction

  // Terms of a table entry write. The written trims are late, so every
  // compare is turned into one of a trim, or a difference of two, with a
  // limit formed from the registers alone.
  function automatic trim_terms_t table_terms(input ref_t nominal_value, input ref_t pv_value,
                                              input ref_t ev_value, input trim_t read,
                                              input trim_t pv, input trim_t ev);
    trim_terms_t terms;
    wide_t       nominal_wide_value;
    wide_t       pv_wide_value;
    wide_t       ev_wide_value;
    wide_t       nominal_pv_value;
    wide_t       nominal_ev_value;
    narrow_t     read_narrow;
    narrow_t     pv_narrow;
    narrow_t     ev_narrow;

    nominal_wide_value = widen(nominal_value);
    pv_wide_value = widen(pv_value);
    ev_wide_value = widen(ev_value);
    nominal_pv_value = nominal_wide_value + pv_wide_value;
    nominal_ev_value = nominal_wide_value - ev_wide_value;
    read_narrow = narrow_t'(read);
    pv_narrow = narrow_t'(pv);
    ev_narrow = narrow_t'(ev);

    terms.low = narrow_below(read_narrow, wide_t'(NOMINAL_MIN) - nominal_wide_value);
    terms.high = narrow_above(read_narrow, wide_t'(NOMINAL_MAX) - nominal_wide_value);
    terms.raise_low =
        narrow_below(pv_narrow, wide_t'(NOMINAL_MIN) + wide_t'(PV_GAP_MIN) - nominal_pv_value);
    terms.raise_high =
        narrow_below(pv_narrow, wide_t'(NOMINAL_MAX) + wide_t'(PV_GAP_MIN) - nominal_pv_value);
    terms.raise_mid = narrow_below(pv_narrow - read_narrow, wide_t'(PV_GAP_MIN) - pv_wide_value);
    terms.lower_low =
        narrow_above(ev_narrow, wide_t'(NOMINAL_MIN) - wide_t'(EV_GAP_MIN) - nominal_ev_value);
    terms.lower_high =
        narrow_above(ev_narrow, wide_t'(NOMINAL_MAX) - wide_t'(EV_GAP_MIN) - nominal_ev_value);
    terms.lower_mid = narrow_above(ev_narrow - read_narrow, ev_wide_value - wide_t'(EV_GAP_MIN));
    terms.pv_negative = narrow_below(pv_narrow, -nominal_pv_value);
    terms.pv_over = narrow_above(pv_narrow, wide_t'(255) - nominal_pv_value);
    terms.ev_negative = narrow_below(ev_narrow, -nominal_ev_value);
    terms.ev_over = narrow_above(ev_narrow, wide_t'(255) - nominal_ev_value);
    terms.read_value = nominal_value + REF_W'(read);
    terms.read_above = nominal_value + (REF_W'(read) + REF_W'(PV_GAP_MIN));
    terms.read_below = nominal_value + (REF_W'(read) - REF_W'(EV_GAP_MIN));
    terms.pv_value = nominal_pv_value[REF_W-1:0] + REF_W'(pv);
    terms.ev_value = nominal_ev_value[REF_W-1:0] + REF_W'(ev);
    return terms;
  endfunction

  // sums of the codes in a cycle without a write, the bound is not used
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic trim_sums_t keep_sums(input ref_t nominal_value, input ref_t pv_value,
                                           input ref_t ev_value, input trim_entry_t entry);
    trim_sums_t sums;
    sums.read_sum   = widen(nominal_value) + wide_t'(entry.read);
    sums.read_above = nominal_value + (REF_W'(entry.read) + REF_W'(PV_GAP_MIN));
    sums.read_below = nominal_value + (REF_W'(entry.read) - REF_W'(EV_GAP_MIN));
    sums.pv_sum     = widen(nominal_value) + widen(pv_value) + wide_t'(entry.pv);
    sums.ev_sum     = widen(nominal_value) - widen(ev_value) + wide_t'(entry.ev);
    sums.pv_gap     = widen(pv_value) + wide_t'(entry.pv) - wide_t'(entry.read);
    sums.ev_gap     = wide_t'(entry.ev) - wide_t'(entry.read) - widen(ev_value);
    return sums;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // untrimmed codes, saturated at the code range
  function automatic eff_codes_t plain_codes(input ref_t nominal, input wide_t pv_sum,
                                             input wide_t ev_sum);
    eff_codes_t result;
    result.trimmed = 1'b0;
    result.nominal = nominal;
    result.pv      = wide_sat(pv_sum);
    result.ev      = wide_sat(ev_sum);
    result.blank   = '0;
    return result;
  endfunction

  function automatic ref_t blank_plain(input ref_t nominal, input ref_t ev_offset_value);
    return (nominal >= (ev_offset_value >> 1)) ? nominal - (ev_offset_value >> 1) : '0;
  endfunction

endpackage
