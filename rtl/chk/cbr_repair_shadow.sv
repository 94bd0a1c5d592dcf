// =============================================================================
// cbr_repair_shadow.sv : command shadow shared by the repair checkers
// =============================================================================

module cbr_repair_shadow
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // command port
    input logic                                      cmd_valid,
    input logic                                      cmd_ready,
    input logic         [   BANK_W-1:0]              cmd_bank,
    input logic         [  LSECT_W-1:0]              cmd_lsect,
    input repair_mode_e                              cmd_mode,
    input logic                                      cmd_queued,
    input logic         [  PSECT_W-1:0]              cmd_psect,
    input logic         [NUM_BANKS-1:0]              cand_valid,
    input logic         [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    input logic                                      done,
    input ecc_mode_e    [NUM_BANKS-1:0]              bank_mode,

    // bank ports, both banks
    input logic      [NUM_BANKS-1:0] rd_req_valid,
    input logic      [NUM_BANKS-1:0] rd_req_ready,
    input maddr_t    [NUM_BANKS-1:0] rd_req_addr,
    input logic      [NUM_BANKS-1:0] rd_rsp_valid,
    input bank_rsp_e [NUM_BANKS-1:0] rd_rsp_status,
    input line_t     [NUM_BANKS-1:0] rd_rsp_data,
    input line_t     [NUM_BANKS-1:0] rd_rsp_data_hi,
    input logic      [NUM_BANKS-1:0] rd_rsp_double,

    input logic       [NUM_BANKS-1:0] pe_cmd_valid,
    input logic       [NUM_BANKS-1:0] pe_cmd_ready,
    input pe_op_e     [NUM_BANKS-1:0] pe_cmd_op,
    input maddr_t     [NUM_BANKS-1:0] pe_cmd_addr,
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

    // a line that needs no program ends without a command
    input logic              skip_valid,
    input logic [LINE_W-1:0] skip_line,

    // command state
    output logic accept,
    output logic refuse,
    output logic new_drop,
    output logic active,
    output logic [BANK_W-1:0] bank,
    output logic pair_mode,
    output logic [LSECT_W-1:0] lsect,
    output repair_mode_e mode,
    output logic refresh,
    output logic place_main,
    output logic place_mapped,
    output spare_table_t start_table,
    output spare_table_t committed,
    output spare_table_t taken_table,
    output logic [PSECT_W-1:0] source,
    output logic [PSECT_W-1:0] copy_source,
    output logic refused_q,
    output logic dropped_q,
    output logic dropped_queued_q,
    output int unsigned commits,
    output logic pe_outstanding,
    output logic dest_valid,
    output logic [PSECT_W-1:0] dest,
    output logic erased_ok,
    output logic [LINES-1:0] lines_ok,
    output logic [SPARES-1:0] retired_set,
    output logic record_written,
    output logic record_pending,
    output logic record_committed,
    output logic reads_none,
    output logic [LINES-1:0] verified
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
  place_e                           place;
  logic         [      SPARE_W-1:0] home;

  logic                             pe_accept;
  pe_op_e                           pe_op_last;
  maddr_t                           pe_addr_last;
  logic         [OUTSTANDING_W-1:0] reads_outstanding;

  logic                             sel_rd_valid;
  logic                             sel_rd_ready;
  logic         [      PSECT_W-1:0] sel_rd_psect;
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
  // failed with a clean source line is retired. In BCH mode a read covers
  // the two lines of a pair and both count.
  maddr_t [TRACK_DEPTH-1:0] track_addr;
  logic   [    TRACK_W-1:0] track_write;
  logic   [    TRACK_W-1:0] track_read;
  logic                     dest_pending;
  logic                     dest_line_ok;
  logic                     dest_line_error;
  logic   [     LINE_W-1:0] dest_line;
  line_t                    dest_data;
  line_t                    dest_data_hi;
  logic                     rsp_equal;
  logic                     readback_stopped;
  logic                     readback_retire;
  maddr_t                   rsp_addr;
  logic                     pair_now;
  logic                     source_clean;

  assign rsp_addr = track_addr[track_read];
  assign pair_now        = active && sel_rsp_valid && !(dest_valid && rsp_addr.psect == dest) &&
                           dest_pending && !readback_stopped && rsp_addr.line == dest_line;
  assign source_clean = rd_rsp_status[bank] == RSP_OK && !rd_rsp_double[bank];
  assign rsp_equal = rd_rsp_data[bank] == dest_data &&
                     (!pair_mode || rd_rsp_data_hi[bank] == dest_data_hi);
  assign readback_retire = pair_now && source_clean && !dest_line_error &&
                           (!dest_line_ok || !rsp_equal) &&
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
      dest_data_hi     <= '0;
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
          dest_data_hi    <= rd_rsp_data_hi[bank];
        end else begin
          dest_pending <= 1'b0;
        end
      end
      if (pair_now) begin
        if (source_clean && dest_line_ok && rsp_equal) begin
          verified[dest_line] <= 1'b1;
          if (pair_mode) verified[dest_line|LINE_W'(1)] <= 1'b1;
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
          if (pair_mode) verified[sel_pe_addr.line|LINE_W'(1)] <= 1'b0;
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
      pair_mode         <= 1'b0;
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
        pair_mode <= bank_mode[cmd_bank] == MODE_BCH;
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
          else begin
            lines_ok[pe_addr_last.line] <= 1'b1;
            if (pair_mode) lines_ok[pe_addr_last.line|LINE_W'(1)] <= 1'b1;
          end
        end else if ((sel_pe_status == PE_EXHAUSTED || sel_pe_status == PE_NOT_BLANK) &&
                     pe_addr_last.psect >= PSECT_W'(PSECT_SPARE_BASE)) begin
          retired_set[pe_addr_last.psect[SPARE_W-1:0]] <= 1'b1;
          dest_valid                                   <= 1'b0;
        end
      end
      if (readback_retire) retired_set[dest[SPARE_W-1:0]] <= 1'b1;
      if (active && skip_valid) begin
        lines_ok[skip_line] <= 1'b1;
        if (pair_mode) lines_ok[skip_line|LINE_W'(1)] <= 1'b1;
      end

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

  assign place_main   = place == PLACE_MAIN;
  assign place_mapped = place == PLACE_MAPPED;
  assign reads_none   = reads_outstanding == '0;

endmodule
