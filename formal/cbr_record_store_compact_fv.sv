// =============================================================================
// cbr_record_store_compact_fv.sv : latest committed record kept proof wrapper
// =============================================================================

module cbr_record_store_compact_fv
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // bank read port
    input logic                   rd_req_ready,
    input logic                   rd_rsp_valid,
    input bank_rsp_e              rsp_status,
    input line_t                  rsp_raw,
    input line_t                  rsp_voted,
    input line_t                  rsp_data,
    input logic                   rsp_single,
    input logic                   rsp_double,
    input logic      [SYND_W-1:0] rsp_syndrome,

    // program engine
    input logic                         pe_cmd_ready,
    input logic                         pe_done,
    input pe_status_e                   pe_status,
    input logic                         pe_busy,
    input logic       [PULSE_CNT_W-1:0] pe_pulses,

    // issuers
    input logic         regs_cmd_valid,
    input spare_table_t regs_cmd_table,
    input logic         repair_cmd_valid,
    input spare_table_t repair_cmd_table,
    input logic         regs_cmd_store,
    input logic         regs_mode_wr_valid,
    input ecc_mode_e    regs_mode_wr_data,

    // trim unit
    input logic        boot_go,
    input logic        use_valid,
    input trim_table_t use_table
);

  localparam int unsigned SLOTS = LOG_SLOTS;
  localparam int unsigned COPY_W = 2;
  localparam int unsigned TABLE_W = $bits(spare_table_t);
  localparam int unsigned CRC_W = 32;
  localparam int unsigned LOG_LINES = LOG_SLOTS * RECORD_COPIES;
  localparam logic [RECORD_COPIES-1:0] ALL_COPIES = '1;

  // State codes of the store and writer, in their declaration order. The
  // formal frontend does not take enum labels by hierarchical name.
  localparam logic [3:0] S_CHOOSE = 4'd7;
  localparam logic [3:0] S_CLEAR_START = 4'd8;
  localparam logic [3:0] S_CLEAR_WAIT = 4'd9;
  localparam logic [3:0] S_WRITE_START = 4'd10;
  localparam logic [3:0] S_WRITE_WAIT = 4'd11;
  localparam logic [3:0] S_SHADOW = 4'd12;
  localparam logic [3:0] S_SWAP = 4'd13;
  localparam logic [3:0] S_SWAP_WAIT = 4'd14;
  localparam logic [3:0] S_IDLE = 4'd15;
  localparam logic [3:0] W_IDLE = 4'd0;
  localparam logic [3:0] W_CRC = 4'd1;
  localparam logic [3:0] W_CRC_WAIT = 4'd2;
  localparam logic [3:0] W_PROGRAM = 4'd3;
  localparam logic [3:0] W_PROGRAM_WAIT = 4'd4;
  localparam logic [3:0] W_ERASE = 4'd5;
  localparam logic [3:0] W_ERASE_WAIT = 4'd6;
  localparam logic [3:0] W_TRIM_CRC = 4'd7;
  localparam logic [3:0] W_TRIM_WAIT = 4'd10;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  cbr_bank_if rd ();
  cbr_pe_if pe ();
  cbr_cam_upd_if cam ();
  cbr_rec_if rec_regs ();
  cbr_rec_if rec_repair ();
  cbr_trim_if trim ();
  cbr_disturb_if disturb ();

  assign disturb.cleared = 1'b1;

  assign rd.req_ready         = rd_req_ready;
  assign rd.rsp_valid         = rd_rsp_valid;
  assign rd.rsp_status        = rsp_status;
  assign rd.rsp_raw           = rsp_raw;
  assign rd.rsp_voted         = rsp_voted;
  assign rd.rsp_data          = rsp_data;
  assign rd.rsp_single        = rsp_single;
  assign rd.rsp_double        = rsp_double;
  assign rd.rsp_syndrome      = rsp_syndrome;

  assign pe.cmd_ready         = pe_cmd_ready;
  assign pe.done              = pe_done;
  assign pe.status            = pe_status;
  assign pe.busy              = pe_busy;
  assign pe.pulses            = pe_pulses;

  assign rec_regs.cmd_valid   = regs_cmd_valid;
  assign rec_regs.cmd_table   = regs_cmd_table;
  assign rec_repair.cmd_valid = repair_cmd_valid;
  assign rec_repair.cmd_table = repair_cmd_table;
  assign rec_regs.cmd_store   = regs_cmd_store;
  assign rec_repair.cmd_store = 1'b0;

  assign rec_regs.mode_wr_valid   = regs_mode_wr_valid;
  assign rec_regs.mode_wr_data    = regs_mode_wr_data;
  assign rec_repair.mode_wr_valid = 1'b0;
  assign rec_repair.mode_wr_data  = MODE_SECDED;

  assign trim.boot_go         = boot_go;
  assign trim.use_valid       = use_valid;
  assign trim.use_table       = use_table;

  cbr_record_store #(
      .SLOTS(SLOTS)
  ) u_store (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg),
      .rd        (rd),
      .pe        (pe),
      .cam       (cam),
      .rec_regs  (rec_regs),
      .rec_repair(rec_repair),
      .trim      (trim),
      .disturb   (disturb)
  );

  // ---------------------------------------------------------------------------
  // Neighbour rules
  // ---------------------------------------------------------------------------
  // The CAM answers a swap in the next cycle, the bank answers only reads it
  // has taken, and the engine finishes only a command that it has taken.
  logic       swap_q;
  logic       pe_open_q;
  logic [3:0] reads_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      swap_q    <= 1'b0;
      pe_open_q <= 1'b0;
      reads_q   <= '0;
    end else begin
      swap_q  <= cam.swap;
      reads_q <= reads_q + 4'(rd.req_valid && rd.req_ready) - 4'(rd.rsp_valid);
      if (pe.cmd_valid && pe.cmd_ready) pe_open_q <= 1'b1;
      else if (pe.done) pe_open_q <= 1'b0;
    end
  end

  always_comb begin
    assume (cam.swapped == swap_q);
    if (reads_q == '0) assume (!rd.rsp_valid);
    if (reads_q == 4'hF) assume (!rd.req_ready);
    if (!pe_open_q) assume (!pe.done);
    if (pe_open_q) assume (!pe.cmd_ready);
  end

  // ---------------------------------------------------------------------------
  // Latest committed record
  // ---------------------------------------------------------------------------
  // The record chosen by the boot is taken as the latest one, the record of
  // the other sector when the newer one is passed over. After that, three
  // copies of one slot that end OK make a new latest record. Its lines must
  // see no erase and no program until a newer record is committed.
  logic                             pe_accept;
  logic                             pe_record;
  logic         [       COPY_W-1:0] pe_copy;
  logic         [       SLOT_W-1:0] pe_slot;
  logic                             pe_sector;
  logic                             choosing;

  logic         [       COPY_W-1:0] open_copy_q;
  logic         [       SLOT_W-1:0] open_slot_q;
  logic                             open_record_q;
  logic                             open_sector_q;
  logic         [       SLOT_W-1:0] ok_slot_q;
  logic                             ok_sector_q;
  logic         [RECORD_COPIES-1:0] ok_copies_q;

  logic                             started_q;
  logic                             keep_valid_q;
  logic                             keep_sector_q;
  logic         [       SLOT_W-1:0] keep_slot_q;
  logic                             third_ok;
  logic                             hits_keep;

  assign pe_accept = pe.cmd_valid && pe.cmd_ready;
  assign pe_record = pe.cmd_op == PE_PROG && pe.cmd_addr.line < LINE_W'(LOG_LINES);
  assign pe_copy   = pe.cmd_addr.line[SLOT_W+:COPY_W];
  assign pe_slot   = pe.cmd_addr.line[SLOT_W-1:0];
  assign pe_sector = pe.cmd_addr.psect[0];
  assign choosing  = u_store.state_q == S_CHOOSE;

  assign third_ok = pe.done && pe.status == PE_OK && open_record_q && open_copy_q == COPY_W'(2) &&
                    ok_copies_q == 3'b011 && open_slot_q == ok_slot_q &&
                    open_sector_q == ok_sector_q;

  assign hits_keep = pe_accept && keep_valid_q && started_q && pe_sector == keep_sector_q &&
                     (pe.cmd_op == PE_ERASE || (pe_record && pe_slot == keep_slot_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      open_copy_q   <= '0;
      open_slot_q   <= '0;
      open_record_q <= 1'b0;
      open_sector_q <= 1'b0;
      ok_slot_q     <= '0;
      ok_sector_q   <= 1'b0;
      ok_copies_q   <= '0;
      started_q     <= 1'b0;
      keep_valid_q  <= 1'b0;
      keep_sector_q <= 1'b0;
      keep_slot_q   <= '0;
    end else begin
      if (pe_accept) begin
        open_copy_q   <= pe_copy;
        open_slot_q   <= pe_slot;
        open_record_q <= pe_record;
        open_sector_q <= pe_sector;
        if (!pe_record || pe_copy == '0 || pe_slot != ok_slot_q || pe_sector != ok_sector_q) begin
          ok_copies_q <= '0;
          ok_slot_q   <= pe_slot;
          ok_sector_q <= pe_sector;
        end
      end
      if (pe.done) begin
        if (pe.status == PE_OK && open_record_q && open_slot_q == ok_slot_q &&
            open_sector_q == ok_sector_q && open_copy_q <= COPY_W'(2)) begin
          ok_copies_q[open_copy_q] <= 1'b1;
        end else begin
          ok_copies_q <= '0;
        end
      end

      if (choosing) begin
        started_q     <= 1'b1;
        keep_valid_q  <= u_store.chosen_valid;
        keep_sector_q <= u_store.pick;
        keep_slot_q   <= u_store.best_slot_q[u_store.pick];
      end else if (third_ok) begin
        keep_valid_q  <= 1'b1;
        keep_sector_q <= ok_sector_q;
        keep_slot_q   <= ok_slot_q;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !init_q) begin
      a_keep_not_erased :
      assert (!(hits_keep && pe.cmd_op == PE_ERASE));
      a_keep_not_programmed :
      assert (!(hits_keep && pe.cmd_op == PE_PROG));
      a_erase_other_sector :
      assert (!(pe.cmd_valid && pe.cmd_op == PE_ERASE) || pe_sector != u_store.active_q);
    end
  end

  // ---------------------------------------------------------------------------
  // Inner state tied to the reference
  // ---------------------------------------------------------------------------
  // These close the induction and are left out of the property tables.
  logic                 writer_busy;
  logic                 commit_window;
  logic                 scan_any;
  logic [   SLOT_W-1:0] scan_top;
  logic [LOG_SLOTS-1:0] mask_to_top;

  assign scan_any    = u_store.u_log_scan.any_nonblank;
  assign scan_top    = u_store.u_log_scan.top_nonblank;
  assign mask_to_top = scan_any ? LOG_SLOTS'((65'(2) << scan_top) - 65'(1)) : '0;

  assign writer_busy = u_store.u_writer.state_q != W_IDLE;
  assign commit_window = !writer_busy && u_store.u_writer.done && u_store.u_writer.committed;

  always_comb begin
    if (rst_n && !init_q) begin
      a_tie_open : assert (pe_open_q == (u_store.u_writer.state_q == W_PROGRAM_WAIT ||
                                         u_store.u_writer.state_q == W_ERASE_WAIT ||
                                         u_store.u_writer.state_q == W_TRIM_WAIT));
      a_tie_writer_idle :
      assert (!writer_busy || u_store.state_q == S_WRITE_WAIT || u_store.state_q == S_CLEAR_WAIT);
      a_tie_state_range : assert (u_store.state_q <= S_IDLE);
      a_tie_writer_state : assert (u_store.u_writer.state_q <= W_TRIM_WAIT);
      a_tie_writer_copy : assert (u_store.u_writer.copy_q <= COPY_W'(RECORD_COPIES - 1));
      a_tie_writer_slot : assert (u_store.u_writer.slot_q <= (SLOT_W + 1)'(SLOTS));
      a_tie_store_slot : assert (u_store.write_slot_q <= (SLOT_W + 1)'(SLOTS));
      a_tie_next_slot : assert (u_store.next_slot_q <= (SLOT_W + 1)'(SLOTS));
      a_tie_abandon : assert (u_store.u_writer.abandon_next <= (SLOT_W + 1)'(SLOTS));
      a_tie_started : assert (started_q == (u_store.state_q > S_CHOOSE));
      a_tie_done_idle : assert (!u_store.u_writer.done || u_store.state_q == S_WRITE_WAIT ||
                                u_store.state_q == S_CLEAR_WAIT);
      if (u_store.state_q == S_CLEAR_WAIT || u_store.state_q == S_CLEAR_START) begin
        a_tie_clear : assert (!u_store.u_writer.committed && (!writer_busy ||
                                                              u_store.u_writer.clear_q));
      end
      if (u_store.u_writer.clear_q && writer_busy) begin
        a_tie_clear_erase :
        assert (u_store.u_writer.state_q == W_ERASE || u_store.u_writer.state_q == W_ERASE_WAIT);
      end
      if (writer_busy) begin
        a_tie_writer_sector : assert (u_store.u_writer.sector_q == u_store.active_q);
      end
      if (u_store.u_writer.state_q == W_CRC || u_store.u_writer.state_q == W_CRC_WAIT) begin
        a_tie_writer_crc : assert (u_store.u_writer.copy_q == '0 && !u_store.u_writer.compact_q);
      end
      if (u_store.u_writer.state_q == W_ERASE || u_store.u_writer.state_q == W_ERASE_WAIT) begin
        a_tie_writer_erase : assert (u_store.u_writer.compact_q);
      end
      if (u_store.u_writer.state_q >= W_TRIM_CRC) begin
        a_tie_writer_trim :
        assert (u_store.u_writer.compact_q && u_store.u_writer.copy_q == '0 &&
                u_store.u_writer.slot_q == '0);
      end

      // chosen slots lie at or below the highest slot that is not blank
      if (u_store.best_valid_q[0]) begin
        a_tie_best_0 :
        assert (u_store.any_nonblank_q[0] && u_store.best_slot_q[0] <= u_store.top_nonblank_q[0]);
      end
      if (u_store.best_valid_q[1]) begin
        a_tie_best_1 :
        assert (u_store.any_nonblank_q[1] && u_store.best_slot_q[1] <= u_store.top_nonblank_q[1]);
      end
      if (u_store.u_log_scan.best_valid) begin
        a_tie_scan_best :
        assert (scan_any && u_store.u_log_scan.best_slot <= scan_top);
      end
      if (u_store.u_log_scan.vote_valid_q) begin
        a_tie_scan_vote : assert (scan_any && u_store.u_log_scan.vote_slot_q <= scan_top);
      end
      if (u_store.u_log_scan.check_valid_q) begin
        a_tie_scan_check : assert (scan_any && u_store.u_log_scan.check_slot_q <= scan_top);
      end
      a_tie_scan_mask : assert ((u_store.u_log_scan.nonblank_q & ~mask_to_top) == '0);
      if (u_store.u_log_scan.state_q == 2'd1) begin
        a_tie_scan_blank_top :
        assert (!scan_any || (SLOT_W + 1)'(scan_top) < u_store.u_log_scan.resp_slot_q);
        a_tie_scan_blank_resp : assert (u_store.u_log_scan.resp_slot_q < (SLOT_W + 1)'(SLOTS));
        a_tie_scan_no_vote :
        assert (!u_store.u_log_scan.vote_valid_q && !u_store.u_log_scan.check_valid_q &&
                !u_store.u_log_scan.best_valid);
      end
      if (u_store.u_log_scan.state_q == 2'd3) begin
        a_tie_scan_read_resp :
        assert (u_store.u_log_scan.resp_slot_q == (SLOT_W + 1)'(SLOTS) ||
                (scan_any && u_store.u_log_scan.resp_slot_q <= (SLOT_W + 1)'(scan_top)));
      end

      // copies of the record in progress
      if (u_store.u_writer.state_q == W_ERASE_WAIT || u_store.u_writer.state_q == W_TRIM_WAIT)
      begin
        a_tie_open_other : assert (!open_record_q);
      end
      if (u_store.u_writer.state_q == W_PROGRAM_WAIT) begin
        a_tie_open_copy : assert (open_copy_q == u_store.u_writer.copy_q && open_record_q);
        a_tie_open_slot : assert (open_slot_q == u_store.u_writer.slot_q[SLOT_W-1:0]);
        a_tie_open_sector : assert (open_sector_q == u_store.u_writer.target);
      end
      if ((u_store.u_writer.state_q == W_PROGRAM && u_store.u_writer.copy_q != '0) ||
          u_store.u_writer.state_q == W_PROGRAM_WAIT) begin
        a_tie_ok_slot : assert (ok_slot_q == u_store.u_writer.slot_q[SLOT_W-1:0]);
        a_tie_ok_sector : assert (ok_sector_q == u_store.u_writer.target);
        a_tie_ok_copies :
        assert (ok_copies_q == RECORD_COPIES'((1 << u_store.u_writer.copy_q) - 1));
      end
      if (u_store.u_writer.state_q == W_PROGRAM || u_store.u_writer.state_q == W_PROGRAM_WAIT) begin
        a_tie_program_slot : assert (u_store.u_writer.slot_q < (SLOT_W + 1)'(SLOTS));
      end

      // the latest record against the active sector and the writer
      if (started_q && keep_valid_q) begin
        if (commit_window) begin
          a_tie_commit_sector : assert (keep_sector_q == u_store.u_writer.commit_sector);
          a_tie_commit_slot : assert (keep_slot_q == u_store.u_writer.commit_slot);
        end else begin
          a_tie_keep_active : assert (keep_sector_q == u_store.active_q);
          a_tie_keep_below : assert ((SLOT_W + 1)'(keep_slot_q) < u_store.next_slot_q);
        end
        if (writer_busy && !u_store.u_writer.compact_q) begin
          a_tie_writer_above :
          assert (u_store.u_writer.slot_q > (SLOT_W + 1)'(keep_slot_q));
        end
      end
      if (u_store.state_q == S_WRITE_START || u_store.state_q == S_CLEAR_START ||
          u_store.state_q == S_CLEAR_WAIT) begin
        a_tie_start_slot : assert (u_store.write_slot_q == u_store.next_slot_q);
      end
    end
  end

endmodule
