// =============================================================================
// cbr_repair_chk.sv : relocation and refresh engine assertions and bind
// =============================================================================

module cbr_repair_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ref_t [NUM_BANKS-1:0] bank_nominal,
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
    input logic      [NUM_BANKS-1:0] rd_rsp_valid,
    input bank_rsp_e [NUM_BANKS-1:0] rd_rsp_status,
    input line_t     [NUM_BANKS-1:0] rd_rsp_data,
    input logic      [NUM_BANKS-1:0] rd_rsp_double,

    input logic       [NUM_BANKS-1:0] pe_cmd_valid,
    input logic       [NUM_BANKS-1:0] pe_cmd_ready,
    input pe_op_e     [NUM_BANKS-1:0] pe_cmd_op,
    input maddr_t     [NUM_BANKS-1:0] pe_cmd_addr,
    input line_t      [NUM_BANKS-1:0] pe_cmd_data,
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

    // a line that needs no program ends without a command
    input logic               skip_valid,
    input logic  [LINE_W-1:0] skip_line,
    input line_t              skip_data
);

  localparam int unsigned OUTSTANDING_W = 4;
  localparam int unsigned TRACK_DEPTH = 16;
  localparam int unsigned TRACK_W = $clog2(TRACK_DEPTH);

  typedef enum logic [1:0] {
    PLACE_MAIN   = 2'd0,
    PLACE_HOME   = 2'd1,
    PLACE_MAPPED = 2'd2
  } place_e;

  // ---------------------------------------------------------------------------
  // Resolution of a new command, from the table of its bank
  // ---------------------------------------------------------------------------
  logic                       new_refresh;
  logic         [LSECT_W-1:0] new_lsect;
  logic                       new_on_spare;
  logic         [SPARE_W-1:0] new_spare;
  logic                       new_queue_drop;
  logic                       new_drop;
  spare_table_t               new_table;

  assign new_refresh = cmd_mode == REPAIR_REFRESH;
  assign new_table   = rec_table[cmd_bank];

  always_comb begin
    new_lsect      = cmd_lsect;
    new_on_spare   = 1'b0;
    new_spare      = '0;
    new_queue_drop = 1'b0;
    if (new_refresh && cmd_queued) begin
      if (cmd_psect < PSECT_W'(PSECT_SPARE_BASE)) begin
        new_lsect = cmd_psect[LSECT_W-1:0];
      end else if (cmd_psect < PSECT_W'(PSECT_INFO_BASE)) begin
        new_spare      = cmd_psect[SPARE_W-1:0];
        new_on_spare   = spare_in_use(new_table[new_spare].state);
        new_lsect      = new_table[new_spare].lsect;
        new_queue_drop = !new_on_spare;
      end else begin
        new_queue_drop = 1'b1;
      end
    end
    if (!(new_refresh && cmd_queued && cmd_psect >= PSECT_W'(PSECT_SPARE_BASE))) begin
      for (int index = SPARES - 1; index >= 0; index--) begin
        if (spare_in_use(new_table[index].state) && new_table[index].lsect == new_lsect) begin
          new_on_spare = 1'b1;
          new_spare    = SPARE_W'(index);
        end
      end
      if (new_refresh && cmd_queued && new_on_spare) new_queue_drop = 1'b1;
    end
    new_drop = new_refresh &&
        (new_queue_drop || (cand_valid[cmd_bank] && cand_lsect[cmd_bank] == new_lsect));
  end

  // ---------------------------------------------------------------------------
  // Command shadow
  // ---------------------------------------------------------------------------
  logic                             accept;
  logic                             refuse;
  logic                             active;
  logic         [       BANK_W-1:0] bank;
  logic         [      LSECT_W-1:0] lsect;
  repair_mode_e                     mode;
  logic                             refresh;
  place_e                           place;
  logic         [      SPARE_W-1:0] home;
  spare_table_t                     start_table;
  spare_table_t                     committed;
  spare_table_t                     taken_table;
  logic         [      PSECT_W-1:0] source;
  logic         [      PSECT_W-1:0] copy_source;
  logic                             refused_q;
  logic                             dropped_q;
  logic                             dropped_queued_q;
  int unsigned                      commits;

  logic                             pe_accept;
  logic                             pe_outstanding;
  pe_op_e                           pe_op_last;
  maddr_t                           pe_addr_last;
  logic                             dest_valid;
  logic         [      PSECT_W-1:0] dest;
  logic                             erased_ok;
  logic         [        LINES-1:0] lines_ok;
  logic         [       SPARES-1:0] retired_set;
  logic                             record_written;
  logic                             record_pending;
  logic                             record_committed;
  logic         [OUTSTANDING_W-1:0] reads_outstanding;

  logic                             sel_rd_valid;
  logic                             sel_rd_ready;
  logic         [      PSECT_W-1:0] sel_rd_psect;
  ref_t                             sel_rd_ref;
  vote_e                            sel_rd_votes;
  logic                             sel_rsp_valid;
  logic                             sel_pe_valid;
  logic                             sel_pe_ready;
  pe_op_e                           sel_pe_op;
  maddr_t                           sel_pe_addr;
  logic                             sel_pe_done;
  pe_status_e                       sel_pe_status;
  logic                             sel_rec_valid;
  logic                             sel_rec_ready;
  spare_table_t                     sel_rec_table;
  logic                             sel_rec_done;
  logic                             sel_rec_committed;

  assign accept            = cmd_valid && cmd_ready;
  assign refuse            = !rec_ready[cmd_bank] || rec_busy[cmd_bank] || rec_error[cmd_bank];

  assign sel_rd_valid      = rd_req_valid[bank];
  assign sel_rd_ready      = rd_req_ready[bank];
  assign sel_rd_psect      = rd_req_addr[bank].psect;
  assign sel_rd_ref        = rd_req_ref[bank];
  assign sel_rd_votes      = rd_req_votes[bank];
  assign sel_rsp_valid     = rd_rsp_valid[bank];
  assign sel_pe_valid      = pe_cmd_valid[bank];
  assign sel_pe_ready      = pe_cmd_ready[bank];
  assign sel_pe_op         = pe_cmd_op[bank];
  assign sel_pe_addr       = pe_cmd_addr[bank];
  assign sel_pe_done       = pe_done[bank];
  assign sel_pe_status     = pe_status[bank];
  assign sel_rec_valid     = rec_cmd_valid[bank];
  assign sel_rec_ready     = rec_cmd_ready[bank];
  assign sel_rec_table     = rec_cmd_table[bank];
  assign sel_rec_done      = rec_done[bank];
  assign sel_rec_committed = rec_committed[bank];

  assign pe_accept         = active && sel_pe_valid && sel_pe_ready;

  // ---------------------------------------------------------------------------
  // Read-back tracking
  // ---------------------------------------------------------------------------
  // A destination line counts as read back once its read without a double
  // error is followed by an equal read of another sector at that line. The
  // first pair that fails ends the read-back, and a spare whose own line
  // failed with a clean source line is retired.
  maddr_t [TRACK_DEPTH-1:0] track_addr;
  logic   [    TRACK_W-1:0] track_write;
  logic   [    TRACK_W-1:0] track_read;
  logic   [      LINES-1:0] verified;
  logic                     dest_pending;
  logic                     dest_line_ok;
  logic                     dest_line_error;
  logic   [     LINE_W-1:0] dest_line;
  line_t                    dest_data;
  logic                     readback_stopped;
  logic                     readback_retire;
  maddr_t                   rsp_addr;
  logic                     pair_now;
  logic                     source_clean;

  assign rsp_addr = track_addr[track_read];
  assign pair_now        = active && sel_rsp_valid && !(dest_valid && rsp_addr.psect == dest) &&
                           dest_pending && !readback_stopped && rsp_addr.line == dest_line;
  assign source_clean = rd_rsp_status[bank] == RSP_OK && !rd_rsp_double[bank];
  assign readback_retire = pair_now && source_clean && !dest_line_error &&
                           (!dest_line_ok || rd_rsp_data[bank] != dest_data) &&
                           dest >= PSECT_W'(PSECT_SPARE_BASE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      track_addr       <= '0;
      track_write      <= '0;
      track_read       <= '0;
      verified         <= '0;
      dest_pending     <= 1'b0;
      dest_line_ok     <= 1'b0;
      dest_line_error  <= 1'b0;
      dest_line        <= '0;
      dest_data        <= '0;
      readback_stopped <= 1'b0;
    end else begin
      if (active && sel_rd_valid && sel_rd_ready) begin
        track_addr[track_write] <= rd_req_addr[bank];
        track_write             <= track_write + TRACK_W'(1);
      end
      if (active && sel_rsp_valid) begin
        track_read <= track_read + TRACK_W'(1);
        if (dest_valid && rsp_addr.psect == dest) begin
          dest_pending    <= 1'b1;
          dest_line_ok    <= rd_rsp_status[bank] == RSP_OK && !rd_rsp_double[bank];
          dest_line_error <= rd_rsp_status[bank] != RSP_OK;
          dest_line       <= rsp_addr.line;
          dest_data       <= rd_rsp_data[bank];
        end else begin
          dest_pending <= 1'b0;
        end
      end
      if (pair_now) begin
        if (source_clean && dest_line_ok && rd_rsp_data[bank] == dest_data) begin
          verified[dest_line] <= 1'b1;
        end else begin
          readback_stopped <= 1'b1;
        end
      end
      if (pe_accept) begin
        if (sel_pe_op == PE_ERASE) begin
          verified         <= '0;
          readback_stopped <= 1'b0;
        end else begin
          verified[sel_pe_addr.line] <= 1'b0;
        end
      end
      if (accept) begin
        track_write      <= '0;
        track_read       <= '0;
        dest_pending     <= 1'b0;
        readback_stopped <= 1'b0;
      end
    end
  end

  // source sector from the table at the start
  always_comb begin
    source = {1'b0, lsect};
    for (int index = SPARES - 1; index >= 0; index--) begin
      if (spare_in_use(start_table[index].state) && start_table[index].lsect == lsect) begin
        source = spare_psect(SPARE_W'(index));
      end
    end
  end

  // The copy back of a main-sector refresh reads the spare of its first record.
  always_comb begin
    copy_source = source;
    if (refresh && place == PLACE_MAIN && commits == 1) begin
      for (int index = 0; index < SPARES; index++) begin
        if (committed[index].state == SPARE_HOME && committed[index].lsect == lsect) begin
          copy_source = spare_psect(SPARE_W'(index));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active            <= 1'b0;
      refused_q         <= 1'b0;
      dropped_q         <= 1'b0;
      dropped_queued_q  <= 1'b0;
      bank              <= '0;
      lsect             <= '0;
      mode              <= REPAIR_COPY;
      refresh           <= 1'b0;
      place             <= PLACE_MAIN;
      home              <= '0;
      start_table       <= '0;
      committed         <= '0;
      taken_table       <= '0;
      commits           <= 0;
      pe_outstanding    <= 1'b0;
      pe_op_last        <= PE_PROG;
      pe_addr_last      <= '0;
      dest_valid        <= 1'b0;
      dest              <= '0;
      erased_ok         <= 1'b0;
      lines_ok          <= '0;
      retired_set       <= '0;
      record_written    <= 1'b0;
      record_pending    <= 1'b0;
      record_committed  <= 1'b0;
      reads_outstanding <= '0;
    end else begin
      refused_q        <= accept && refuse;
      dropped_q        <= accept && !refuse && new_drop;
      dropped_queued_q <= accept && !refuse && new_drop && cmd_queued;

      if (accept && !refuse && !new_drop) begin
        active <= 1'b1;
        bank <= cmd_bank;
        lsect <= new_lsect;
        mode <= cmd_mode;
        refresh <= new_refresh;
        home <= new_spare;
        place            <= !new_on_spare ? PLACE_MAIN :
            new_table[new_spare].state == SPARE_HOME ? PLACE_HOME : PLACE_MAPPED;
        start_table <= new_table;
        committed <= new_table;
        commits <= 0;
        dest_valid <= 1'b0;
        erased_ok <= 1'b0;
        lines_ok <= '0;
        retired_set <= '0;
        record_written <= 1'b0;
        record_pending <= 1'b0;
        record_committed <= 1'b0;
      end else if (done) begin
        active <= 1'b0;
      end

      // program and erase results on the destination
      if (pe_accept) begin
        pe_outstanding <= 1'b1;
        pe_op_last     <= sel_pe_op;
        pe_addr_last   <= sel_pe_addr;
        if (sel_pe_op == PE_ERASE) begin
          dest_valid <= 1'b1;
          dest       <= sel_pe_addr.psect;
          erased_ok  <= 1'b0;
          lines_ok   <= '0;
        end
      end else if (active && sel_pe_done) begin
        pe_outstanding <= 1'b0;
        if (sel_pe_status == PE_OK) begin
          if (pe_op_last == PE_ERASE) erased_ok <= 1'b1;
          else lines_ok[pe_addr_last.line] <= 1'b1;
        end else if ((sel_pe_status == PE_EXHAUSTED || sel_pe_status == PE_NOT_BLANK) &&
                     pe_addr_last.psect >= PSECT_W'(PSECT_SPARE_BASE)) begin
          retired_set[pe_addr_last.psect[SPARE_W-1:0]] <= 1'b1;
          dest_valid                                   <= 1'b0;
        end
      end
      if (readback_retire) retired_set[dest[SPARE_W-1:0]] <= 1'b1;
      if (active && skip_valid) lines_ok[skip_line] <= 1'b1;

      if (active && sel_rec_valid && sel_rec_ready) begin
        record_written <= 1'b1;
        record_pending <= 1'b1;
        taken_table    <= sel_rec_table;
      end
      if (active && sel_rec_done) begin
        record_pending <= 1'b0;
        if (sel_rec_committed) begin
          record_committed <= 1'b1;
          committed        <= taken_table;
          commits          <= commits + 1;
        end
      end

      if (active || accept) begin
        reads_outstanding <= reads_outstanding +
            OUTSTANDING_W'(sel_rd_valid && sel_rd_ready) - OUTSTANDING_W'(sel_rsp_valid);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected record
  // ---------------------------------------------------------------------------
  logic                    record_maps;
  logic                    record_ok;
  int unsigned             mapped_count;
  int unsigned             start_count;
  logic        [SPARE_W:0] retired_count;

  always_comb begin
    record_maps   = 1'b0;
    record_ok     = 1'b1;
    mapped_count  = 0;
    start_count   = 0;
    retired_count = '0;
    for (int index = 0; index < SPARES; index++) begin
      if (spare_in_use(sel_rec_table[index].state) && sel_rec_table[index].lsect == lsect) begin
        mapped_count++;
        if (!(spare_in_use(start_table[index].state) && start_table[index].lsect == lsect)) begin
          record_maps = 1'b1;
        end
      end
      if (spare_in_use(start_table[index].state) && start_table[index].lsect == lsect) begin
        start_count++;
      end
      if (retired_set[index]) retired_count = retired_count + 1'b1;
    end

    for (int index = 0; index < SPARES; index++) begin
      if (record_maps && dest_valid && spare_psect(SPARE_W'(index)) == dest) begin
        if (sel_rec_table[index] != spare_entry_t'{state: SPARE_MAPPED, lsect: lsect}) begin
          record_ok = 1'b0;
        end
      end else if (record_maps && spare_in_use(
              start_table[index].state
          ) && start_table[index].lsect == lsect) begin
        if (sel_rec_table[index].state != SPARE_RETIRED) record_ok = 1'b0;
      end else if (retired_set[index]) begin
        if (sel_rec_table[index].state != SPARE_RETIRED) record_ok = 1'b0;
      end else if (sel_rec_table[index] != start_table[index]) begin
        record_ok = 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Expected refresh record, from the sequence table
  // ---------------------------------------------------------------------------
  // Against the last committed table, a refresh record retires the spares
  // that failed and makes one of the steps of its sequence. A spare that
  // takes L must hold a full read-back, and so must the main sector when L
  // goes home.
  logic refresh_ok;
  logic refresh_new_home;
  logic refresh_names_dest;
  logic refresh_goes_home;
  int   changed;

  always_comb begin
    refresh_ok         = 1'b1;
    refresh_new_home   = 1'b0;
    refresh_names_dest = 1'b0;
    refresh_goes_home  = 1'b0;
    changed            = 0;
    for (int index = 0; index < SPARES; index++) begin
      spare_entry_t prior;
      spare_entry_t later;
      prior = committed[index];
      later = sel_rec_table[index];
      if (later.state == SPARE_HOME && prior.state != SPARE_HOME) refresh_new_home = 1'b1;
      if (retired_set[index] && prior.state == SPARE_FREE) begin
        if (later.state != SPARE_RETIRED) refresh_ok = 1'b0;
      end else if (later != prior) begin
        changed++;
        if (prior.state == SPARE_FREE && spare_in_use(later.state)) begin
          // a free spare takes L, in state 3 only for a main sector
          refresh_names_dest = 1'b1;
          if (later.lsect != lsect || !dest_valid || dest != spare_psect(SPARE_W'(index))) begin
            refresh_ok = 1'b0;
          end
          if (later.state != (place == PLACE_MAIN ? SPARE_HOME : SPARE_MAPPED)) refresh_ok = 1'b0;
          if (commits != 0) refresh_ok = 1'b0;
        end else if (spare_in_use(
                prior.state
            ) && prior.lsect == lsect && later.state == SPARE_FREE) begin
          // the spare L was on is freed
          if (place == PLACE_MAPPED) begin
            if (commits != 0) refresh_ok = 1'b0;
          end else begin
            refresh_goes_home = 1'b1;
            if (prior.state != SPARE_HOME) refresh_ok = 1'b0;
          end
        end else if (prior.state == SPARE_HOME && prior.lsect == lsect && later == spare_entry_t
'{state: SPARE_MAPPED, lsect: lsect}
            ) begin
          // kept on its spare after a failure of the main sector
        end else begin
          refresh_ok = 1'b0;
        end
      end
    end
    if (place == PLACE_MAPPED && changed != 0 && changed != 2) refresh_ok = 1'b0;
    if (place != PLACE_MAPPED && changed > 1) refresh_ok = 1'b0;
    if (changed == 0 && retired_set == '0) refresh_ok = 1'b0;
    if (commits >= (place == PLACE_MAIN ? 2 : 1)) refresh_ok = 1'b0;
  end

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

  a_retired_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> retired == retired_count)
  else $error("retired count differs from the spares that failed");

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
         (refresh && place != PLACE_MAPPED && pe_cmd_addr[b].psect == {1'b0, lsect})))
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
        !rd_req_valid[b] && rd_req_addr[b] == '0 && rd_req_ref[b] == '0 &&
        !pe_cmd_valid[b] && pe_cmd_addr[b] == '0 && pe_cmd_data[b] == '0 &&
        !rec_cmd_valid[b] && rec_cmd_table[b] == '0)
    else $error("bank port not constant while not in use");

    // events only for the running command, the clear with its done
    a_release_active :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && release_valid[b] |-> active && bank == BANK_W'(b))
    else $error("release outside a command or on the other bank");

    a_clear_at_end :
    assert property (@(posedge clk) disable iff (!rst_n)
        rst_n_q && clear_valid[b] |-> active && done && refresh && bank == BANK_W'(b) &&
        clear_psect[b] == source)
    else $error("clear other than of the refreshed source at the end of a refresh");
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
      rst_n_q && active && skip_valid |-> skip_data == '1 && dest_valid && erased_ok)
  else $error("line left unprogrammed that is not all ones");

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
      rst_n_q && active && sel_rsp_valid |-> reads_outstanding != '0)
  else $error("read answer without a request");

  a_reads_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> reads_outstanding == '0 && !pe_outstanding)
  else $error("repair done with reads or a command still outstanding");

  // ---------------------------------------------------------------------------
  // Relocation record
  // ---------------------------------------------------------------------------
  a_record_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && !refresh && sel_rec_valid && record_maps |->
      dest_valid && erased_ok && (mode == REPAIR_NO_COPY || &lines_ok))
  else $error("record write before every line ended OK on the current spare");

  a_record_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && !refresh && sel_rec_valid |-> record_ok &&
      (record_maps ? mapped_count == 1 : mapped_count == start_count))
  else $error("record table does not match the repair");

  a_record_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && !refresh && sel_rec_valid && !record_maps |-> |retired_set)
  else $error("record written without a new mapping or a retired spare");

  a_status_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && !refresh &&
      (status == REPAIR_UNCORRECTABLE || status == REPAIR_FAILED_READ) |-> !record_written)
  else $error("record written by a failed relocation");

  // ---------------------------------------------------------------------------
  // Refresh records
  // ---------------------------------------------------------------------------
  a_refresh_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && refresh && sel_rec_valid |-> refresh_ok)
  else $error("refresh record does not follow the sequence table");

  a_refresh_home_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rec_valid && refresh_new_home |->
      refresh && place == PLACE_MAIN && commits == 0)
  else $error("state 3 outside the first record of a main-sector refresh");

  a_refresh_read_back :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && refresh && sel_rec_valid && (refresh_names_dest || refresh_goes_home)
      |-> dest_valid && erased_ok && &verified &&
      (refresh_goes_home ? dest == {1'b0, lsect} : dest != {1'b0, lsect}))
  else $error("refresh record names a destination without a full read-back");

  a_refresh_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && refresh && status == REPAIR_OK |->
      commits == (place == PLACE_MAIN ? 2 : 1) && main_before == (place != PLACE_MAPPED))
  else $error("refresh OK without its records");

  a_refresh_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && status == REPAIR_KEPT_ON_SPARE |->
      refresh && place != PLACE_MAPPED && record_committed && !main_before)
  else $error("kept on spare without L recorded on a spare");

  a_refresh_failed_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && refresh &&
      (status == REPAIR_UNCORRECTABLE || status == REPAIR_FAILED_READ) |->
      commits == 0 || (place == PLACE_MAIN && commits == 1))
  else $error("record written before a failed copy other than the first of a main sector");

  // ---------------------------------------------------------------------------
  // Endings
  // ---------------------------------------------------------------------------
  a_status_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && status == REPAIR_OK |-> record_committed)
  else $error("repair OK without a committed record");

  a_status_no_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && status == REPAIR_NO_SPARE |-> record_written == |retired_set)
  else $error("no-spare ending with the wrong record");

  a_status_kind :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> status != REPAIR_DROPPED && status != REPAIR_REFUSED &&
      (refresh || status != REPAIR_KEPT_ON_SPARE))
  else $error("ending that a started command cannot have");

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

  a_clear_refresh :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && refresh |-> clear_valid[bank])
  else $error("refresh ended without the clear of its source");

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
    .rd_rsp_valid      ({rd_1.rsp_valid, rd_0.rsp_valid}),
    .rd_rsp_status     ({rd_1.rsp_status, rd_0.rsp_status}),
    .rd_rsp_data       ({rd_1.rsp_data, rd_0.rsp_data}),
    .rd_rsp_double     ({rd_1.rsp_double, rd_0.rsp_double}),
    .pe_cmd_valid      ({pe_1.cmd_valid, pe_0.cmd_valid}),
    .pe_cmd_ready      ({pe_1.cmd_ready, pe_0.cmd_ready}),
    .pe_cmd_op         ({pe_1.cmd_op, pe_0.cmd_op}),
    .pe_cmd_addr       ({pe_1.cmd_addr, pe_0.cmd_addr}),
    .pe_cmd_data       ({pe_1.cmd_data, pe_0.cmd_data}),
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
    .skip_valid        (state_q == ST_COPY && head_valid && !line_bad && line_ones),
    .skip_line         (line_q),
    .skip_data         (line_data)
);
