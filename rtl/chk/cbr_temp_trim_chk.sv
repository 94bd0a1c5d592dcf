// =============================================================================
// cbr_temp_trim_chk.sv : trim band and effective code assertions and bind
// =============================================================================

module cbr_temp_trim_chk
  import cbr_pkg::*;
#(
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // inputs of one bank
    input logic                      take,
    input logic                      stale,
    input logic        [DWELL_W-1:0] dwell_limit,
    input logic                      enable,
    input ref_t                      nominal_ref,
    input ref_t                      pv_offset,
    input ref_t                      ev_offset,
    input logic        [MASTERS-1:0] enable_write,
    input logic        [MASTERS-1:0] nominal_write,
    input logic        [MASTERS-1:0] pv_write,
    input logic        [MASTERS-1:0] ev_write,
    input logic        [MASTERS-1:0] table_write,
    input trim_entry_t               entry_now,
    input ref_t                      nominal_local,
    input ref_t                      pv_local,
    input ref_t                      ev_local,
    input logic                      load_valid,
    input logic                      load_found,
    input logic                      wr_valid,
    input logic                      clamp_clear,

    // outputs
    input logic        [BAND_W-1:0] band,
    input logic                     table_valid,
    input logic                     table_ok,
    input logic                     active,
    input logic                     clamp,
    input logic                     clamp_event,
    input eff_codes_t               codes,
    input trim_table_t              table_out,
    input logic                     boot_go,
    input logic                     code_pending
);

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                     rst_n_q;
  logic                     enable_q;
  ref_t                     nominal_q;
  ref_t                     pv_offset_q;
  ref_t                     ev_offset_q;
  logic                     table_event_q;
  logic                     input_event;
  logic       [ BAND_W-1:0] band_q;
  eff_codes_t               codes_q;
  logic       [DWELL_W-1:0] dwell_limit_q;
  logic       [DWELL_W-1:0] dwell_limit_qq;
  logic       [        2:0] stale_history;
  logic                     stale_q;
  logic                     clamp_q;
  logic                     clamp_clear_q;
  logic                     boot_go_q;
  logic                     load_blank_q;
  logic       [DWELL_W-1:0] since_q;
  logic                     load_found_seen_q;
  logic                     load_seen_q;
  logic       [        3:0] take_q;
  eff_codes_t               expected;
  logic                     expected_clamp;
  logic                     band_moved;
  logic                     code_event_q;
  trim_entry_t              entry_q;
  logic                     code_pending_q;
  logic                     trim_allowed_q;

  always_ff @(posedge clk) begin
    rst_n_q        <= rst_n;
    enable_q       <= enable;
    nominal_q      <= nominal_ref;
    pv_offset_q    <= pv_offset;
    ev_offset_q    <= ev_offset;
    band_q         <= band;
    codes_q        <= codes;
    dwell_limit_q  <= dwell_limit;
    dwell_limit_qq <= dwell_limit_q;
    stale_history  <= {stale_history[1:0], stale};
    stale_q        <= stale;
    clamp_q        <= clamp;
    clamp_clear_q  <= clamp_clear;
    boot_go_q      <= boot_go;
    load_blank_q   <= load_valid && !load_found;
    entry_q        <= table_out[band];
    code_pending_q <= code_pending;
    trim_allowed_q <= enable && table_valid;
  end

  // any input that may have moved the codes at the last edge
  always_ff @(posedge clk) begin
    table_event_q <= wr_valid || load_valid;
  end

  assign input_event = table_event_q || enable != enable_q || nominal_ref != nominal_q ||
      pv_offset != pv_offset_q || ev_offset != ev_offset_q;

  assign band_moved = rst_n_q && band != band_q;

  // cycles since the band last moved, one less than the unit's own count
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q           <= '1;
      load_found_seen_q <= 1'b0;
      load_seen_q       <= 1'b0;
      take_q            <= '0;
    end else begin
      if (band_moved) since_q <= DWELL_W'(1);
      else if (since_q != '1) since_q <= since_q + 1'b1;
      if (load_valid) load_seen_q <= 1'b1;
      if (load_valid && load_found) load_found_seen_q <= 1'b1;
      take_q <= {take_q[2:0], take};
    end
  end

  always_ff @(posedge clk) begin
    code_event_q <= input_event || band_moved;
  end

  // The codes load one edge after the state they follow.
  always_comb begin
    expected = eff_codes(nominal_q, pv_offset_q, ev_offset_q, codes.trimmed, entry_q,
                         expected_clamp);
  end

  // ---------------------------------------------------------------------------
  // Codes
  // ---------------------------------------------------------------------------
  a_codes :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> codes == expected)
  else
    $error("effective codes %h differ from eff_codes of the registered state %h", codes, expected);

  a_trimmed_needs :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && codes.trimmed |-> trim_allowed_q && active)
  else $error("trims applied without TRIM_ENABLE or a table");

  a_order :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && codes.trimmed |->
      codes.nominal >= NOMINAL_MIN && codes.nominal <= NOMINAL_MAX &&
      9'(codes.ev) + 9'(EV_GAP_MIN) <= 9'(codes.nominal) && codes.nominal < codes.pv)
  else $error("trimmed codes out of order");

  a_codes_change_on_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && codes != codes_q |->
      code_event_q || codes.trimmed != codes_q.trimmed)
  else $error("codes changed without a write, band change, enable or table event");

  // The codes take one candidate per cycle, so at most one of the registers
  // that feed them may be written.
  a_one_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {enable_write, nominal_write, pv_write, ev_write, table_write}
  ))
  else $error("more than one trim code register written in a cycle");

  a_code_pending :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && codes.nominal != codes_q.nominal |-> code_pending_q)
  else $error("nominal code loaded without the change-pending flag in the cycle before");

  a_entry_now :
  assert property (@(posedge clk) disable iff (!rst_n) entry_now == table_out[band])
  else $error("registered entry differs from the entry of the band in use");

  a_code_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
      {nominal_local, pv_local, ev_local} == {nominal_ref, pv_offset, ev_offset})
  else $error("local code register copies differ from the code registers");

  a_table_ok :
  assert property (@(posedge clk) disable iff (!rst_n) table_ok == trim_table_ok(table_out))
  else $error("table check differs from trim_table_ok");

  // ---------------------------------------------------------------------------
  // Band
  // ---------------------------------------------------------------------------
  // A move inside the dwell is a direct set, four cycles after its sample.
  // The decision was made two cycles before the move shows, with the dwell
  // and the STALE flag of the cycle before it.
  a_dwell :
  assert property (@(posedge clk) disable iff (!rst_n)
      band_moved |-> since_q >= dwell_limit_qq || take_q[3])
  else
    $error(
        "band moved %0d cycles after the last move with a dwell of %0d", since_q, dwell_limit_qq
    );

  a_band_needs_fresh :
  assert property (@(posedge clk) disable iff (!rst_n) band_moved |-> !stale_history[2] || take_q[3])
  else $error("band moved on a stale sample");

  // ---------------------------------------------------------------------------
  // Clamp flag
  // ---------------------------------------------------------------------------
  a_clamp_rise :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && clamp && !clamp_q |-> clamp_event)
  else $error("clamp flag rose without its event");

  a_clamp_event :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && clamp_event |-> clamp && codes.trimmed && expected_clamp)
  else $error("clamp event without a clamp of the loaded codes");

  a_clamp_sets_flag :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && codes.trimmed && expected_clamp |-> clamp)
  else $error("loaded codes were clamped but the flag is clear");

  a_clamp_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && clamp_clear_q && clamp |-> clamp_event)
  else $error("clamp flag kept through a clear without a new clamp");

  // ---------------------------------------------------------------------------
  // Boot release
  // ---------------------------------------------------------------------------
  a_boot_go_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && boot_go_q |-> boot_go)
  else $error("boot_go fell");

  a_boot_go_after_load :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && boot_go |-> load_seen_q)
  else $error("boot_go before the store reported its table");

  a_boot_go_blank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && load_blank_q |-> boot_go)
  else $error("boot_go not raised at once without a table");

  a_boot_go_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && boot_go && !boot_go_q |->
      load_blank_q || (load_found_seen_q && (stale_q || take_q[3])))
  else $error("boot_go raised without a sample, a stale sensor or a blank part");

  c_direct_inside_dwell :
  cover property (@(posedge clk) disable iff (!rst_n) band_moved && since_q < dwell_limit_qq);
  c_clamp :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && clamp_event);

endmodule

bind cbr_trim_bank cbr_temp_trim_chk #(
    .MASTERS(MASTERS)
) u_temp_trim_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .take         (take),
    .stale        (stale),
    .dwell_limit  (dwell_limit),
    .enable       (enable),
    .nominal_ref  (nominal_ref),
    .pv_offset    (pv_offset),
    .ev_offset    (ev_offset),
    .enable_write (enable_write),
    .nominal_write(nominal_write),
    .pv_write     (pv_write),
    .ev_write     (ev_write),
    .table_write  (table_write),
    .entry_now    (entry_q),
    .nominal_local(nominal_local),
    .pv_local     (pv_local),
    .ev_local     (ev_local),
    .load_valid   (load_valid),
    .load_found   (load_found),
    .wr_valid     (|table_write),
    .clamp_clear  (clamp_clear),
    .band         (band),
    .table_valid  (table_valid),
    .table_ok     (table_ok),
    .active       (active),
    .clamp        (clamp),
    .clamp_event  (clamp_event),
    .codes        (codes),
    .table_out    (table_out),
    .boot_go      (boot_go),
    .code_pending (pending_q)
);
