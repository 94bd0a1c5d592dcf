// =============================================================================
// cbr_record_store_fv.sv : record commit before swap proof wrapper
// =============================================================================

module cbr_record_store_fv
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
  // Reference state of a record write
  // ---------------------------------------------------------------------------
  logic                             accept_regs;
  logic                             accept_repair;
  logic                             pe_accept;
  logic                             pe_record;
  logic         [       COPY_W-1:0] pe_copy;
  logic         [       SLOT_W-1:0] pe_slot;
  logic                             open_record_q;
  logic         [      PSECT_W-1:0] open_psect_q;
  logic         [      PSECT_W-1:0] ok_psect_q;

  logic                             write_q;
  spare_table_t                     table_q;
  logic         [       COPY_W-1:0] open_copy_q;
  logic         [       SLOT_W-1:0] open_slot_q;
  logic         [       SLOT_W-1:0] ok_slot_q;
  logic         [RECORD_COPIES-1:0] ok_copies_q;

  assign accept_regs   = rec_regs.cmd_valid && rec_regs.cmd_ready;
  assign accept_repair = rec_repair.cmd_valid && rec_repair.cmd_ready;
  assign pe_accept     = pe.cmd_valid && pe.cmd_ready;
  assign pe_record     = pe.cmd_op == PE_PROG && pe.cmd_addr.line < LINE_W'(LOG_LINES);
  assign pe_copy       = pe.cmd_addr.line[SLOT_W+:COPY_W];
  assign pe_slot       = pe.cmd_addr.line[SLOT_W-1:0];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_q     <= 1'b0;
      table_q     <= '0;
      open_copy_q   <= '0;
      open_slot_q   <= '0;
      open_record_q <= 1'b0;
      open_psect_q  <= '0;
      ok_slot_q     <= '0;
      ok_psect_q    <= '0;
      ok_copies_q   <= '0;
    end else begin
      if (accept_repair || accept_regs) begin
        write_q     <= 1'b1;
        table_q     <= accept_repair ? rec_repair.cmd_table :
                       rec_regs.cmd_store ? rec_regs.table_ : rec_regs.cmd_table;
        ok_copies_q <= '0;
      end else if (rec_regs.done || rec_repair.done) begin
        write_q <= 1'b0;
      end

      // copies that ended OK, counted per slot of one sector from copy 0
      if (pe_accept) begin
        open_copy_q   <= pe_copy;
        open_slot_q   <= pe_slot;
        open_record_q <= pe_record;
        open_psect_q  <= pe.cmd_addr.psect;
        if (!pe_record || pe_copy == '0 || pe_slot != ok_slot_q ||
            pe.cmd_addr.psect != ok_psect_q) begin
          ok_copies_q <= '0;
          ok_slot_q   <= pe_slot;
          ok_psect_q  <= pe.cmd_addr.psect;
        end
      end
      if (pe.done) begin
        if (pe.status == PE_OK && open_record_q && open_slot_q == ok_slot_q &&
            open_psect_q == ok_psect_q) begin
          ok_copies_q[open_copy_q] <= 1'b1;
        end else begin
          ok_copies_q <= '0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Properties
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n && !init_q && write_q) begin
      a_shadow_after_commit : assert (!cam.sh_we || ok_copies_q == ALL_COPIES);
      a_swap_after_commit : assert (!cam.swap || ok_copies_q == ALL_COPIES);
      a_committed_after_copies :
      assert (!((rec_regs.done && rec_regs.committed) || (rec_repair.done && rec_repair.committed))
              || ok_copies_q == ALL_COPIES);
      a_program_holds_table :
      assert (!pe.cmd_valid || !pe_record || pe.cmd_data[CRC_W+:TABLE_W] == table_q);
      a_shadow_holds_table :
      assert (!cam.sh_we
              || (cam.sh_valid == spare_in_use(table_q[cam.sh_spare].state)
                  && (!cam.sh_valid || cam.sh_lsect == table_q[cam.sh_spare].lsect)));
    end
  end

  // ---------------------------------------------------------------------------
  // Inner state tied to the reference
  // ---------------------------------------------------------------------------
  // These close the induction and are left out of the property tables.
  logic writing_inner;
  logic writer_wait;

  assign writing_inner = !u_store.boot_q && (u_store.state_q != S_IDLE || (|u_store.done_q));
  assign writer_wait = u_store.u_writer.state_q == W_PROGRAM_WAIT ||
                       u_store.u_writer.state_q == W_ERASE_WAIT ||
                       u_store.u_writer.state_q == W_TRIM_WAIT;

  always_comb begin
    if (rst_n && !init_q) begin
      a_tie_write : assert (write_q == writing_inner);
      a_tie_boot_busy : assert (!(u_store.boot_q && u_store.state_q == S_IDLE));
      a_tie_boot : assert (u_store.boot_q || u_store.state_q >= S_WRITE_START);
      a_tie_open : assert (pe_open_q == writer_wait);
      a_tie_writer_idle :
      assert (u_store.u_writer.state_q == W_IDLE || u_store.state_q == S_WRITE_WAIT ||
              u_store.state_q == S_CLEAR_WAIT);
      a_tie_state_range : assert (u_store.state_q <= S_IDLE);
      a_tie_writer_slot : assert (u_store.u_writer.slot_q <= (SLOT_W + 1)'(SLOTS));
      a_tie_store_slot : assert (u_store.write_slot_q <= (SLOT_W + 1)'(SLOTS));
      a_tie_next_slot : assert (u_store.next_slot_q <= (SLOT_W + 1)'(SLOTS));
      a_tie_writer_copy : assert (u_store.u_writer.copy_q <= COPY_W'(RECORD_COPIES - 1));
      if (u_store.u_writer.state_q == W_PROGRAM || u_store.u_writer.state_q == W_PROGRAM_WAIT)
      begin
        a_tie_writer_program_slot : assert (u_store.u_writer.slot_q < (SLOT_W + 1)'(SLOTS));
      end
      a_tie_abandon : assert (u_store.u_writer.abandon_next <= (SLOT_W + 1)'(SLOTS));
      a_tie_writer_state : assert (u_store.u_writer.state_q <= W_TRIM_WAIT);
      if (u_store.u_writer.state_q == W_CRC || u_store.u_writer.state_q == W_CRC_WAIT) begin
        a_tie_writer_crc : assert (u_store.u_writer.copy_q == '0 && !u_store.u_writer.compact_q);
      end
      if (u_store.u_writer.state_q == W_ERASE || u_store.u_writer.state_q == W_ERASE_WAIT) begin
        a_tie_writer_erase : assert (u_store.u_writer.compact_q);
      end
      if (u_store.u_writer.state_q >= W_TRIM_CRC) begin
        a_tie_writer_trim_slot :
        assert (u_store.u_writer.slot_q == '0 && u_store.u_writer.copy_q == '0 &&
                u_store.u_writer.compact_q);
      end
      if (write_q) begin
        a_tie_table : assert (u_store.write_table_q == table_q);
        a_tie_owner_done : assert (!u_store.done_q[!u_store.owner_q]);
        if (u_store.state_q != S_IDLE) begin
          a_tie_uncommitted : assert (!u_store.committed_q[u_store.owner_q] && !(|u_store.done_q));
        end
        if (u_store.state_q == S_WRITE_WAIT) begin
          a_tie_writer_table : assert (u_store.u_writer.table_q == table_q);
        end
        if (u_store.u_writer.state_q == W_PROGRAM_WAIT) begin
          a_tie_open_copy : assert (open_copy_q == u_store.u_writer.copy_q && open_record_q);
          a_tie_open_slot : assert (open_slot_q == u_store.u_writer.slot_q[SLOT_W-1:0]);
          a_tie_open_psect :
          assert (open_psect_q == PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(u_store.u_writer.target));
        end
        if (u_store.u_writer.state_q == W_PROGRAM || u_store.u_writer.state_q == W_PROGRAM_WAIT)
        begin
          if (u_store.u_writer.state_q == W_PROGRAM_WAIT || u_store.u_writer.copy_q != '0) begin
            a_tie_slot : assert (ok_slot_q == u_store.u_writer.slot_q[SLOT_W-1:0]);
            a_tie_psect :
            assert (ok_psect_q == PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(u_store.u_writer.target));
            a_tie_copies :
            assert (ok_copies_q == RECORD_COPIES'((1 << u_store.u_writer.copy_q) - 1));
          end
          a_tie_copy_range : assert (u_store.u_writer.copy_q <= COPY_W'(RECORD_COPIES - 1));
          a_tie_slot_range : assert (u_store.u_writer.slot_q < (SLOT_W + 1)'(SLOTS));
        end
        if (u_store.state_q == S_WRITE_WAIT && u_store.u_writer.state_q == W_IDLE) begin
          a_tie_commit_pending :
          assert (!u_store.u_writer.done || !u_store.u_writer.committed ||
                  ok_copies_q == ALL_COPIES);
        end
        if (u_store.state_q == S_SHADOW || u_store.state_q == S_SWAP ||
            u_store.state_q == S_SWAP_WAIT) begin
          a_tie_committed : assert (ok_copies_q == ALL_COPIES && u_store.write_committed_q);
        end
        if (u_store.state_q == S_IDLE) begin
          a_tie_done :
          assert (!(|(u_store.committed_q & u_store.done_q)) || ok_copies_q == ALL_COPIES);
        end
      end
    end
  end

endmodule
