// =============================================================================
// cbr_repair_chk.sv : repair handshake, read and event assertions and bind
// =============================================================================

module cbr_repair_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ref_t [NUM_BANKS-1:0] bank_nominal,
    input ecc_mode_e [NUM_BANKS-1:0] bank_mode,
    input logic [NUM_BANKS-1:0] bank_hold,

    // command port
    input logic                                        cmd_valid,
    input logic                                        cmd_ready,
    input logic           [   BANK_W-1:0]              cmd_bank,
    input logic           [  LSECT_W-1:0]              cmd_lsect,
    input repair_mode_e                                cmd_mode,
    input logic                                        cmd_queued,
    input logic           [  PSECT_W-1:0]              cmd_psect,
    input logic           [NUM_BANKS-1:0]              cand_valid,
    input logic           [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    input logic                                        busy,
    input logic                                        done,
    input repair_status_e                              status,
    input logic           [    SPARE_W:0]              retired,
    input logic           [  LSECT_W-1:0]              result_lsect,
    input logic           [  PSECT_W-1:0]              result_source,
    input logic           [NUM_BANKS-1:0]              hold,
    input logic           [  LSECT_W-1:0]              hold_lsect,

    // bank ports, both banks
    input logic      [NUM_BANKS-1:0] rd_req_valid,
    input logic      [NUM_BANKS-1:0] rd_req_ready,
    input bank_op_e  [NUM_BANKS-1:0] rd_req_op,
    input maddr_t    [NUM_BANKS-1:0] rd_req_addr,
    input ref_t      [NUM_BANKS-1:0] rd_req_ref,
    input vote_e     [NUM_BANKS-1:0] rd_req_votes,
    input logic      [NUM_BANKS-1:0] rd_req_pair,
    input logic      [NUM_BANKS-1:0] rd_rsp_valid,
    input bank_rsp_e [NUM_BANKS-1:0] rd_rsp_status,
    input line_t     [NUM_BANKS-1:0] rd_rsp_data,
    input line_t     [NUM_BANKS-1:0] rd_rsp_data_hi,
    input logic      [NUM_BANKS-1:0] rd_rsp_double,

    input logic       [NUM_BANKS-1:0] pe_cmd_valid,
    input logic       [NUM_BANKS-1:0] pe_cmd_ready,
    input pe_op_e     [NUM_BANKS-1:0] pe_cmd_op,
    input maddr_t     [NUM_BANKS-1:0] pe_cmd_addr,
    input line_t      [NUM_BANKS-1:0] pe_cmd_data,
    input line_t      [NUM_BANKS-1:0] pe_cmd_data_hi,
    input logic       [NUM_BANKS-1:0] pe_cmd_lsect_valid,
    input logic       [NUM_BANKS-1:0] pe_done,
    input pe_status_e [NUM_BANKS-1:0] pe_status,

    input logic         [NUM_BANKS-1:0] rec_cmd_valid,
    input logic         [NUM_BANKS-1:0] rec_cmd_ready,
    input spare_table_t [NUM_BANKS-1:0] rec_cmd_table,
    input logic         [NUM_BANKS-1:0] rec_done,
    input logic         [NUM_BANKS-1:0] rec_committed,
    input logic         [NUM_BANKS-1:0] rec_ready,
    input logic         [NUM_BANKS-1:0] rec_busy,
    input logic         [NUM_BANKS-1:0] rec_error,
    input spare_table_t [NUM_BANKS-1:0] rec_table,

    // disturb events, both banks
    input logic [NUM_BANKS-1:0]              release_valid,
    input logic [NUM_BANKS-1:0][PSECT_W-1:0] release_psect,
    input logic [NUM_BANKS-1:0]              clear_valid,
    input logic [NUM_BANKS-1:0][PSECT_W-1:0] clear_psect,
    input logic [NUM_BANKS-1:0]              events_settled,

    // a line that needs no program ends without a command
    input logic               skip_valid,
    input logic  [LINE_W-1:0] skip_line,
    input line_t              skip_data,
    input line_t              skip_data_hi
);

  // ---------------------------------------------------------------------------
  // Running command
  // ---------------------------------------------------------------------------
  logic                       accept;
  logic                       refuse;
  logic                       new_drop;
  logic                       active;
  logic         [ BANK_W-1:0] bank;
  logic                       pair_mode;
  logic         [LSECT_W-1:0] lsect;
  repair_mode_e               mode;
  logic                       refresh;
  logic                       place_main;
  logic                       place_mapped;
  spare_table_t               start_table;
  spare_table_t               committed;
  spare_table_t               taken_table;
  logic         [PSECT_W-1:0] source;
  logic         [PSECT_W-1:0] copy_source;
  logic                       refused_q;
  logic                       dropped_q;
  logic                       dropped_queued_q;
  int unsigned                commits;
  logic                       pe_outstanding;
  logic                       dest_valid;
  logic         [PSECT_W-1:0] dest;
  logic                       erased_ok;
  logic         [  LINES-1:0] lines_ok;
  logic         [ SPARES-1:0] retired_set;
  logic                       record_written;
  logic                       record_pending;
  logic                       record_committed;
  logic                       reads_none;
  logic         [  LINES-1:0] verified;

  cbr_repair_shadow u_shadow (
      .clk             (clk),
      .rst_n           (rst_n),
      .cmd_valid       (cmd_valid),
      .cmd_ready       (cmd_ready),
      .cmd_bank        (cmd_bank),
      .cmd_lsect       (cmd_lsect),
      .cmd_mode        (cmd_mode),
      .cmd_queued      (cmd_queued),
      .cmd_psect       (cmd_psect),
      .cand_valid      (cand_valid),
      .cand_lsect      (cand_lsect),
      .done            (done),
      .bank_mode       (bank_mode),
      .rd_req_valid    (rd_req_valid),
      .rd_req_ready    (rd_req_ready),
      .rd_req_addr     (rd_req_addr),
      .rd_rsp_valid    (rd_rsp_valid),
      .rd_rsp_status   (rd_rsp_status),
      .rd_rsp_data     (rd_rsp_data),
      .rd_rsp_data_hi  (rd_rsp_data_hi),
      .rd_rsp_double   (rd_rsp_double),
      .pe_cmd_valid    (pe_cmd_valid),
      .pe_cmd_ready    (pe_cmd_ready),
      .pe_cmd_op       (pe_cmd_op),
      .pe_cmd_addr     (pe_cmd_addr),
      .pe_done         (pe_done),
      .pe_status       (pe_status),
      .rec_cmd_valid   (rec_cmd_valid),
      .rec_cmd_ready   (rec_cmd_ready),
      .rec_cmd_table   (rec_cmd_table),
      .rec_done        (rec_done),
      .rec_committed   (rec_committed),
      .rec_ready       (rec_ready),
      .rec_busy        (rec_busy),
      .rec_error       (rec_error),
      .rec_table       (rec_table),
      .skip_valid      (skip_valid),
      .skip_line       (skip_line),
      .accept          (accept),
      .refuse          (refuse),
      .new_drop        (new_drop),
      .active          (active),
      .bank            (bank),
      .pair_mode       (pair_mode),
      .lsect           (lsect),
      .mode            (mode),
      .refresh         (refresh),
      .place_main      (place_main),
      .place_mapped    (place_mapped),
      .start_table     (start_table),
      .committed       (committed),
      .taken_table     (taken_table),
      .source          (source),
      .copy_source     (copy_source),
      .refused_q       (refused_q),
      .dropped_q       (dropped_q),
      .dropped_queued_q(dropped_queued_q),
      .commits         (commits),
      .pe_outstanding  (pe_outstanding),
      .dest_valid      (dest_valid),
      .dest            (dest),
      .erased_ok       (erased_ok),
      .lines_ok        (lines_ok),
      .retired_set     (retired_set),
      .record_written  (record_written),
      .record_pending  (record_pending),
      .record_committed(record_committed),
      .reads_none      (reads_none),
      .verified        (verified)
  );

  // ports of the bank of the running command
  logic                 sel_rd_valid;
  logic                 sel_rd_ready;
  logic   [PSECT_W-1:0] sel_rd_psect;
  ref_t                 sel_rd_ref;
  vote_e                sel_rd_votes;
  logic                 sel_rd_pair;
  logic   [ LINE_W-1:0] sel_rd_line;
  logic                 sel_rsp_valid;
  logic                 sel_pe_valid;
  pe_op_e               sel_pe_op;
  maddr_t               sel_pe_addr;
  logic                 sel_rec_valid;
  logic                 sel_rec_done;
  logic                 sel_rec_committed;

  assign sel_rd_valid      = rd_req_valid[bank];
  assign sel_rd_ready      = rd_req_ready[bank];
  assign sel_rd_psect      = rd_req_addr[bank].psect;
  assign sel_rd_ref        = rd_req_ref[bank];
  assign sel_rd_votes      = rd_req_votes[bank];
  assign sel_rd_pair       = rd_req_pair[bank];
  assign sel_rd_line       = rd_req_addr[bank].line;
  assign sel_rsp_valid     = rd_rsp_valid[bank];
  assign sel_pe_valid      = pe_cmd_valid[bank];
  assign sel_pe_op         = pe_cmd_op[bank];
  assign sel_pe_addr       = pe_cmd_addr[bank];
  assign sel_rec_valid     = rec_cmd_valid[bank];
  assign sel_rec_done      = rec_done[bank];
  assign sel_rec_committed = rec_committed[bank];

  // ---------------------------------------------------------------------------
  // Expected disturb releases
  // ---------------------------------------------------------------------------
  // bits 0 to 7 are the spares, bit 8 the main sector of L
  logic [SPARES:0] release_due;
  logic [SPARES:0] release_pending;
  logic            release_seen_ok;
  logic            main_before;
  logic            main_after;

  always_comb begin
    main_before = 1'b1;
    main_after  = 1'b1;
    for (int index = 0; index < SPARES; index++) begin
      release_due[index] = taken_table[index] != committed[index] &&
          !spare_in_use(taken_table[index].state);
      if (spare_in_use(committed[index].state) && committed[index].lsect == lsect) begin
        main_before = 1'b0;
      end
      if (spare_in_use(taken_table[index].state) && taken_table[index].lsect == lsect) begin
        main_after = 1'b0;
      end
    end
    release_due[SPARES] = main_before && !main_after;
  end

  always_comb begin
    release_seen_ok = 1'b0;
    if (release_psect[bank] == {1'b0, lsect}) release_seen_ok = release_pending[SPARES];
    for (int index = 0; index < SPARES; index++) begin
      if (release_psect[bank] == spare_psect(SPARE_W'(index))) begin
        release_seen_ok = release_pending[index];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      release_pending <= '0;
    end else begin
      if (active && release_valid[bank]) begin
        for (int index = 0; index < SPARES; index++) begin
          if (release_psect[bank] == spare_psect(SPARE_W'(index))) release_pending[index] <= 1'b0;
        end
        if (release_psect[bank] == {1'b0, lsect}) release_pending[SPARES] <= 1'b0;
      end
      if (active && sel_rec_done && sel_rec_committed) release_pending <= release_due;
      if (accept) release_pending <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Expected disturb clears
  // ---------------------------------------------------------------------------
  // A refresh clears its source and, when a record of its own moved L, the
  // sector that L ends on in the committed table.
  logic [PSECT_W-1:0] placed;
  logic               source_cleared;
  logic               placed_cleared;
  logic               clear_seen_ok;

  always_comb begin
    placed = {1'b0, lsect};
    for (int index = SPARES - 1; index >= 0; index--) begin
      if (spare_in_use(committed[index].state) && committed[index].lsect == lsect) begin
        placed = spare_psect(SPARE_W'(index));
      end
    end
  end

  assign clear_seen_ok = (clear_psect[bank] == source && !source_cleared) ||
      (clear_psect[bank] == placed && placed != source && !placed_cleared);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      source_cleared <= 1'b0;
      placed_cleared <= 1'b0;
    end else if (accept) begin
      source_cleared <= 1'b0;
      placed_cleared <= 1'b0;
    end else if (active && clear_valid[bank]) begin
      if (clear_psect[bank] == source) source_cleared <= 1'b1;
      else if (clear_psect[bank] == placed) placed_cleared <= 1'b1;
    end
  end

  // The register block may take a queue head from the cycle after done, so
  // a command ends only once the counters of its bank have reported every
  // event of it in their queue view, in a cycle after its last event.
  logic event_open;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_open <= 1'b0;
    end else if (release_valid != '0 || clear_valid != '0) begin
      event_open <= 1'b1;
    end else if (events_settled[bank]) begin
      event_open <= 1'b0;
    end
  end

  // Every check also needs rst_n high in the previous cycle, because $past,
  // $stable and |=> would otherwise look at values from before a reset edge.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Command handshake
  // ---------------------------------------------------------------------------
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && cmd_ready |-> !busy)
  else $error("repair command ready while busy");

  a_refused :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && accept && refuse |=> done && status == REPAIR_REFUSED && !busy)
  else $error("repair command not refused with the record store not ready, busy or in error");

  a_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && accept && !refuse && new_drop |=> done && status == REPAIR_DROPPED && !busy &&
      hold == '0)
  else $error("refresh not dropped at once");

  a_not_dropped :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && accept && !refuse && !new_drop |=> busy && !done)
  else $error("command not started");

  a_dropped_lsect :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && dropped_queued_q && done |-> result_lsect == '0)
  else $error("dropped queue entry with a logical sector");

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && !done |-> busy && hold[bank] && hold_lsect == lsect)
  else $error("hold or busy low between accept and done, or not on the resolved sector");

  a_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && done |-> result_lsect == lsect && result_source == source)
  else $error("result sector or source differs from the command");

  a_hold_one_bank :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !(&hold))
  else $error("hold high for both banks");

  // Outputs leave reset idle. This check runs without the one-cycle delay of
  // the others, because a wrong reset value shows only in that first cycle.
  a_reset_idle :
  assert property (@(posedge clk) !rst_n |=> !done && !busy && hold == '0)
  else $error("engine not idle in the first cycle after reset");

  // A read raised before the copy stopped stays up until it is taken, so only
  // a new request counts.
  a_no_read_in_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && (record_pending || sel_rec_valid) && sel_rd_valid |->
      $past(
      sel_rd_valid
  ) && !$past(
      sel_rd_ready
  ))
  else $error("read raised during a record write");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |=> !done)
  else $error("repair done longer than one cycle");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done |-> (active || refused_q || dropped_q) && !busy)
  else $error("repair done without a command");
  // ---------------------------------------------------------------------------
  // Program and erase commands
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    a_pe_spare_only :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && pe_cmd_valid[b] |-> active && bank == BANK_W'(b) && !pe_cmd_lsect_valid[b] &&
        ((pe_cmd_addr[b].psect >= PSECT_W'(PSECT_SPARE_BASE) &&
          pe_cmd_addr[b].psect < PSECT_W'(PSECT_INFO_BASE) &&
          start_table[pe_cmd_addr[b].psect[SPARE_W-1:0]].state == SPARE_FREE) ||
         (refresh && !place_mapped && pe_cmd_addr[b].psect == {1'b0, lsect})))
    else $error("program or erase outside the free spares and the refreshed main sector");

    a_pe_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && pe_cmd_valid[b] && !pe_cmd_ready[b] |=>
        pe_cmd_valid[b] && $stable(
        pe_cmd_op[b]
    ) && $stable(
        pe_cmd_addr[b]
    ) && $stable(
        pe_cmd_data[b]
    ) && $stable(
        pe_cmd_data_hi[b]
    ))
    else $error("program or erase command changed before it was taken");

    a_rd_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && rd_req_valid[b] && !rd_req_ready[b] |=>
        rd_req_valid[b] && $stable(
        rd_req_addr[b]
    ) && $stable(
        rd_req_ref[b]
    ))
    else $error("source read changed before it was taken");

    a_rd_op :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && rd_req_valid[b] |-> rd_req_op[b] == OP_READ)
    else $error("source request that is not a read");

    a_rec_held :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && rec_cmd_valid[b] && !rec_cmd_ready[b] |=>
        rec_cmd_valid[b] && $stable(
        rec_cmd_table[b]
    ))
    else $error("record write changed before it was taken");

    a_idle_port :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && !(active && bank == BANK_W'(b)) && !(done && bank == BANK_W'(b)) |->
        !rd_req_valid[b] && rd_req_addr[b] == '0 && rd_req_ref[b] == '0 && !rd_req_pair[b] &&
        !pe_cmd_valid[b] && pe_cmd_addr[b] == '0 && pe_cmd_data[b] == '0 &&
        pe_cmd_data_hi[b] == '0 &&
        !rec_cmd_valid[b] && rec_cmd_table[b] == '0)
    else $error("bank port not constant while not in use");

    // events only for the running command, the clear with its done
    a_release_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && release_valid[b] |-> active && bank == BANK_W'(b))
    else $error("release outside a command or on the other bank");

    a_clear_in_refresh :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && clear_valid[b] |-> active && !done && refresh && bank == BANK_W'(b))
    else $error("clear outside a running refresh or on the other bank");
  end

  a_pe_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_pe_valid |-> !pe_outstanding)
  else $error("program or erase issued while one is outstanding");

  a_erase_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_pe_valid && sel_pe_op == PE_PROG |->
      dest_valid && erased_ok && sel_pe_addr.psect == dest)
  else $error("program of a sector that was not erased in this command");

  a_erase_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_pe_valid && sel_pe_op == PE_ERASE |-> sel_pe_addr.line == '0)
  else $error("erase command with a line address");

  a_skip_all_ones :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && skip_valid |-> skip_data == '1 && (!pair_mode || skip_data_hi == '1) &&
      dest_valid && erased_ok)
  else $error("line or pair left unprogrammed that is not all ones");

  a_program_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && pair_mode && sel_pe_valid && sel_pe_op == PE_PROG |->
      !sel_pe_addr.line[0])
  else $error("pair program at an odd line");

  // ---------------------------------------------------------------------------
  // Source reads
  // ---------------------------------------------------------------------------
  // The reads of a copy use the nominal code of the bank after the edge that
  // accepted the repair command, which is the registered code of the next
  // cycle. A request still held from an earlier copy keeps its own code.
  ref_t copy_nominal;
  logic copy_start_q;
  logic rd_held_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      copy_nominal <= '0;
      copy_start_q <= 1'b0;
      rd_held_q    <= 1'b0;
    end else begin
      copy_start_q <= accept && !refuse && !new_drop;
      if (copy_start_q) copy_nominal <= bank_nominal[bank];
      rd_held_q <= active && sel_rd_valid && !sel_rd_ready;
    end
  end

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid |-> sel_rd_votes == VOTE_1 && mode != REPAIR_NO_COPY &&
      (sel_rd_psect == copy_source || (refresh && dest_valid && sel_rd_psect == dest)))
  else $error("read not of the copy source or the refresh destination with one vote");

  a_read_pair :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid |-> sel_rd_pair == pair_mode &&
      (!pair_mode || !sel_rd_line[0]))
  else $error("read not by pairs in BCH mode, or by pairs in SECDED mode");

  a_read_copy_nominal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid && !rd_held_q |-> sel_rd_ref == copy_nominal)
  else $error("read not at the nominal code taken at the command start");

  a_read_after_erase_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid |-> dest_valid || pe_outstanding || |retired_set)
  else $error("source read before the engine took the erase");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rsp_valid |-> !reads_none)
  else $error("read answer without a request");

  a_reads_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> reads_none && !pe_outstanding)
  else $error("repair done with reads or a command still outstanding");

  // ---------------------------------------------------------------------------
  // Disturb events
  // ---------------------------------------------------------------------------
  a_release_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && release_valid[bank] |-> release_seen_ok)
  else $error("release of a sector that the last record did not move off, free or retire");

  a_release_all :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> release_pending == '0)
  else $error("command ended before all its releases");

  a_release_before_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rec_valid |-> release_pending == '0)
  else $error("record write started before the releases of the last one");

  a_clear_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && clear_valid[bank] |->
      clear_seen_ok && release_pending == '0 && !record_pending && !sel_rec_valid)
  else $error("clear of a sector other than the source or the written end sector, or twice");

  a_clear_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && refresh |-> source_cleared &&
      (placed == source || placed_cleared))
  else $error("refresh ended without the clears of its source and its written end sector");

  a_events_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> !event_open)
  else $error("command ended before its last disturb event reached the queue view");

  a_no_event_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && !active |-> release_valid == '0 && clear_valid == '0)
  else $error("disturb event for a refused or dropped command");

  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q |-> bank_hold == (busy ? NUM_BANKS'(1) << bank : '0))
  else $error("bank codes held other than by the running repair");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {
        cmd_ready,
        busy,
        done,
        hold,
        rd_req_valid,
        pe_cmd_valid,
        rec_cmd_valid,
        release_valid,
        clear_valid
      }
  ))
  else $error("repair control output unknown");

endmodule

bind cbr_repair cbr_repair_chk u_repair_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .bank_nominal      (bank_nominal),
    .bank_mode         (bank_mode),
    .bank_hold         (bank_hold),
    .cmd_valid         (cmd.cmd_valid),
    .cmd_ready         (cmd.cmd_ready),
    .cmd_bank          (cmd.cmd_bank),
    .cmd_lsect         (cmd.cmd_lsect),
    .cmd_mode          (cmd.cmd_mode),
    .cmd_queued        (cmd.cmd_queued),
    .cmd_psect         (cmd.cmd_psect),
    .cand_valid        (cmd.cand_valid),
    .cand_lsect        (cmd.cand_lsect),
    .busy              (cmd.busy),
    .done              (cmd.done),
    .status            (cmd.status),
    .retired           (cmd.retired),
    .result_lsect      (cmd.result_lsect),
    .result_source     (cmd.result_source),
    .hold              (cmd.hold),
    .hold_lsect        (cmd.hold_lsect),
    .rd_req_valid      ({rd_1.req_valid, rd_0.req_valid}),
    .rd_req_ready      ({rd_1.req_ready, rd_0.req_ready}),
    .rd_req_op         ({rd_1.req_op, rd_0.req_op}),
    .rd_req_addr       ({rd_1.req_addr, rd_0.req_addr}),
    .rd_req_ref        ({rd_1.req_ref, rd_0.req_ref}),
    .rd_req_votes      ({rd_1.req_votes, rd_0.req_votes}),
    .rd_req_pair       ({rd_1.req_pair, rd_0.req_pair}),
    .rd_rsp_valid      ({rd_1.rsp_valid, rd_0.rsp_valid}),
    .rd_rsp_status     ({rd_1.rsp_status, rd_0.rsp_status}),
    .rd_rsp_data       ({rd_1.rsp_data, rd_0.rsp_data}),
    .rd_rsp_data_hi    ({rd_1.rsp_data_hi, rd_0.rsp_data_hi}),
    .rd_rsp_double     ({rd_1.rsp_double, rd_0.rsp_double}),
    .pe_cmd_valid      ({pe_1.cmd_valid, pe_0.cmd_valid}),
    .pe_cmd_ready      ({pe_1.cmd_ready, pe_0.cmd_ready}),
    .pe_cmd_op         ({pe_1.cmd_op, pe_0.cmd_op}),
    .pe_cmd_addr       ({pe_1.cmd_addr, pe_0.cmd_addr}),
    .pe_cmd_data       ({pe_1.cmd_data, pe_0.cmd_data}),
    .pe_cmd_data_hi    ({pe_1.cmd_data_hi, pe_0.cmd_data_hi}),
    .pe_cmd_lsect_valid({pe_1.cmd_lsect_valid, pe_0.cmd_lsect_valid}),
    .pe_done           ({pe_1.done, pe_0.done}),
    .pe_status         ({pe_1.status, pe_0.status}),
    .rec_cmd_valid     ({rec_1.cmd_valid, rec_0.cmd_valid}),
    .rec_cmd_ready     ({rec_1.cmd_ready, rec_0.cmd_ready}),
    .rec_cmd_table     ({rec_1.cmd_table, rec_0.cmd_table}),
    .rec_done          ({rec_1.done, rec_0.done}),
    .rec_committed     ({rec_1.committed, rec_0.committed}),
    .rec_ready         ({rec_1.ready, rec_0.ready}),
    .rec_busy          ({rec_1.busy, rec_0.busy}),
    .rec_error         ({rec_1.rec_error, rec_0.rec_error}),
    .rec_table         ({rec_1.table_, rec_0.table_}),
    .release_valid     ({dist_1.release_valid, dist_0.release_valid}),
    .release_psect     ({dist_1.release_psect, dist_0.release_psect}),
    .clear_valid       ({dist_1.clear_valid, dist_0.clear_valid}),
    .clear_psect       ({dist_1.clear_psect, dist_0.clear_psect}),
    .events_settled    ({dist_1.events_settled, dist_0.events_settled}),
    .skip_valid        (state_q == ST_COPY && head_valid && !line_bad && line_ones),
    .skip_line         (line_q),
    .skip_data         (line_data),
    .skip_data_hi      (line_data_hi)
);
