// =============================================================================
// cbr_record_store.sv : repair-record boot load, record write and compaction
// =============================================================================

module cbr_record_store
  import cbr_pkg::*, cbr_ecc_pkg::CRC_W;
#(
    // The store only drives its own bank's ports, so the bank number is unused.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned BANK_ID = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned SLOTS   = LOG_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // Only the nominal code and the verify offsets are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    cbr_bank_if.client    rd,
    cbr_pe_if.issuer      pe,
    cbr_cam_upd_if.writer cam,
    cbr_rec_if.store      rec_regs,
    cbr_rec_if.store      rec_repair,
    cbr_trim_if.store     trim,
    cbr_disturb_if.store  disturb
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned SECTORS = 2;
  localparam int unsigned ISSUERS = 2;
  localparam int unsigned ISSUER_REGS = 0;
  localparam int unsigned ISSUER_REP = 1;
  localparam int unsigned RECORD_BODY_W = DATA_W - CRC_W;
  localparam int unsigned TRIM_BODY_W = TRIM_WORD_W - CRC_W;

  localparam logic [SPARE_W-1:0] SPARE_LAST = SPARE_W'(SPARES - 1);

  typedef enum logic [3:0] {
    ST_TRIM_START,
    ST_TRIM_WAIT,
    ST_TRIM_REPORT,
    ST_GO_WAIT,
    ST_LOG_START,
    ST_LOG_WAIT,
    ST_PICK,
    ST_CHOOSE,
    ST_CLEAR_START,
    ST_CLEAR_WAIT,
    ST_WRITE_START,
    ST_WRITE_WAIT,
    ST_SHADOW,
    ST_SWAP,
    ST_SWAP_WAIT,
    ST_IDLE
  } state_e;

  // newer by 1 to 2047 modulo 4096
  function automatic logic seq_newer(input logic [SEQ_W-1:0] candidate,
                                     input logic [SEQ_W-1:0] reference);
    logic [SEQ_W-1:0] ahead;
    ahead = candidate - reference;
    return (ahead != '0) && !ahead[SEQ_W-1];
  endfunction

  // program-verify code, saturated as the program engine forms it
  function automatic ref_t ref_above(input ref_t base, input ref_t offset);
    logic [REF_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    return sum[REF_W] ? '1 : sum[REF_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  state_e                                       state_q;
  logic                                         boot_q;
  logic                                         area_pass_q;
  logic                                         owner_q;
  logic                                         sector_q;
  ref_t                                         nominal_q;
  ref_t                                         verify_q;
  ref_t                                         blank_q;

  // trim areas found at boot
  logic         [      SECTORS-1:0]             trim_found_q;
  logic         [      SECTORS-1:0]             trim_written_q;
  logic         [      SECTORS-1:0][ SEQ_W-1:0] trim_seq_q;
  trim_table_t  [      SECTORS-1:0]             trim_table_q;

  // log results per sector
  logic         [      SECTORS-1:0]             any_nonblank_q;
  logic         [      SECTORS-1:0]             first_nonblank_q;
  logic         [      SECTORS-1:0][SLOT_W-1:0] top_nonblank_q;
  logic         [      SECTORS-1:0]             best_valid_q;
  logic         [      SECTORS-1:0][SLOT_W-1:0] best_slot_q;
  logic         [      SECTORS-1:0]             best_clean_q;
  logic         [      SECTORS-1:0]             any_whole_q;
  logic         [      SECTORS-1:0]             any_stable_q;
  logic         [      SECTORS-1:0]             third_written_q;
  spare_table_t [      SECTORS-1:0]             best_table_q;
  logic         [      SECTORS-1:0][ SEQ_W-1:0] best_seq_q;
  logic         [      SECTORS-1:0][ SEQ_W-1:0] first_seq_q;
  ecc_mode_e    [      SECTORS-1:0]             best_mode_q;

  // active sector of this boot
  logic                                         pick_q;
  logic                                         passed_q;

  // record being written
  logic                                         write_compact_q;
  logic                                         rewrite_q;
  logic                                         erase_allowed_q;
  logic                                         finish_pending_q;
  logic                                         finish_q;
  logic         [        SEQ_W-1:0]             write_seq_q;
  spare_table_t                                 write_table_q;
  ecc_mode_e                                    write_mode_q;
  logic         [         SLOT_W:0]             write_slot_q;
  logic                                         write_committed_q;
  logic         [      SPARE_W-1:0]             shadow_index_q;

  // published state
  logic                                         ready_q;
  logic                                         active_q;
  spare_table_t                                 table_q;
  logic         [        SEQ_W-1:0]             seq_q;
  logic         [         SLOT_W:0]             next_slot_q;
  logic                                         boot_rewrite_q;
  logic                                         rec_error_q;
  ecc_mode_e                                    mode_use_q;
  ecc_mode_e                                    mode_store_q;

  logic         [      ISSUERS-1:0]             done_q;
  logic         [      ISSUERS-1:0]             committed_q;
  logic         [      ISSUERS-1:0]             error_q;

  // ---------------------------------------------------------------------------
  // CRC units, shared by the boot passes and the writer
  // ---------------------------------------------------------------------------
  logic                                         log_crc_valid;
  logic         [RECORD_BODY_W-1:0]             log_crc_body;
  logic                                         write_crc_valid;
  logic         [RECORD_BODY_W-1:0]             write_crc_body;
  logic                                         crc_out_valid;
  logic         [        CRC_W-1:0]             crc_out;

  logic                                         trim_scan_crc_valid;
  logic         [  TRIM_BODY_W-1:0]             trim_scan_crc_body;
  logic                                         write_trim_crc_valid;
  logic         [  TRIM_BODY_W-1:0]             write_trim_crc_body;
  logic                                         trim_crc_out_valid;
  logic         [        CRC_W-1:0]             trim_crc_out;

  cbr_crc32 u_record_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (log_crc_valid || write_crc_valid),
      .in_body  (write_crc_valid ? write_crc_body : log_crc_body),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  cbr_crc32 #(
      .BODY_W(TRIM_BODY_W)
  ) u_trim_crc (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (trim_scan_crc_valid || write_trim_crc_valid),
      .in_body  (write_trim_crc_valid ? write_trim_crc_body : trim_scan_crc_body),
      .out_valid(trim_crc_out_valid),
      .out_crc  (trim_crc_out)
  );

  // ---------------------------------------------------------------------------
  // Trim area pass
  // ---------------------------------------------------------------------------
  logic                    trim_scan_start;
  logic                    trim_scan_done;
  logic                    trim_req_valid;
  maddr_t                  trim_req_addr;
  logic                    trim_req_blank;
  logic                    trim_scan_found;
  logic                    trim_scan_written;
  logic        [SEQ_W-1:0] trim_scan_seq;
  trim_table_t             trim_scan_table;

  assign trim_scan_start = (state_q == ST_TRIM_START);

  cbr_rec_trim_scan u_trim_scan (
      .clk          (clk),
      .rst_n        (rst_n),
      .start        (trim_scan_start),
      .sector       (sector_q),
      .done         (trim_scan_done),
      .req_valid    (trim_req_valid),
      .req_ready    (rd.req_ready),
      .req_addr     (trim_req_addr),
      .req_blank    (trim_req_blank),
      .rsp_valid    (rd.rsp_valid),
      .rsp_status   (rd.rsp_status),
      .rsp_voted    (rd.rsp_voted),
      .rsp_data     (rd.rsp_data),
      .crc_valid    (trim_scan_crc_valid),
      .crc_body     (trim_scan_crc_body),
      .crc_out_valid(trim_crc_out_valid),
      .crc_out      (trim_crc_out),
      .found        (trim_scan_found),
      .written      (trim_scan_written),
      .seq          (trim_scan_seq),
      .table_       (trim_scan_table)
  );

  // ---------------------------------------------------------------------------
  // Log pass
  // ---------------------------------------------------------------------------
  logic                      log_scan_start;
  logic                      log_scan_done;
  logic                      log_req_valid;
  maddr_t                    log_req_addr;
  ref_t                      log_req_ref;
  logic                      log_any_nonblank;
  logic                      log_first_nonblank;
  logic         [SLOT_W-1:0] log_top_nonblank;
  logic                      log_best_valid;
  logic         [SLOT_W-1:0] log_best_slot;
  logic                      log_best_clean;
  logic                      log_any_whole;
  logic                      log_any_stable;
  logic                      log_any_third_written;
  spare_table_t              log_best_table;
  logic         [ SEQ_W-1:0] log_best_seq;
  ecc_mode_e                 log_best_mode;
  logic         [ SEQ_W-1:0] log_first_seq;

  assign log_scan_start = (state_q == ST_LOG_START);

  cbr_rec_log_scan #(
      .SLOTS(SLOTS)
  ) u_log_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (log_scan_start),
      .sector           (sector_q),
      .nominal_ref      (nominal_q),
      .verify_ref       (verify_q),
      .blank_ref        (blank_q),
      .done             (log_scan_done),
      .req_valid        (log_req_valid),
      .req_ready        (rd.req_ready),
      .req_addr         (log_req_addr),
      .req_ref          (log_req_ref),
      .rsp_valid        (rd.rsp_valid),
      .rsp_status       (rd.rsp_status),
      .rsp_voted        (rd.rsp_voted),
      .rsp_data         (rd.rsp_data),
      .rsp_single       (rd.rsp_single),
      .rsp_double       (rd.rsp_double),
      .crc_valid        (log_crc_valid),
      .crc_body         (log_crc_body),
      .crc_out_valid    (crc_out_valid),
      .crc_out          (crc_out),
      .any_nonblank     (log_any_nonblank),
      .first_nonblank   (log_first_nonblank),
      .top_nonblank     (log_top_nonblank),
      .best_valid       (log_best_valid),
      .best_slot        (log_best_slot),
      .best_clean       (log_best_clean),
      .any_whole        (log_any_whole),
      .any_stable       (log_any_stable),
      .any_third_written(log_any_third_written),
      .best_table       (log_best_table),
      .best_seq         (log_best_seq),
      .best_mode        (log_best_mode),
      .first_seq        (log_first_seq)
  );

  // ---------------------------------------------------------------------------
  // Read port, one pass at a time
  // ---------------------------------------------------------------------------
  assign rd.req_valid = trim_req_valid || log_req_valid;
  assign rd.req_op    = OP_READ;
  assign rd.req_addr  = trim_req_valid ? trim_req_addr : log_req_addr;
  assign rd.req_ref   = !trim_req_valid ? log_req_ref : trim_req_blank ? blank_q : nominal_q;
  assign rd.req_votes = VOTE_1;
  assign rd.req_mask  = '0;
  assign rd.req_pair  = 1'b0;

  // ---------------------------------------------------------------------------
  // Writer
  // ---------------------------------------------------------------------------
  logic              write_start;
  logic              write_clear;
  logic              write_done;
  logic              write_committed;
  logic              write_erased;
  logic              write_commit_sector;
  logic [SLOT_W-1:0] write_commit_slot;
  logic [ SEQ_W-1:0] write_commit_seq;
  logic              write_abandon;
  logic [  SLOT_W:0] write_abandon_next;
  logic              erase_ok;

  // A passed-over sector never held a committed record, so every boot
  // compaction may erase it.
  assign erase_ok    = erase_allowed_q || (boot_q && passed_q);
  assign write_start = (state_q == ST_WRITE_START) || (state_q == ST_CLEAR_START);
  assign write_clear = (state_q == ST_CLEAR_START);

  cbr_rec_writer #(
      .SLOTS(SLOTS)
  ) u_writer (
      .clk               (clk),
      .rst_n             (rst_n),
      .start             (write_start),
      .compact           (write_compact_q),
      .erase_ok          (erase_ok),
      .skip_seq          (boot_q && !write_compact_q),
      .clear             (write_clear),
      .sector            (active_q),
      .slot              (write_slot_q),
      .seq               (write_seq_q + SEQ_W'(finish_q)),
      .table_            (write_table_q),
      .mode              (write_mode_q),
      .trim_valid        (trim.use_valid),
      .trim_table        (trim.use_table),
      .done              (write_done),
      .committed         (write_committed),
      .erased            (write_erased),
      .commit_sector     (write_commit_sector),
      .commit_slot       (write_commit_slot),
      .commit_seq        (write_commit_seq),
      .abandon           (write_abandon),
      .abandon_next      (write_abandon_next),
      .crc_valid         (write_crc_valid),
      .crc_body          (write_crc_body),
      .crc_out_valid     (crc_out_valid),
      .crc_out           (crc_out),
      .trim_crc_valid    (write_trim_crc_valid),
      .trim_crc_body     (write_trim_crc_body),
      .trim_crc_out_valid(trim_crc_out_valid),
      .trim_crc_out      (trim_crc_out),
      .pe_cmd_valid      (pe.cmd_valid),
      .pe_cmd_ready      (pe.cmd_ready),
      .pe_cmd_op         (pe.cmd_op),
      .pe_cmd_addr       (pe.cmd_addr),
      .pe_cmd_data       (pe.cmd_data),
      .pe_done           (pe.done),
      .pe_status         (pe.status)
  );

  assign pe.cmd_lsect_valid = 1'b0;
  assign pe.cmd_lsect       = '0;
  assign pe.cmd_data_hi     = '0;

  // ---------------------------------------------------------------------------
  // Blank-check code
  // ---------------------------------------------------------------------------
  // The blank check reads halfway between the erase-verify code and nominal.
  // Erased cells sit below the erase-verify code, so read noise there cannot
  // make a blank slot look written, while a torn pulse that moved cells past
  // the check code is still seen.
  ref_t blank_offset;
  ref_t blank_ref;

  assign blank_offset = cfg.ev_offset >> 1;
  assign blank_ref = (cfg.nominal_ref >= blank_offset) ? cfg.nominal_ref - blank_offset : '0;

  // ---------------------------------------------------------------------------
  // Trim table choice
  // ---------------------------------------------------------------------------
  logic trim_pick;

  assign trim_pick = trim_found_q[1] && (!trim_found_q[0] || seq_newer(
      trim_seq_q[1], trim_seq_q[0]
  ));

  assign trim.load_valid = (state_q == ST_TRIM_REPORT);
  assign trim.load_found = (state_q == ST_TRIM_REPORT) && (|trim_found_q);
  assign trim.load_table = (|trim_found_q) ? trim_table_q[trim_pick] : '0;

  // ---------------------------------------------------------------------------
  // Newer sector
  // ---------------------------------------------------------------------------
  // The newer sector holds the newer chosen record. Equal numbers mean that
  // one record is readable in both sectors, and the sector whose lowest
  // accepted record is newer is the one the record was moved to.
  logic [SEQ_W-1:0] seq_ahead;
  logic             newer_1;
  logic             first_newer_1;
  logic             newer;
  logic             newer_full;
  logic             newer_uncommitted;
  logic             pass_over;

  assign seq_ahead = best_seq_q[1] - best_seq_q[0];
  assign newer_1 = seq_newer(best_seq_q[1], best_seq_q[0]);
  assign first_newer_1 = seq_newer(first_seq_q[1], first_seq_q[0]);
  assign newer = best_valid_q[1] &&
      (!best_valid_q[0] || newer_1 || (seq_ahead == '0 && first_newer_1));

  // A full newer sector in which no copy 2 was ever started holds no
  // committed record, only the slot of a compaction cut before its commit
  // and the rewrites of later boots. It is passed over and erased while the
  // other sector holds an accepted record, or the bank would refuse every
  // compaction from then on.
  assign newer_full = any_nonblank_q[newer] && (top_nonblank_q[newer] == SLOT_W'(SLOTS - 1));
  assign newer_uncommitted = !any_whole_q[newer] && !any_stable_q[newer] && !third_written_q[newer];
  assign pass_over = newer_full && newer_uncommitted && best_valid_q[!newer];

  // ---------------------------------------------------------------------------
  // Boot writes
  // ---------------------------------------------------------------------------
  logic                     pick;
  logic                     chosen_valid;
  spare_table_t             chosen_table;
  logic         [SEQ_W-1:0] chosen_seq;
  ecc_mode_e                chosen_mode;
  logic         [ SLOT_W:0] log_end;
  logic                     rewrite_needed;
  logic                     clear_needed;
  logic                     boot_erase_allowed;
  logic                     trim_elsewhere;
  logic                     complete_needed;

  assign pick = pick_q;

  assign chosen_valid = best_valid_q[pick];
  assign chosen_table = chosen_valid ? best_table_q[pick] : '0;
  assign chosen_seq = chosen_valid ? best_seq_q[pick] : '0;
  assign chosen_mode = chosen_valid ? best_mode_q[pick] : MODE_SECDED;
  assign log_end = any_nonblank_q[pick] ? (SLOT_W + 1)'(top_nonblank_q[pick]) + 1'b1 : '0;
  assign rewrite_needed = any_nonblank_q[pick] &&
                          (!chosen_valid || !best_clean_q[pick] ||
                           (top_nonblank_q[pick] != best_slot_q[pick]));

  // The erase of a compaction needs a record in the active sector that every
  // later boot accepts (a whole or stable slot), a blank active sector, or an
  // other sector that holds nothing to fall back on. The boot's own erase of
  // the other sector and every commit also allow it, further below.
  assign boot_erase_allowed = any_whole_q[pick] || any_stable_q[pick] ||
                              !any_nonblank_q[pick] || !best_valid_q[!pick];

  // A trim word outside the active sector was left by a compaction cut
  // before its record committed, and a faint tear in it can read either way
  // on the next boot. The boot settles the choice it made: it finishes that
  // compaction with the chosen record, or erases an area it did not take.
  // When the erase is not allowed yet, the finish waits for the rewrite,
  // whose commit leaves a whole record. A passed-over sector may always be
  // erased.
  assign trim_elsewhere = (|trim_found_q) && (trim_pick != pick);
  assign complete_needed = trim_elsewhere && (boot_erase_allowed || passed_q);

  // A compaction cut before its first record committed can leave a torn
  // record from slot 0 up in the other sector, which a later boot might
  // accept. A sector without an accepted record holds nothing else of use,
  // so the boot erases it before any rewrite, as it does a passed-over one.
  assign clear_needed = passed_q || (!best_valid_q[!pick] &&
                        (first_nonblank_q[!pick] || (trim_written_q[!pick] && !trim_elsewhere)));

  // ---------------------------------------------------------------------------
  // CAM shadow
  // ---------------------------------------------------------------------------
  logic swap_go;

  assign cam.sh_we = (state_q == ST_SHADOW);
  assign cam.sh_spare = shadow_index_q;
  assign cam.sh_valid = spare_in_use(write_table_q[shadow_index_q].state);
  assign cam.sh_lsect = write_table_q[shadow_index_q].lsect;
  assign swap_go = !boot_q || disturb.cleared;
  assign cam.swap = (state_q == ST_SWAP) && swap_go;

  // ---------------------------------------------------------------------------
  // Issuer arbitration, repair first
  // ---------------------------------------------------------------------------
  logic idle;
  logic accept_repair;
  logic accept_regs;
  logic accept_store;

  assign idle          = (state_q == ST_IDLE);
  assign accept_repair = idle && rec_repair.cmd_valid;
  assign accept_regs   = idle && rec_regs.cmd_valid && !rec_repair.cmd_valid;
  assign accept_store  = accept_regs && rec_regs.cmd_store;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= ST_TRIM_START;
      boot_q            <= 1'b1;
      area_pass_q       <= 1'b0;
      owner_q           <= 1'b0;
      sector_q          <= 1'b0;
      nominal_q         <= '0;
      verify_q          <= '0;
      blank_q           <= '0;
      trim_found_q      <= '0;
      trim_written_q    <= '0;
      trim_seq_q        <= '0;
      trim_table_q      <= '0;
      any_nonblank_q    <= '0;
      first_nonblank_q  <= '0;
      top_nonblank_q    <= '0;
      best_valid_q      <= '0;
      best_slot_q       <= '0;
      best_clean_q      <= '0;
      any_whole_q       <= '0;
      any_stable_q      <= '0;
      third_written_q   <= '0;
      best_table_q      <= '0;
      best_seq_q        <= '0;
      first_seq_q       <= '0;
      best_mode_q       <= {SECTORS{MODE_SECDED}};
      pick_q            <= 1'b0;
      passed_q          <= 1'b0;
      write_compact_q   <= 1'b0;
      rewrite_q         <= 1'b0;
      erase_allowed_q   <= 1'b0;
      finish_pending_q  <= 1'b0;
      finish_q          <= 1'b0;
      write_seq_q       <= '0;
      write_table_q     <= '0;
      write_mode_q      <= MODE_SECDED;
      write_slot_q      <= '0;
      write_committed_q <= 1'b0;
      shadow_index_q    <= '0;
      ready_q           <= 1'b0;
      active_q          <= 1'b0;
      table_q           <= '0;
      seq_q             <= '0;
      next_slot_q       <= '0;
      boot_rewrite_q    <= 1'b0;
      rec_error_q       <= 1'b0;
      mode_use_q        <= MODE_SECDED;
      mode_store_q      <= MODE_SECDED;
      done_q            <= '0;
      committed_q       <= '0;
      error_q           <= '0;
    end else begin
      done_q <= '0;

      if (write_abandon) next_slot_q <= write_abandon_next;
      if (rec_regs.mode_wr_valid) mode_store_q <= rec_regs.mode_wr_data;

      unique case (state_q)
        // Trim areas of both sectors at the untrimmed codes, and once more at
        // the codes of the logs, where a blank area reads blank whatever the
        // temperature.
        ST_TRIM_START: begin
          if (!sector_q && !area_pass_q) begin
            nominal_q <= cfg.nominal_ref;
            blank_q   <= blank_ref;
          end
          state_q <= ST_TRIM_WAIT;
        end

        // the second pass only looks for written trim areas
        ST_TRIM_WAIT: begin
          if (trim_scan_done) begin
            if (!area_pass_q) begin
              trim_found_q[sector_q] <= trim_scan_found;
              trim_seq_q[sector_q]   <= trim_scan_seq;
              trim_table_q[sector_q] <= trim_scan_table;
            end
            trim_written_q[sector_q] <= trim_scan_written;
            sector_q                 <= !sector_q;
            if (!sector_q) state_q <= ST_TRIM_START;
            else if (area_pass_q) state_q <= ST_PICK;
            else state_q <= ST_TRIM_REPORT;
          end
        end

        ST_TRIM_REPORT: begin
          state_q <= ST_GO_WAIT;
        end

        ST_GO_WAIT: begin
          if (trim.boot_go) state_q <= ST_LOG_START;
        end

        // both logs at the codes taken once after boot_go
        ST_LOG_START: begin
          if (!sector_q) begin
            nominal_q <= cfg.nominal_ref;
            verify_q  <= ref_above(cfg.nominal_ref, cfg.pv_offset);
            blank_q   <= blank_ref;
          end
          state_q <= ST_LOG_WAIT;
        end

        ST_LOG_WAIT: begin
          if (log_scan_done) begin
            any_nonblank_q[sector_q]   <= log_any_nonblank;
            first_nonblank_q[sector_q] <= log_first_nonblank;
            top_nonblank_q[sector_q]   <= log_top_nonblank;
            best_valid_q[sector_q]     <= log_best_valid;
            best_slot_q[sector_q]      <= log_best_slot;
            best_clean_q[sector_q]     <= log_best_clean;
            any_whole_q[sector_q]      <= log_any_whole;
            any_stable_q[sector_q]     <= log_any_stable;
            third_written_q[sector_q]  <= log_any_third_written;
            best_table_q[sector_q]     <= log_best_table;
            best_seq_q[sector_q]       <= log_best_seq;
            best_mode_q[sector_q]      <= log_best_mode;
            first_seq_q[sector_q]      <= log_first_seq;
            sector_q                   <= !sector_q;
            area_pass_q                <= sector_q;
            state_q                    <= sector_q ? ST_TRIM_START : ST_LOG_START;
          end
        end

        // The sector is registered ahead of the choice, which feeds the wide
        // table muxes.
        ST_PICK: begin
          pick_q   <= newer ^ pass_over;
          passed_q <= pass_over;
          state_q  <= ST_CHOOSE;
        end

        // A finished compaction takes the number plus two, as a compacting
        // rewrite does, and its own erase replaces the clear. The mode is
        // settled here, so every boot write carries the chosen record's type.
        ST_CHOOSE: begin
          area_pass_q       <= 1'b0;
          active_q          <= pick;
          table_q           <= chosen_table;
          seq_q             <= chosen_seq;
          next_slot_q       <= log_end;
          boot_rewrite_q    <= rewrite_needed || complete_needed;
          write_compact_q   <= complete_needed;
          write_table_q     <= chosen_table;
          write_mode_q      <= chosen_mode;
          mode_use_q        <= chosen_mode;
          mode_store_q      <= chosen_mode;
          write_seq_q       <= chosen_seq + (complete_needed ? SEQ_W'(2) : SEQ_W'(1));
          write_slot_q      <= log_end;
          write_committed_q <= 1'b0;
          shadow_index_q    <= '0;
          rewrite_q         <= rewrite_needed;
          erase_allowed_q   <= boot_erase_allowed;
          finish_pending_q  <= trim_elsewhere && !complete_needed;
          if (complete_needed) state_q <= ST_WRITE_START;
          else if (clear_needed) state_q <= ST_CLEAR_START;
          else if (rewrite_needed) state_q <= ST_WRITE_START;
          else state_q <= ST_SHADOW;
        end

        ST_CLEAR_START: begin
          state_q <= ST_CLEAR_WAIT;
        end

        // The rewrite follows a clear that succeeded, and the erased sector
        // no longer holds anything to fall back on.
        ST_CLEAR_WAIT: begin
          if (write_done) begin
            if (write_erased) erase_allowed_q <= 1'b1;
            else rec_error_q <= 1'b1;
            shadow_index_q <= '0;
            state_q        <= (rewrite_q && write_erased) ? ST_WRITE_START : ST_SHADOW;
          end
        end

        ST_WRITE_START: begin
          state_q <= ST_WRITE_WAIT;
        end

        // The new sector of a compaction becomes active with its first record.
        // A finish after the rewrite takes the number after the rewrite's.
        ST_WRITE_WAIT: begin
          if (boot_q && write_erased) erase_allowed_q <= 1'b1;
          if (write_done) begin
            finish_q <= 1'b0;
            if (write_committed) begin
              write_committed_q <= 1'b1;
              erase_allowed_q   <= 1'b1;
              active_q          <= write_commit_sector;
              next_slot_q       <= (SLOT_W + 1)'(write_commit_slot) + 1'b1;
              write_seq_q       <= write_commit_seq;
              shadow_index_q    <= '0;
              state_q           <= ST_SHADOW;
              if (boot_q && finish_pending_q && write_commit_sector == active_q) begin
                finish_pending_q <= 1'b0;
                finish_q         <= 1'b1;
                write_compact_q  <= 1'b1;
                write_slot_q     <= (SLOT_W + 1)'(write_commit_slot) + 1'b1;
                state_q          <= ST_WRITE_START;
              end
            end else begin
              rec_error_q <= 1'b1;
              if (boot_q) begin
                shadow_index_q <= '0;
                state_q        <= ST_SHADOW;
              end else begin
                done_q[owner_q]  <= 1'b1;
                error_q[owner_q] <= 1'b1;
                state_q          <= ST_IDLE;
              end
            end
          end
        end

        ST_SHADOW: begin
          shadow_index_q <= shadow_index_q + 1'b1;
          if (shadow_index_q == SPARE_LAST) state_q <= ST_SWAP;
        end

        // the boot swaps once the disturb counters are cleared
        ST_SWAP: begin
          if (swap_go) state_q <= ST_SWAP_WAIT;
        end

        ST_SWAP_WAIT: begin
          if (cam.swapped) begin
            if (write_committed_q) begin
              table_q <= write_table_q;
              seq_q   <= write_seq_q;
            end
            if (boot_q) begin
              ready_q <= 1'b1;
              boot_q  <= 1'b0;
            end else begin
              done_q[owner_q]      <= 1'b1;
              committed_q[owner_q] <= 1'b1;
            end
            state_q <= ST_IDLE;
          end
        end

        // A store compacts at once and keeps the current table. The mode is
        // taken before a REC_MODE write on the same edge, which goes to the
        // next record.
        ST_IDLE: begin
          if (accept_repair || accept_regs) begin
            owner_q <= accept_repair ? 1'(ISSUER_REP) : 1'(ISSUER_REGS);
            write_table_q     <= accept_repair ? rec_repair.cmd_table :
                                 accept_store ? table_q : rec_regs.cmd_table;
            write_compact_q <= accept_store;
            write_mode_q <= mode_store_q;
            write_seq_q <= seq_q + 1'b1;
            write_slot_q <= next_slot_q;
            write_committed_q <= 1'b0;
            state_q <= ST_WRITE_START;
            if (accept_repair) begin
              committed_q[ISSUER_REP] <= 1'b0;
              error_q[ISSUER_REP]     <= 1'b0;
            end else begin
              committed_q[ISSUER_REGS] <= 1'b0;
              error_q[ISSUER_REGS]     <= 1'b0;
            end
          end
        end

        default: state_q <= ST_TRIM_START;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Issuer outputs
  // ---------------------------------------------------------------------------
  assign rec_repair.cmd_ready    = idle;
  assign rec_regs.cmd_ready      = idle && !rec_repair.cmd_valid;

  assign rec_regs.done           = done_q[ISSUER_REGS];
  assign rec_regs.committed      = committed_q[ISSUER_REGS];
  assign rec_regs.error          = error_q[ISSUER_REGS];
  assign rec_repair.done         = done_q[ISSUER_REP];
  assign rec_repair.committed    = committed_q[ISSUER_REP];
  assign rec_repair.error        = error_q[ISSUER_REP];

  assign rec_regs.ready          = ready_q;
  assign rec_regs.busy           = !idle;
  assign rec_regs.table_         = table_q;
  assign rec_regs.seq            = seq_q;
  assign rec_regs.next_slot      = next_slot_q;
  assign rec_regs.boot_rewrite   = boot_rewrite_q;
  assign rec_regs.rec_error      = rec_error_q;
  assign rec_regs.active         = active_q;

  assign rec_repair.ready        = ready_q;
  assign rec_repair.busy         = !idle;
  assign rec_repair.table_       = table_q;
  assign rec_repair.seq          = seq_q;
  assign rec_repair.next_slot    = next_slot_q;
  assign rec_repair.boot_rewrite = boot_rewrite_q;
  assign rec_repair.rec_error    = rec_error_q;
  assign rec_repair.active       = active_q;

  assign rec_regs.mode_use       = mode_use_q;
  assign rec_regs.mode_store     = mode_store_q;
  assign rec_repair.mode_use     = mode_use_q;
  assign rec_repair.mode_store   = mode_store_q;

  // the repair engine sends no store and no mode write
  logic unused_repair;
  assign unused_repair = ^{rec_repair.cmd_store, rec_repair.mode_wr_valid, rec_repair.mode_wr_data};

endmodule
