// =============================================================================
// cbr_trim_bank.sv : band, table and effective codes of one bank
// =============================================================================

module cbr_trim_bank
  import cbr_pkg::*;
  import cbr_trim_pkg::*;
#(
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // shared sample state
    input logic [ TEMP_W-1:0] sample,
    input logic               take,
    input logic               fresh,
    input logic               stale,
    input logic [ TEMP_W-1:0] hyst,
    input logic [DWELL_W-1:0] dwell_limit,

    // code registers and each master's write of this cycle
    input logic                     enable,
    /* verilator lint_off UNUSEDSIGNAL */
    input ref_t                     nominal_ref,    // for the bound checker
    input ref_t                     pv_offset,
    input ref_t                     ev_offset,
    /* verilator lint_on UNUSEDSIGNAL */
    input logic [MASTERS-1:0][31:0] wdata,
    input logic [MASTERS-1:0][ 3:0] wstrb,
    input logic [MASTERS-1:0]       write_select,
    input logic [MASTERS-1:0]       enable_store,
    input logic [MASTERS-1:0]       nominal_store,
    input logic [MASTERS-1:0]       pv_store,
    input logic [MASTERS-1:0]       ev_store,

    // table sources
    input logic                                  load_valid,
    input logic                                  load_found,
    input trim_table_t                           load_table,
    input logic        [MASTERS-1:0]             table_store,
    input logic        [MASTERS-1:0][BAND_W-1:0] table_band,
    input trim_entry_t [MASTERS-1:0]             wr_entry,
    input logic                                  clamp_clear,

    // state and codes
    output logic        [BAND_W-1:0] band,
    output logic                     table_valid,
    output logic                     table_test,
    output logic                     table_ok,
    output logic                     active,
    output logic                     clamp,
    output logic                     clamp_event,
    output eff_codes_t               codes,
    output trim_table_t              table_out,
    output logic                     boot_go
);

  localparam int unsigned BOUNDS = BANDS - 1;

  typedef logic [BAND_W-1:0] band_t;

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
  // Write selects
  // ---------------------------------------------------------------------------
  // Each master's stores come from its own address decode and test mode, so
  // every next value below is formed once per master as if its write were
  // taken. The access selects arrive late from the APB phase and pick that
  // value or the hold value at the flop input.
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [MASTERS-1:0] enable_write;  // for the bound checker
  logic        [MASTERS-1:0] nominal_write;
  logic        [MASTERS-1:0] pv_write;
  logic        [MASTERS-1:0] ev_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [MASTERS-1:0] table_write;
  logic                      hold_select;

  assign enable_write  = write_select & enable_store;
  assign nominal_write = write_select & nominal_store;
  assign pv_write      = write_select & pv_store;
  assign ev_write      = write_select & ev_store;
  assign table_write   = write_select & table_store;
  assign hold_select   = ~|write_select;

  // ---------------------------------------------------------------------------
  // Activation events
  // ---------------------------------------------------------------------------
  // The trims become active again on a found table at boot, on the first
  // test-mode table write and on TRIM_ENABLE rising. The next sample after
  // such an event sets the band directly.
  logic               load_take;
  logic [MASTERS-1:0] enable_next;
  logic [MASTERS-1:0] arm_master;
  logic               arm;

  assign load_take = load_valid & load_found & ~table_test_q;

  for (genvar master = 0; master < MASTERS; master++) begin : g_arm
    assign enable_next[master] = (enable_store[master] && wstrb[master][0]) ?
        wdata[master][0] : enable;
    assign arm_master[master] = (enable_next[master] & ~enable) | load_take |
                                (table_store[master] & ~table_test_q);
  end

  assign arm = |(write_select & arm_master) | (hold_select & load_take);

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
  // The boot load is chosen ahead of the write, and a write replaces one band
  // of the table flops and drops the load.
  localparam int unsigned TABLE_W = $bits(trim_table_t);

  logic                      table_written;
  trim_table_t               table_base;
  trim_table_t [MASTERS-1:0] table_master;
  trim_table_t               table_next;

  assign table_written = |table_write;
  assign table_base    = load_take ? load_table : table_q;

  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      for (int index = 0; index < BANDS; index++) begin
        if (!table_store[master]) table_master[master][index] = table_base[index];
        else if (table_band[master] == BAND_W'(index))
          table_master[master][index] = wr_entry[master];
        else table_master[master][index] = table_q[index];
      end
    end

    table_next = {TABLE_W{hold_select}} & table_base;
    for (int master = 0; master < MASTERS; master++) begin
      table_next = table_next | ({TABLE_W{write_select[master]}} & table_master[master]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      table_q       <= '0;
      table_valid_q <= 1'b0;
      table_test_q  <= 1'b0;
    end else begin
      table_q <= table_next;
      if (table_written) begin
        table_valid_q <= 1'b1;
        table_test_q  <= 1'b1;
      end else if (load_take) begin
        table_valid_q <= 1'b1;
      end
    end
  end

  // Only reset constants enter the check, so it reduces to a few narrow
  // compares per band and is taken straight from the table flops.
  assign table_ok = trim_table_ok(table_q);

  // ---------------------------------------------------------------------------
  // Effective codes
  // ---------------------------------------------------------------------------
  // The entry of the band in use is registered from the band and table
  // after this edge, so the flop terms of the code sums skip the band
  // multiplexer. The band it follows depends on the write only through the
  // activation event, so the entry is read for both outcomes.
  localparam int unsigned ENTRY_W = $bits(trim_entry_t);

  band_t                     band_calm;
  band_t                     band_armed;
  band_t                     band_written;
  trim_entry_t               entry_base_calm;
  trim_entry_t               entry_base_armed;
  trim_entry_t               entry_kept_calm;
  trim_entry_t               entry_kept_armed;
  trim_entry_t               entry_kept;
  trim_entry_t               entry_hold;
  trim_entry_t [MASTERS-1:0] entry_master;
  trim_entry_t               entry_next;
  trim_entry_t               entry_q;

  assign band_calm = (move | direct_ready_q) ? pick : ((move_q | direct_pick_q) ? pick_q : band_q);
  assign band_armed = move ? pick : (move_q ? pick_q : band_q);

  // The first test-mode table write is an activation event.
  assign band_written = table_test_q ? band_calm : band_armed;
  assign entry_base_calm = table_base[band_calm];
  assign entry_base_armed = table_base[band_armed];
  assign entry_kept_calm = table_q[band_calm];
  assign entry_kept_armed = table_q[band_armed];
  assign entry_kept = table_test_q ? entry_kept_calm : entry_kept_armed;
  assign entry_hold = load_take ? entry_base_armed : entry_base_calm;

  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      if (!table_store[master]) begin
        entry_master[master] = arm_master[master] ? entry_base_armed : entry_base_calm;
      end else if (table_band[master] == band_written) begin
        entry_master[master] = wr_entry[master];
      end else begin
        entry_master[master] = entry_kept;
      end
    end

    entry_next = {ENTRY_W{hold_select}} & entry_hold;
    for (int master = 0; master < MASTERS; master++) begin
      entry_next = entry_next | ({ENTRY_W{write_select[master]}} & entry_master[master]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= entry_next;
    end
  end

  // Only one register is written in a cycle. A candidate is formed for each
  // register and master from that master's own write data and the register
  // and table flops. Every clamp decision compares the written value with a
  // limit from flops, and adders behind the data only form code values.
  localparam int unsigned ENTRY_READ_LSB = 8;
  localparam int unsigned ENTRY_PV_LSB = 16;
  localparam int unsigned ENTRY_EV_LSB = 24;

  trim_entry_t               entry_now;
  logic        [MASTERS-1:0] lane_0;
  logic        [MASTERS-1:0] nominal_take;
  logic        [MASTERS-1:0] pv_take;
  logic        [MASTERS-1:0] ev_take;
  logic        [MASTERS-1:0] table_hit;
  logic        [MASTERS-1:0] keep;

  // A code register write without its byte strobe keeps the register.
  for (genvar master = 0; master < MASTERS; master++) begin : g_lane
    assign lane_0[master] = wstrb[master][0];
  end

  assign entry_now    = entry_q;
  assign nominal_take = nominal_store & lane_0;
  assign pv_take      = pv_store & lane_0;
  assign ev_take      = ev_store & lane_0;
  for (genvar master = 0; master < MASTERS; master++) begin : g_table_hit
    assign table_hit[master] = table_store[master] && table_band[master] == band_select;
  end

  assign keep = ~(nominal_take | pv_take | ev_take | table_hit);

  // Local copies of the code registers load the same written values. Their
  // low load takes the long wires of the register block off the flop side
  // of the code sums.
  ref_t nominal_local;
  ref_t pv_local;
  ref_t ev_local;
  ref_t nominal_local_next;
  ref_t pv_local_next;
  ref_t ev_local_next;

  always_comb begin
    nominal_local_next = {REF_W{hold_select}} & nominal_local;
    pv_local_next      = {REF_W{hold_select}} & pv_local;
    ev_local_next      = {REF_W{hold_select}} & ev_local;
    for (int master = 0; master < MASTERS; master++) begin
      nominal_local_next = nominal_local_next | ({REF_W{write_select[master]}} &
          (nominal_take[master] ? wdata[master][REF_W-1:0] : nominal_local));
      pv_local_next = pv_local_next | ({REF_W{write_select[master]}} &
          (pv_take[master] ? wdata[master][REF_W-1:0] : pv_local));
      ev_local_next = ev_local_next | ({REF_W{write_select[master]}} &
          (ev_take[master] ? wdata[master][REF_W-1:0] : ev_local));
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      nominal_local <= NOMINAL_REF_RESET;
      pv_local      <= PV_OFFSET_RESET;
      ev_local      <= EV_OFFSET_RESET;
    end else begin
      nominal_local <= nominal_local_next;
      pv_local      <= pv_local_next;
      ev_local      <= ev_local_next;
    end
  end

  // sums of flops
  wide_t nominal_wide;
  wide_t pv_wide;
  wide_t ev_wide;
  wide_t read_wide;
  wide_t pv_trim_wide;
  wide_t ev_trim_wide;
  wide_t nominal_pv;
  wide_t nominal_ev;
  wide_t nominal_pv_trim;
  wide_t nominal_ev_trim;
  wide_t pv_total;
  wide_t ev_total;
  wide_t pv_gap_trim;
  wide_t ev_gap_trim;
  ref_t  above_offset;
  ref_t  below_offset;

  assign nominal_wide    = widen(nominal_local);
  assign pv_wide         = widen(pv_local);
  assign ev_wide         = widen(ev_local);
  assign read_wide       = wide_t'(entry_now.read);
  assign pv_trim_wide    = wide_t'(entry_now.pv);
  assign ev_trim_wide    = wide_t'(entry_now.ev);
  assign nominal_pv      = nominal_wide + pv_wide;
  assign nominal_ev      = nominal_wide - ev_wide;
  assign nominal_pv_trim = nominal_wide + pv_trim_wide;
  assign nominal_ev_trim = nominal_wide + ev_trim_wide;
  assign pv_total        = pv_wide + pv_trim_wide;
  assign ev_total        = ev_trim_wide - ev_wide;
  assign pv_gap_trim     = pv_trim_wide - read_wide;
  assign ev_gap_trim     = ev_trim_wide - read_wide;
  assign above_offset    = REF_W'(entry_now.read) + REF_W'(PV_GAP_MIN);
  assign below_offset    = REF_W'(entry_now.read) - REF_W'(EV_GAP_MIN);

  // candidate without a write
  trim_sums_t sums_keep;
  eff_codes_t trim_keep;
  logic       clamp_keep;
  eff_codes_t plain_keep;
  ref_t       blank_keep;

  always_comb begin
    sums_keep  = keep_sums(nominal_local, pv_local, ev_local, entry_now);
    trim_keep  = trim_codes(sums_keep, clamp_keep);
    plain_keep = plain_codes(nominal_local, nominal_pv, nominal_ev);
    blank_keep = blank_plain(nominal_local, ev_local);
  end

  // candidates of each master's write
  eff_codes_t [MASTERS-1:0] trim_nominal;
  eff_codes_t [MASTERS-1:0] trim_pv;
  eff_codes_t [MASTERS-1:0] trim_ev;
  eff_codes_t [MASTERS-1:0] trim_table;
  eff_codes_t [MASTERS-1:0] trim_table_read_kept;
  logic       [MASTERS-1:0] clamp_table_read_kept;
  logic       [MASTERS-1:0] clamp_nominal;
  logic       [MASTERS-1:0] clamp_pv;
  logic       [MASTERS-1:0] clamp_ev;
  logic       [MASTERS-1:0] clamp_table;
  eff_codes_t [MASTERS-1:0] plain_nominal;
  eff_codes_t [MASTERS-1:0] plain_pv;
  eff_codes_t [MASTERS-1:0] plain_ev;
  ref_t       [MASTERS-1:0] blank_nominal;
  ref_t       [MASTERS-1:0] blank_ev;

  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      ref_t        nominal_data;
      ref_t        pv_data;
      ref_t        ev_data;
      trim_t       read_data;
      trim_t       pv_trim_data;
      trim_t       ev_trim_data;
      trim_terms_t terms;

      // written values, the pv and ev trims byte-merged
      nominal_data = wdata[master][REF_W-1:0];
      pv_data = wdata[master][REF_W-1:0];
      ev_data = wdata[master][REF_W-1:0];
      read_data = wdata[master][ENTRY_READ_LSB+:TRIM_W];
      pv_trim_data = wstrb[master][2] ? wdata[master][ENTRY_PV_LSB+:TRIM_W] : entry_now.pv;
      ev_trim_data = wstrb[master][3] ? wdata[master][ENTRY_EV_LSB+:TRIM_W] : entry_now.ev;

      // NOMINAL_REF
      terms = terms_of(sums_keep);
      terms.low = code_below(nominal_data, wide_t'(NOMINAL_MIN) - read_wide);
      terms.high = code_above(nominal_data, wide_t'(NOMINAL_MAX) - read_wide);
      terms.raise_low =
          code_below(nominal_data, wide_t'(NOMINAL_MIN) + wide_t'(PV_GAP_MIN) - pv_total);
      terms.raise_high =
          code_below(nominal_data, wide_t'(NOMINAL_MAX) + wide_t'(PV_GAP_MIN) - pv_total);
      terms.lower_low =
          code_above(nominal_data, wide_t'(NOMINAL_MIN) - wide_t'(EV_GAP_MIN) - ev_total);
      terms.lower_high =
          code_above(nominal_data, wide_t'(NOMINAL_MAX) - wide_t'(EV_GAP_MIN) - ev_total);
      terms.pv_negative = code_below(nominal_data, -pv_total);
      terms.pv_over = code_above(nominal_data, wide_t'(255) - pv_total);
      terms.ev_negative = code_below(nominal_data, -ev_total);
      terms.ev_over = code_above(nominal_data, wide_t'(255) - ev_total);
      terms.read_value = nominal_data + REF_W'(entry_now.read);
      terms.read_above = nominal_data + above_offset;
      terms.read_below = nominal_data + below_offset;
      terms.pv_value = nominal_data + pv_total[REF_W-1:0];
      terms.ev_value = nominal_data + ev_total[REF_W-1:0];
      trim_nominal[master] = codes_of_terms(terms, clamp_nominal[master]);
      plain_nominal[master] =
          plain_codes(nominal_data, widen(nominal_data) + pv_wide, widen(nominal_data) - ev_wide);
      blank_nominal[master] = blank_plain(nominal_data, ev_local);

      // PV_OFFSET
      terms = terms_of(sums_keep);
      terms.raise_low =
          code_below(pv_data, wide_t'(NOMINAL_MIN) + wide_t'(PV_GAP_MIN) - nominal_pv_trim);
      terms.raise_high =
          code_below(pv_data, wide_t'(NOMINAL_MAX) + wide_t'(PV_GAP_MIN) - nominal_pv_trim);
      terms.raise_mid = code_below(pv_data, wide_t'(PV_GAP_MIN) - pv_gap_trim);
      terms.pv_negative = code_below(pv_data, -nominal_pv_trim);
      terms.pv_over = code_above(pv_data, wide_t'(255) - nominal_pv_trim);
      terms.pv_value = pv_data + nominal_pv_trim[REF_W-1:0];
      trim_pv[master] = codes_of_terms(terms, clamp_pv[master]);
      plain_pv[master] = plain_codes(nominal_local, nominal_wide + widen(pv_data), nominal_ev);

      // EV_OFFSET
      terms = terms_of(sums_keep);
      terms.lower_low =
          code_below(ev_data, nominal_ev_trim - wide_t'(NOMINAL_MIN) + wide_t'(EV_GAP_MIN));
      terms.lower_high =
          code_below(ev_data, nominal_ev_trim - wide_t'(NOMINAL_MAX) + wide_t'(EV_GAP_MIN));
      terms.lower_mid = code_below(ev_data, ev_gap_trim + wide_t'(EV_GAP_MIN));
      terms.ev_negative = code_above(ev_data, nominal_ev_trim);
      terms.ev_over = code_below(ev_data, nominal_ev_trim - wide_t'(255));
      terms.ev_value = nominal_ev_trim[REF_W-1:0] - ev_data;
      trim_ev[master] = codes_of_terms(terms, clamp_ev[master]);
      plain_ev[master] = plain_codes(nominal_local, nominal_pv, nominal_wide - widen(ev_data));
      blank_ev[master] = blank_plain(nominal_local, ev_data);

      // entry of the band in use, with the read trim written or kept
      trim_table[master] = codes_of_terms(
        table_terms(
          nominal_local, pv_local, ev_local, read_data, pv_trim_data, ev_trim_data
        ),
        clamp_table[master]
      );
      trim_table_read_kept[master] = codes_of_terms(
        table_terms(
          nominal_local, pv_local, ev_local, entry_now.read, pv_trim_data, ev_trim_data
        ),
        clamp_table_read_kept[master]
      );
    end
  end

  // Each master's candidate is picked by its own decodes. Only one register
  // is written in a cycle, so the trims stay as they were on a code register
  // write, and a table write only adds its first-write rule.
  localparam int unsigned CODES_W = $bits(eff_codes_t);

  logic               trim_early;
  logic               table_trims;
  logic [MASTERS-1:0] trimmed_master;
  logic [MASTERS-1:0] keep_trim;
  logic [MASTERS-1:0] keep_plain;
  logic [MASTERS-1:0] nominal_trim;
  logic [MASTERS-1:0] nominal_plain;
  logic [MASTERS-1:0] pv_trim;
  logic [MASTERS-1:0] pv_plain;
  logic [MASTERS-1:0] ev_trim;
  logic [MASTERS-1:0] ev_plain;
  logic [MASTERS-1:0] lane_1;
  logic [MASTERS-1:0] table_trim;
  logic [MASTERS-1:0] table_trim_read_kept;

  assign trim_early    = enable & table_valid_q & ~load_take & (direct_pick_q | band_set_q);
  assign table_trims   = trim_early & table_test_q;
  assign nominal_trim  = nominal_take & {MASTERS{trim_early}};
  assign nominal_plain = nominal_take & {MASTERS{~trim_early}};
  assign pv_trim       = pv_take & {MASTERS{trim_early}};
  assign pv_plain      = pv_take & {MASTERS{~trim_early}};
  assign ev_trim       = ev_take & {MASTERS{trim_early}};
  assign ev_plain      = ev_take & {MASTERS{~trim_early}};
  for (genvar master = 0; master < MASTERS; master++) begin : g_trimmed
    assign trimmed_master[master] = enable_next[master] & table_valid_q & ~arm_master[master] &
                                    (direct_pick_q | band_set_q);
    assign lane_1[master] = wstrb[master][1];
  end
  assign keep_trim            = keep & trimmed_master;
  assign keep_plain           = (keep & ~trimmed_master) | (table_hit & {MASTERS{~table_trims}});

  // The read trim is the widest term behind the entry merge, so its strobe
  // picks between two candidates instead.
  assign table_trim           = table_hit & {MASTERS{table_trims}} & lane_1;
  assign table_trim_read_kept = table_hit & {MASTERS{table_trims}} & ~lane_1;

  eff_codes_t [MASTERS-1:0] master_codes;
  logic       [MASTERS-1:0] master_clamp;
  ref_t       [MASTERS-1:0] master_blank;

  always_comb begin
    for (int master = 0; master < MASTERS; master++) begin
      master_codes[master] = ({CODES_W{keep_trim[master]}} & trim_keep) |
          ({CODES_W{keep_plain[master]}} & plain_keep) |
          ({CODES_W{nominal_trim[master]}} & trim_nominal[master]) |
          ({CODES_W{nominal_plain[master]}} & plain_nominal[master]) |
          ({CODES_W{pv_trim[master]}} & trim_pv[master]) |
          ({CODES_W{pv_plain[master]}} & plain_pv[master]) |
          ({CODES_W{ev_trim[master]}} & trim_ev[master]) |
          ({CODES_W{ev_plain[master]}} & plain_ev[master]) |
          ({CODES_W{table_trim[master]}} & trim_table[master]) |
          ({CODES_W{table_trim_read_kept[master]}} & trim_table_read_kept[master]);
      master_clamp[master] = (keep_trim[master] & clamp_keep) |
          (nominal_trim[master] & clamp_nominal[master]) |
          (pv_trim[master] & clamp_pv[master]) | (ev_trim[master] & clamp_ev[master]) |
          (table_trim[master] & clamp_table[master]) |
          (table_trim_read_kept[master] & clamp_table_read_kept[master]);
      master_blank[master] = ({REF_W{~nominal_take[master] & ~ev_take[master]}} & blank_keep) |
          ({REF_W{nominal_take[master]}} & blank_nominal[master]) |
          ({REF_W{ev_take[master]}} & blank_ev[master]);
    end
  end

  // late pick
  eff_codes_t codes_next;
  logic       clamp_now;
  ref_t       blank_plain_next;

  always_comb begin
    codes_next = {CODES_W{hold_select}} & (trim_early ? trim_keep : plain_keep);
    clamp_now = hold_select & trim_early & clamp_keep;
    blank_plain_next = {REF_W{hold_select}} & blank_keep;
    for (int master = 0; master < MASTERS; master++) begin
      codes_next = codes_next | ({CODES_W{write_select[master]}} & master_codes[master]);
      clamp_now = clamp_now | (write_select[master] & master_clamp[master]);
      blank_plain_next = blank_plain_next | ({REF_W{write_select[master]}} & master_blank[master]);
    end
  end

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
      blank_plain_q <= blank_plain_next;
    end
  end
  // The blank code is formed below from the registered codes. Only the
  // fields of the write data are used.
  logic unused_blank;
  assign unused_blank = ^{codes_next.blank, wdata};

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
  assign band        = band_q;
  assign table_valid = table_valid_q;
  assign table_test  = table_test_q;
  assign active      = codes_q.trimmed;
  assign clamp       = clamp_q;
  assign clamp_event = clamp_event_q;
  assign table_out   = table_q;
  assign boot_go     = boot_go_q;

endmodule
