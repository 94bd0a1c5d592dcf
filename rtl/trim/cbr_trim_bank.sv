// =============================================================================
// cbr_trim_bank.sv : band, table and effective codes of one bank
// =============================================================================

module cbr_trim_bank
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // shared sample state
    input logic [ TEMP_W-1:0] sample,
    input logic               take,
    input logic               fresh,
    input logic               stale,
    input logic [ TEMP_W-1:0] hyst,
    input logic [DWELL_W-1:0] dwell_limit,

    // code registers after this edge
    input logic enable_next,
    input logic enable,
    input ref_t nominal_next,
    input ref_t pv_offset_next,
    input ref_t ev_offset_next,

    // table sources
    input logic                     load_valid,
    input logic                     load_found,
    input trim_table_t              load_table,
    input logic                     wr_valid,
    input logic        [BAND_W-1:0] wr_band,
    input trim_entry_t              wr_entry,
    input logic                     clamp_clear,

    // state and codes
    output logic        [BAND_W-1:0] band,
    output logic                     table_valid,
    output logic                     table_test,
    output logic                     table_ok,
    output logic                     active,
    output logic                     clamp,
    output logic                     clamp_event,
    output eff_codes_t               codes,
    output ref_t                     nominal_after,
    output trim_table_t              table_out,
    output logic                     boot_go
);

  localparam int unsigned BOUNDS = BANDS - 1;

  typedef logic [BAND_W-1:0] band_t;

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

  // Trimmed codes equal to those of eff_codes. Each clamp is decided from
  // sums formed side by side instead of from the clamped nominal code: with
  // the nominal code inside its limits, pv is raised when PV_OFFSET + pv -
  // read is below 1 and ev is lowered when ev - read - EV_OFFSET is above -2.
  // This keeps a compare off the path behind each adder.
  typedef logic signed [REF_W+2:0] wide_t;

  function automatic ref_t wide_sat(input wide_t value);
    if (value < 0) return '0;
    if (value > wide_t'(255)) return '1;
    return value[REF_W-1:0];
  endfunction

  function automatic eff_codes_t trim_codes(input ref_t nominal_ref, input ref_t pv_offset,
                                            input ref_t ev_offset, input trim_t read,
                                            input trim_t pv, input trim_t ev, output logic clamped);
    eff_codes_t result;
    wide_t      nominal_base;
    wide_t      read_sum;
    ref_t       read_above;
    ref_t       read_below;
    wide_t      pv_sum;
    wide_t      ev_sum;
    wide_t      pv_gap;
    wide_t      ev_gap;
    logic       low;
    logic       high;
    logic       raise;
    logic       lower;

    nominal_base = wide_t'({1'b0, nominal_ref});
    read_sum = nominal_base + wide_t'(read);
    read_above = nominal_ref + REF_W'(read) + REF_W'(PV_GAP_MIN);
    read_below = nominal_ref + REF_W'(read) - REF_W'(EV_GAP_MIN);
    pv_sum = nominal_base + wide_t'({1'b0, pv_offset}) + wide_t'(pv);
    ev_sum = nominal_base - wide_t'({1'b0, ev_offset}) + wide_t'(ev);
    pv_gap = wide_t'({1'b0, pv_offset}) + wide_t'(pv) - wide_t'(read);
    ev_gap = wide_t'(ev) - wide_t'(read) - wide_t'({1'b0, ev_offset});

    low = read_sum < wide_t'(NOMINAL_MIN);
    high = read_sum > wide_t'(NOMINAL_MAX);
    raise = low ? (pv_sum < wide_t'(NOMINAL_MIN) + wide_t'(PV_GAP_MIN)) :
        high ? (pv_sum < wide_t'(NOMINAL_MAX) + wide_t'(PV_GAP_MIN)) :
        (pv_gap < wide_t'(PV_GAP_MIN));
    lower = low ? (ev_sum > wide_t'(NOMINAL_MIN) - wide_t'(EV_GAP_MIN)) :
        high ? (ev_sum > wide_t'(NOMINAL_MAX) - wide_t'(EV_GAP_MIN)) :
        (ev_gap > -wide_t'(EV_GAP_MIN));

    result.trimmed = 1'b1;
    result.nominal = low ? NOMINAL_MIN : (high ? NOMINAL_MAX : read_sum[REF_W-1:0]);
    if (raise) begin
      result.pv = low ? NOMINAL_MIN + REF_W'(PV_GAP_MIN) :
          (high ? NOMINAL_MAX + REF_W'(PV_GAP_MIN) : read_above);
    end else begin
      result.pv = wide_sat(pv_sum);
    end
    if (lower) begin
      result.ev = low ? NOMINAL_MIN - REF_W'(EV_GAP_MIN) :
          (high ? NOMINAL_MAX - REF_W'(EV_GAP_MIN) : read_below);
    end else begin
      result.ev = wide_sat(ev_sum);
    end
    result.blank = '0;
    clamped      = low | high | raise | lower;
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Registers
  // ---------------------------------------------------------------------------
  trim_table_t               table_q;
  logic                      table_valid_q;
  logic                      table_test_q;
  band_t                     band_q;
  logic                      band_set_q;
  logic                      direct_q;
  logic                      direct_take_q;
  logic                      direct_ready_q;
  logic                      direct_pick_q;
  band_t                     pick_q;
  logic                      move_q;
  band_t                     up_q;
  band_t                     down_q;
  band_t                     level_q;
  logic                      fresh_q;
  logic        [DWELL_W-1:0] dwell_q;
  eff_codes_t                codes_q;
  ref_t                      blank_plain_q;
  logic                      clamp_q;
  logic                      clamp_event_q;
  logic                      boot_wait_q;
  logic                      boot_go_q;

  // ---------------------------------------------------------------------------
  // Activation events
  // ---------------------------------------------------------------------------
  // The trims become active again on a found table at boot, on the first
  // test-mode table write and on TRIM_ENABLE rising. The next sample after
  // such an event sets the band directly.
  logic                      load_take;
  logic                      first_write;
  logic                      arm;

  assign load_take   = load_valid & load_found & ~table_test_q;
  assign first_write = wr_valid & ~table_test_q;
  assign arm         = (enable_next & ~enable) | load_take | first_write;

  // A sample takes a pending direct set when it is registered. An event that
  // comes while the sample is still in the pipeline cancels it, because the
  // sample is older than the event.
  logic apply_direct;

  assign apply_direct = direct_pick_q & ~arm;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      direct_q       <= 1'b1;
      direct_take_q  <= 1'b0;
      direct_ready_q <= 1'b0;
      direct_pick_q  <= 1'b0;
    end else begin
      if (take) direct_q <= 1'b0;
      else if (arm) direct_q <= 1'b1;
      direct_take_q  <= take & (direct_q | arm);
      direct_ready_q <= direct_take_q & ~arm;
      direct_pick_q  <= direct_ready_q & ~arm;
    end
  end

  // ---------------------------------------------------------------------------
  // Bound counts
  // ---------------------------------------------------------------------------
  band_t up_count;
  band_t down_count;
  band_t level_count;

  always_comb begin
    up_count    = '0;
    down_count  = '0;
    level_count = '0;
    for (int index = 0; index < BOUNDS; index++) begin
      if (sample > add_sat(table_q[index].bound, hyst)) up_count = up_count + 1'b1;
      if (sample > sub_sat(table_q[index].bound, hyst)) down_count = down_count + 1'b1;
      if (sample > table_q[index].bound) level_count = level_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      up_q    <= '0;
      down_q  <= '0;
      level_q <= '0;
      fresh_q <= 1'b0;
    end else begin
      up_q    <= up_count;
      down_q  <= down_count;
      level_q <= level_count;
      fresh_q <= fresh;
    end
  end

  // ---------------------------------------------------------------------------
  // Band decision
  // ---------------------------------------------------------------------------
  // The decision is registered a cycle ahead of the band, so that the band
  // and the entry it selects come from flops in front of the code adders.
  logic  dwell_done;
  logic  pending;
  logic  move;
  band_t pick;
  logic  band_change;
  band_t band_select;
  band_t band_next;
  logic  band_set_next;

  assign dwell_done = dwell_q >= dwell_limit;
  assign pending    = move_q | direct_pick_q;

  always_comb begin
    move = 1'b0;
    pick = band_q;
    if (direct_ready_q) begin
      pick = level_q;
    end else if (!pending && fresh_q && dwell_done && up_q > band_q) begin
      move = 1'b1;
      pick = up_q;
    end else if (!pending && fresh_q && dwell_done && down_q < band_q) begin
      move = 1'b1;
      pick = down_q;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pick_q <= '0;
      move_q <= 1'b0;
    end else begin
      pick_q <= pick;
      move_q <= move;
    end
  end

  // An activation event leaves the codes untrimmed, so the entry of a direct
  // set that it cancels is never used and the select can ignore the event.
  assign band_change   = move_q | apply_direct;
  assign band_select   = pending ? pick_q : band_q;
  assign band_next     = band_change ? pick_q : band_q;
  assign band_set_next = ~arm & (apply_direct | band_set_q);

  // A move decided in the cycle after a change lands two edges after it, so
  // the count restarts at 2 and the moves stay TRIM_DWELL edges apart.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      band_q     <= '0;
      band_set_q <= 1'b0;
      dwell_q    <= '1;
    end else begin
      band_q     <= band_next;
      band_set_q <= band_set_next;
      if (band_change) dwell_q <= DWELL_W'(2);
      else if (dwell_q != '1) dwell_q <= dwell_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Table in use
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_q       <= '0;
      table_valid_q <= 1'b0;
      table_test_q  <= 1'b0;
    end else if (wr_valid) begin
      table_q[wr_band] <= wr_entry;
      table_valid_q    <= 1'b1;
      table_test_q     <= 1'b1;
    end else if (load_take) begin
      table_q       <= load_table;
      table_valid_q <= 1'b1;
    end
  end

  // Only reset constants enter the check, so it reduces to a few narrow
  // compares per band and is taken straight from the table flops.
  assign table_ok = trim_table_ok(table_q);

  // ---------------------------------------------------------------------------
  // Effective codes
  // ---------------------------------------------------------------------------
  // The entry is chosen from registered state, so only adders, compares
  // against constants and muxes follow the late next values of the code
  // registers.
  logic        trimmed_next;
  trim_entry_t entry_next;
  eff_codes_t  plain_codes;
  eff_codes_t  trim_result;
  eff_codes_t  codes_next;
  logic        plain_clamped;
  logic        trim_clamped;
  logic        clamp_now;

  assign trimmed_next = enable_next & table_valid_q & band_set_next;
  assign entry_next   = (wr_valid && wr_band == band_select) ? wr_entry : table_q[band_select];

  always_comb begin
    plain_codes =
        eff_codes(nominal_next, pv_offset_next, ev_offset_next, 1'b0, entry_next, plain_clamped);
    trim_result = trim_codes(
      nominal_next,
      pv_offset_next,
      ev_offset_next,
      entry_next.read,
      entry_next.pv,
      entry_next.ev,
      trim_clamped
    );
    codes_next = trimmed_next ? trim_result : plain_codes;
  end

  assign clamp_now = trim_clamped & trimmed_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      codes_q <= '{
          trimmed: 1'b0,
          nominal: NOMINAL_REF_RESET,
          pv: NOMINAL_REF_RESET + PV_OFFSET_RESET,
          ev: NOMINAL_REF_RESET - EV_OFFSET_RESET,
          blank: '0
      };
      blank_plain_q <= NOMINAL_REF_RESET - (EV_OFFSET_RESET >> 1);
    end else begin
      codes_q.trimmed <= codes_next.trimmed;
      codes_q.nominal <= codes_next.nominal;
      codes_q.pv <= codes_next.pv;
      codes_q.ev <= codes_next.ev;
      codes_q.blank <= '0;
      blank_plain_q <= (nominal_next >= (ev_offset_next >> 1)) ?
          nominal_next - (ev_offset_next >> 1) : '0;
    end
  end

  // The blank code is formed below from the registered codes, and the plain
  // codes never clamp.
  logic unused_blank;
  assign unused_blank = ^{codes_next.blank, plain_clamped};

  // Blank-check code from the registered codes, which keeps a third adder
  // off the path from the register write.
  ref_t blank_trimmed;

  assign blank_trimmed = codes_q.nominal - ((codes_q.nominal - codes_q.ev) >> 1);

  always_comb begin
    codes       = codes_q;
    codes.blank = codes_q.trimmed ? blank_trimmed : blank_plain_q;
  end

  // ---------------------------------------------------------------------------
  // Clamp flag
  // ---------------------------------------------------------------------------
  // A clamp in the cycle of the clear wins, and counts as a new rise.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      clamp_q       <= 1'b0;
      clamp_event_q <= 1'b0;
    end else begin
      clamp_q       <= clamp_now | (clamp_q & ~clamp_clear);
      clamp_event_q <= clamp_now & (~clamp_q | clamp_clear);
    end
  end

  // ---------------------------------------------------------------------------
  // Boot release of the record store
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      boot_wait_q <= 1'b0;
      boot_go_q   <= 1'b0;
    end else begin
      if (load_valid && load_found) boot_wait_q <= 1'b1;
      else if (boot_go_q) boot_wait_q <= 1'b0;

      if (load_valid && !load_found) boot_go_q <= 1'b1;
      else if (boot_wait_q && (apply_direct || stale)) boot_go_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign band          = band_q;
  assign table_valid   = table_valid_q;
  assign table_test    = table_test_q;
  assign active        = codes_q.trimmed;
  assign clamp         = clamp_q;
  assign clamp_event   = clamp_event_q;
  assign nominal_after = codes_next.nominal;
  assign table_out     = table_q;
  assign boot_go       = boot_go_q;

endmodule
