// =============================================================================
// cbr_repair_record_chk.sv : relocation and refresh record assertions and bind
// =============================================================================

module cbr_repair_record_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input ecc_mode_e [NUM_BANKS-1:0] bank_mode,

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
    input logic                                        done,
    input repair_status_e                              status,
    input logic           [    SPARE_W:0]              retired,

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
    input logic [LINE_W-1:0] skip_line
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
  logic         sel_rec_valid;
  spare_table_t sel_rec_table;

  assign sel_rec_valid = rec_cmd_valid[bank];
  assign sel_rec_table = rec_cmd_table[bank];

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
          if (later.state != (place_main ? SPARE_HOME : SPARE_MAPPED)) refresh_ok = 1'b0;
          if (commits != 0) refresh_ok = 1'b0;
        end else if (spare_in_use(
                prior.state
            ) && prior.lsect == lsect && later.state == SPARE_FREE) begin
          // the spare L was on is freed
          if (place_mapped) begin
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
    if (place_mapped && changed != 0 && changed != 2) refresh_ok = 1'b0;
    if (!place_mapped && changed > 1) refresh_ok = 1'b0;
    if (changed == 0 && retired_set == '0) refresh_ok = 1'b0;
    if (commits >= (place_main ? 2 : 1)) refresh_ok = 1'b0;
  end

  // L on its main sector in the last committed table
  logic on_main;

  always_comb begin
    on_main = 1'b1;
    for (int index = 0; index < SPARES; index++) begin
      if (spare_in_use(committed[index].state) && committed[index].lsect == lsect) on_main = 1'b0;
    end
  end

  // Every check also needs rst_n high in the previous cycle, because $past,
  // $stable and |=> would otherwise look at values from before a reset edge.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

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
      refresh && place_main && commits == 0)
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
      commits == (place_main ? 2 : 1) && on_main == (!place_mapped))
  else $error("refresh OK without its records");

  a_refresh_kept :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && status == REPAIR_KEPT_ON_SPARE |->
      refresh && !place_mapped && record_committed && !on_main)
  else $error("kept on spare without L recorded on a spare");

  a_refresh_failed_records :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active && refresh &&
      (status == REPAIR_UNCORRECTABLE || status == REPAIR_FAILED_READ) |->
      commits == 0 || (place_main && commits == 1))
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

  a_retired_count :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n_q && done && active |-> retired == retired_count)
  else $error("retired count differs from the spares that failed");

endmodule

bind cbr_repair cbr_repair_record_chk u_repair_record_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .bank_mode     (bank_mode),
    .cmd_valid     (cmd.cmd_valid),
    .cmd_ready     (cmd.cmd_ready),
    .cmd_bank      (cmd.cmd_bank),
    .cmd_lsect     (cmd.cmd_lsect),
    .cmd_mode      (cmd.cmd_mode),
    .cmd_queued    (cmd.cmd_queued),
    .cmd_psect     (cmd.cmd_psect),
    .cand_valid    (cmd.cand_valid),
    .cand_lsect    (cmd.cand_lsect),
    .done          (cmd.done),
    .status        (cmd.status),
    .retired       (cmd.retired),
    .rd_req_valid  ({rd_1.req_valid, rd_0.req_valid}),
    .rd_req_ready  ({rd_1.req_ready, rd_0.req_ready}),
    .rd_req_addr   ({rd_1.req_addr, rd_0.req_addr}),
    .rd_rsp_valid  ({rd_1.rsp_valid, rd_0.rsp_valid}),
    .rd_rsp_status ({rd_1.rsp_status, rd_0.rsp_status}),
    .rd_rsp_data   ({rd_1.rsp_data, rd_0.rsp_data}),
    .rd_rsp_data_hi({rd_1.rsp_data_hi, rd_0.rsp_data_hi}),
    .rd_rsp_double ({rd_1.rsp_double, rd_0.rsp_double}),
    .pe_cmd_valid  ({pe_1.cmd_valid, pe_0.cmd_valid}),
    .pe_cmd_ready  ({pe_1.cmd_ready, pe_0.cmd_ready}),
    .pe_cmd_op     ({pe_1.cmd_op, pe_0.cmd_op}),
    .pe_cmd_addr   ({pe_1.cmd_addr, pe_0.cmd_addr}),
    .pe_done       ({pe_1.done, pe_0.done}),
    .pe_status     ({pe_1.status, pe_0.status}),
    .rec_cmd_valid ({rec_1.cmd_valid, rec_0.cmd_valid}),
    .rec_cmd_ready ({rec_1.cmd_ready, rec_0.cmd_ready}),
    .rec_cmd_table ({rec_1.cmd_table, rec_0.cmd_table}),
    .rec_done      ({rec_1.done, rec_0.done}),
    .rec_committed ({rec_1.committed, rec_0.committed}),
    .rec_ready     ({rec_1.ready, rec_0.ready}),
    .rec_busy      ({rec_1.busy, rec_0.busy}),
    .rec_error     ({rec_1.rec_error, rec_0.rec_error}),
    .rec_table     ({rec_1.table_, rec_0.table_}),
    .skip_valid    (state_q == ST_COPY && head_valid && !line_bad && line_ones),
    .skip_line     (line_q)
);
