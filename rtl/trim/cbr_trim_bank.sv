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
    output logic                     boot_go,
    output logic                     code_pending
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
  // Entry of the band in use
  // ---------------------------------------------------------------------------
  trim_entry_t entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      entry_q <= '0;
    end else begin
      entry_q <= table_next[band_next];
    end
  end

  // ---------------------------------------------------------------------------
  // Code registers
  // ---------------------------------------------------------------------------
  // Local copies of the code registers load the same written values, which
  // keeps the long wires of the register block off the code sums.
  logic [MASTERS-1:0] nominal_take;
  logic [MASTERS-1:0] pv_take;
  logic [MASTERS-1:0] ev_take;

  // a code register write without its byte strobe keeps the register
  for (genvar master = 0; master < MASTERS; master++) begin : g_take
    assign nominal_take[master] = nominal_write[master] && wstrb[master][0];
    assign pv_take[master]      = pv_write[master] && wstrb[master][0];
    assign ev_take[master]      = ev_write[master] && wstrb[master][0];
  end

  ref_t nominal_local;
  ref_t pv_local;
  ref_t ev_local;
  ref_t nominal_local_next;
  ref_t pv_local_next;
  ref_t ev_local_next;

  always_comb begin
    nominal_local_next = nominal_local;
    pv_local_next      = pv_local;
    ev_local_next      = ev_local;
    for (int master = 0; master < MASTERS; master++) begin
      if (nominal_take[master]) nominal_local_next = wdata[master][REF_W-1:0];
      if (pv_take[master]) pv_local_next = wdata[master][REF_W-1:0];
      if (ev_take[master]) ev_local_next = wdata[master][REF_W-1:0];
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

  // ---------------------------------------------------------------------------
  // Effective codes
  // ---------------------------------------------------------------------------
  // The codes load one edge after the change they follow, so every term of
  // the sums and clamps comes from flops.
  wide_t      nominal_wide;
  wide_t      pv_wide;
  wide_t      ev_wide;
  logic       trimmed;
  trim_sums_t sums;
  eff_codes_t trim_now;
  logic       clamp_trim;
  eff_codes_t plain_now;
  ref_t       blank_now;
  eff_codes_t codes_next;
  logic       clamp_now;

  assign nominal_wide = widen(nominal_local);
  assign pv_wide      = widen(pv_local);
  assign ev_wide      = widen(ev_local);
  assign trimmed      = enable & table_valid_q & band_set_q;

  always_comb begin
    sums       = keep_sums(nominal_local, pv_local, ev_local, entry_q);
    trim_now   = trim_codes(sums, clamp_trim);
    plain_now  = plain_codes(nominal_local, nominal_wide + pv_wide, nominal_wide - ev_wide);
    blank_now  = blank_plain(nominal_local, ev_local);
    codes_next = trimmed ? trim_now : plain_now;
    clamp_now  = trimmed & clamp_trim;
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
      codes_q.pv      <= codes_next.pv;
      codes_q.ev      <= codes_next.ev;
      codes_q.blank   <= '0;
      blank_plain_q   <= blank_now;
    end
  end

  // The blank code is formed below from the registered codes.
  logic unused_blank;
  assign unused_blank = ^codes_next.blank;

  ref_t blank_trimmed;

  assign blank_trimmed = codes_q.nominal - ((codes_q.nominal - codes_q.ev) >> 1);

  always_comb begin
    codes       = codes_q;
    codes.blank = codes_q.trimmed ? blank_trimmed : blank_plain_q;
  end

  // ---------------------------------------------------------------------------
  // Change pending
  // ---------------------------------------------------------------------------
  // Set on the edge of a change that can move the nominal code and clear on
  // the next, when the codes have loaded. The bank keeps its host strobes off
  // while it is set.
  logic pending_next;
  logic pending_q;

  assign pending_next = (|(nominal_write | enable_write | table_write)) | load_take |
                        (band_next != band_q) | (band_set_next != band_set_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= pending_next;
    end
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
  assign code_pending = pending_q;

endmodule
