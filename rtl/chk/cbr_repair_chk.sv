// =============================================================================
// cbr_repair_chk.sv : relocation engine assertions and bind
// =============================================================================

module cbr_repair_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ref_t [NUM_BANKS-1:0] bank_nominal,
    input logic [NUM_BANKS-1:0] bank_hold,

    // command port
    input logic                           cmd_valid,
    input logic                           cmd_ready,
    input logic           [   BANK_W-1:0] cmd_bank,
    input logic           [  LSECT_W-1:0] cmd_lsect,
    input repair_mode_e                   cmd_mode,
    input logic                           busy,
    input logic                           done,
    input repair_status_e                 status,
    input logic           [    SPARE_W:0] retired,
    input logic           [NUM_BANKS-1:0] hold,
    input logic           [  LSECT_W-1:0] hold_lsect,

    // bank ports, both banks
    input logic     [NUM_BANKS-1:0] rd_req_valid,
    input logic     [NUM_BANKS-1:0] rd_req_ready,
    input bank_op_e [NUM_BANKS-1:0] rd_req_op,
    input maddr_t   [NUM_BANKS-1:0] rd_req_addr,
    input ref_t     [NUM_BANKS-1:0] rd_req_ref,
    input vote_e    [NUM_BANKS-1:0] rd_req_votes,
    input logic     [NUM_BANKS-1:0] rd_rsp_valid,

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

    // a line that needs no program ends without a command
    input logic               skip_valid,
    input logic  [LINE_W-1:0] skip_line,
    input line_t              skip_data
);

  localparam int unsigned OUTSTANDING_W = 4;

  // ---------------------------------------------------------------------------
  // Command shadow
  // ---------------------------------------------------------------------------
  logic                             accept;
  logic                             refuse;
  logic                             active;
  logic         [       BANK_W-1:0] bank;
  logic         [      LSECT_W-1:0] lsect;
  repair_mode_e                     mode;
  spare_table_t                     start_table;
  logic         [      PSECT_W-1:0] source;
  logic                             refused_q;

  logic                             pe_accept;
  logic                             pe_outstanding;
  pe_op_e                           pe_op_last;
  maddr_t                           pe_addr_last;
  logic                             spare_valid;
  logic         [      SPARE_W-1:0] spare;
  logic                             erased_ok;
  logic         [        LINES-1:0] lines_ok;
  logic         [       SPARES-1:0] retired_set;
  logic                             record_written;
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

  // source sector from the table at the start
  always_comb begin
    source = {1'b0, lsect};
    for (int index = SPARES - 1; index >= 0; index--) begin
      if (start_table[index].state == SPARE_MAPPED && start_table[index].lsect == lsect) begin
        source = spare_psect(SPARE_W'(index));
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active            <= 1'b0;
      refused_q         <= 1'b0;
      bank              <= '0;
      lsect             <= '0;
      mode              <= REPAIR_COPY;
      start_table       <= '0;
      pe_outstanding    <= 1'b0;
      pe_op_last        <= PE_PROG;
      pe_addr_last      <= '0;
      spare_valid       <= 1'b0;
      spare             <= '0;
      erased_ok         <= 1'b0;
      lines_ok          <= '0;
      retired_set       <= '0;
      record_written    <= 1'b0;
      record_committed  <= 1'b0;
      reads_outstanding <= '0;
    end else begin
      refused_q <= accept && refuse;

      if (accept && !refuse) begin
        active           <= 1'b1;
        bank             <= cmd_bank;
        lsect            <= cmd_lsect;
        mode             <= cmd_mode;
        start_table      <= rec_table[cmd_bank];
        spare_valid      <= 1'b0;
        erased_ok        <= 1'b0;
        lines_ok         <= '0;
        retired_set      <= '0;
        record_written   <= 1'b0;
        record_committed <= 1'b0;
      end else if (done) begin
        active <= 1'b0;
      end

      // program and erase results on the spare in use
      if (pe_accept) begin
        pe_outstanding <= 1'b1;
        pe_op_last     <= sel_pe_op;
        pe_addr_last   <= sel_pe_addr;
        if (sel_pe_op == PE_ERASE) begin
          spare_valid <= 1'b1;
          spare       <= sel_pe_addr.psect[SPARE_W-1:0];
          erased_ok   <= 1'b0;
          lines_ok    <= '0;
        end
      end else if (active && sel_pe_done) begin
        pe_outstanding <= 1'b0;
        if (sel_pe_status == PE_OK) begin
          if (pe_op_last == PE_ERASE) erased_ok <= 1'b1;
          else lines_ok[pe_addr_last.line] <= 1'b1;
        end else if (sel_pe_status == PE_EXHAUSTED || sel_pe_status == PE_NOT_BLANK) begin
          retired_set[pe_addr_last.psect[SPARE_W-1:0]] <= 1'b1;
          spare_valid                                  <= 1'b0;
        end
      end
      if (active && skip_valid) lines_ok[skip_line] <= 1'b1;

      if (active && sel_rec_valid && sel_rec_ready) record_written <= 1'b1;
      if (active && sel_rec_done && sel_rec_committed) record_committed <= 1'b1;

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
      if (sel_rec_table[index].state == SPARE_MAPPED && sel_rec_table[index].lsect == lsect) begin
        mapped_count++;
        if (!(start_table[index].state == SPARE_MAPPED && start_table[index].lsect == lsect)) begin
          record_maps = 1'b1;
        end
      end
      if (start_table[index].state == SPARE_MAPPED && start_table[index].lsect == lsect) begin
        start_count++;
      end
      if (retired_set[index]) retired_count = retired_count + 1'b1;
    end

    for (int index = 0; index < SPARES; index++) begin
      if (record_maps && spare_valid && SPARE_W'(index) == spare) begin
        if (sel_rec_table[index] != spare_entry_t'{state: SPARE_MAPPED, lsect: lsect}) begin
          record_ok = 1'b0;
        end
      end else if (record_maps && start_table[index].state == SPARE_MAPPED &&
                   start_table[index].lsect == lsect) begin
        if (sel_rec_table[index].state != SPARE_RETIRED) record_ok = 1'b0;
      end else if (retired_set[index]) begin
        if (sel_rec_table[index].state != SPARE_RETIRED) record_ok = 1'b0;
      end else if (sel_rec_table[index] != start_table[index]) begin
        record_ok = 1'b0;
      end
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

  a_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && !done |-> busy && hold[bank] && hold_lsect == lsect)
  else $error("hold or busy low between accept and done");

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
  a_no_read_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && (record_written || sel_rec_valid) && sel_rd_valid |->
      $past(
      sel_rd_valid
  ) && !$past(
      sel_rd_ready
  ))
  else $error("source read raised after the record write started");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |=> !done)
  else $error("repair done longer than one cycle");

  a_done_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done |-> (active || refused_q) && !busy)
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
        rst_n_q && pe_cmd_valid[b] |-> active && bank == BANK_W'(b) &&
        pe_cmd_addr[b].psect >= PSECT_W'(PSECT_SPARE_BASE) &&
        pe_cmd_addr[b].psect < PSECT_W'(PSECT_INFO_BASE) && !pe_cmd_lsect_valid[b] &&
        start_table[pe_cmd_addr[b].psect[SPARE_W-1:0]].state == SPARE_FREE)
    else $error("program or erase outside the free spares of the repaired bank");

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
  end

  a_pe_one_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_pe_valid |-> !pe_outstanding)
  else $error("program or erase issued while one is outstanding");

  a_erase_first :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_pe_valid && sel_pe_op == PE_PROG |->
      spare_valid && erased_ok && sel_pe_addr.psect == spare_psect(
      spare
  ))
  else $error("program of a spare that was not erased in this repair");

  a_erase_line_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_pe_valid && sel_pe_op == PE_ERASE |-> sel_pe_addr.line == '0)
  else $error("erase command with a line address");

  a_skip_all_ones :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && skip_valid |-> skip_data == '1 && spare_valid && erased_ok)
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
      copy_start_q <= accept && !refuse;
      if (copy_start_q) copy_nominal <= bank_nominal[bank];
      rd_held_q <= active && sel_rd_valid && !sel_rd_ready;
    end
  end

  a_read_source :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid |->
      sel_rd_psect == source && sel_rd_votes == VOTE_1 && mode != REPAIR_NO_COPY)
  else $error("source read not of the current sector with one vote");

  a_read_copy_nominal :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid && !rd_held_q |-> sel_rd_ref == copy_nominal)
  else $error("source read not at the nominal code taken at the copy start");

  a_read_after_erase_taken :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rd_valid |-> spare_valid || pe_outstanding || |retired_set)
  else $error("source read before the engine took the spare erase");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rsp_valid |-> reads_outstanding != '0)
  else $error("source read answer without a request");

  a_reads_drained :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> reads_outstanding == '0 && !pe_outstanding)
  else $error("repair done with reads or a command still outstanding");

  // ---------------------------------------------------------------------------
  // Record
  // ---------------------------------------------------------------------------
  a_record_after_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rec_valid && record_maps |->
      spare_valid && erased_ok && (mode == REPAIR_NO_COPY || &lines_ok))
  else $error("record write before every line ended OK on the current spare");

  a_record_table :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rec_valid |-> record_ok &&
      (record_maps ? mapped_count == 1 : mapped_count == start_count))
  else $error("record table does not match the repair");

  a_record_reason :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && active && sel_rec_valid && !record_maps |-> |retired_set)
  else $error("record written without a new mapping or a retired spare");

  a_status_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && status == REPAIR_OK |-> record_committed)
  else $error("repair OK without a committed record");

  a_status_no_record :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active &&
      (status == REPAIR_UNCORRECTABLE || status == REPAIR_FAILED_READ) |-> !record_written)
  else $error("record written by a failed relocation");

  a_status_no_spare :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && status == REPAIR_NO_SPARE |-> record_written == |retired_set)
  else $error("no-spare ending with the wrong record");

  a_bank_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q |-> bank_hold == (busy ? NUM_BANKS'(1) << bank : '0))
  else $error("bank codes held other than by the running repair");

  a_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {cmd_ready, busy, done, hold, rd_req_valid, pe_cmd_valid, rec_cmd_valid}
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
    .busy              (cmd.busy),
    .done              (cmd.done),
    .status            (cmd.status),
    .retired           (cmd.retired),
    .hold              (cmd.hold),
    .hold_lsect        (cmd.hold_lsect),
    .rd_req_valid      ({rd_1.req_valid, rd_0.req_valid}),
    .rd_req_ready      ({rd_1.req_ready, rd_0.req_ready}),
    .rd_req_op         ({rd_1.req_op, rd_0.req_op}),
    .rd_req_addr       ({rd_1.req_addr, rd_0.req_addr}),
    .rd_req_ref        ({rd_1.req_ref, rd_0.req_ref}),
    .rd_req_votes      ({rd_1.req_votes, rd_0.req_votes}),
    .rd_rsp_valid      ({rd_1.rsp_valid, rd_0.rsp_valid}),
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
    .skip_valid        (state_q == ST_COPY && head_valid && !line_bad && line_ones),
    .skip_line         (line_q),
    .skip_data         (line_data)
);
