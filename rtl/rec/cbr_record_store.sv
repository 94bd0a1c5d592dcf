// =============================================================================
// cbr_record_store.sv : repair-record boot load and record write
// =============================================================================

module cbr_record_store
  import cbr_pkg::*;
#(
    // The store only drives its own bank's ports, so the bank number is unused.
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned BANK_ID = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // Only the nominal and blank-check codes are read here.
    /* verilator lint_off UNUSEDSIGNAL */
    input cfg_t cfg,
    /* verilator lint_on UNUSEDSIGNAL */

    cbr_bank_if.client    rd,
    cbr_pe_if.issuer      pe,
    cbr_cam_upd_if.writer cam,
    cbr_rec_if.store      rec_regs,
    cbr_rec_if.store      rec_repair,
    cbr_trim_if.store     trim
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned COPY_W = 2;
  localparam int unsigned CRC_W = 32;
  localparam int unsigned BODY_W = DATA_W - CRC_W;
  localparam int unsigned ISSUERS = 2;
  localparam int unsigned ISSUER_REGS = 0;
  localparam int unsigned ISSUER_REP = 1;

  // A slot pointer one wider than a slot index, LOG_SLOTS meaning none left
  localparam logic [SLOT_W:0] SLOT_NONE = (SLOT_W + 1)'(LOG_SLOTS);
  localparam logic [COPY_W-1:0] COPY_LAST = COPY_W'(RECORD_COPIES - 1);
  localparam logic [SPARE_W-1:0] SPARE_LAST = SPARE_W'(SPARES - 1);
  localparam logic [PSECT_W-1:0] LOG_PSECT = PSECT_W'(PSECT_INFO_BASE);

  typedef enum logic [3:0] {
    ST_BLANK_SCAN,
    ST_READ_START,
    ST_READ_SCAN,
    ST_CHOOSE,
    ST_CRC,
    ST_CRC_WAIT,
    ST_PROGRAM,
    ST_PROGRAM_WAIT,
    ST_SHADOW,
    ST_SWAP,
    ST_SWAP_WAIT,
    ST_IDLE
  } state_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [SLOT_W:0] next_nonblank(input logic [LOG_SLOTS-1:0] mask,
                                                    input logic [SLOT_W:0] from);
    logic [SLOT_W:0] result;
    result = SLOT_NONE;
    for (int slot = LOG_SLOTS - 1; slot >= 0; slot--) begin
      if (mask[slot] && ((SLOT_W + 1)'(slot) >= from)) result = (SLOT_W + 1)'(slot);
    end
    return result;
  endfunction

  function automatic maddr_t log_line(input logic [SLOT_W-1:0] slot, input logic [COPY_W-1:0] copy);
    maddr_t addr;
    addr.psect = LOG_PSECT;
    addr.line  = LINE_W'({copy, slot});
    return addr;
  endfunction

  function automatic logic table_sane(input spare_table_t table_in);
    logic sane;
    sane = 1'b1;
    for (int first = 0; first < SPARES; first++) begin
      if (table_in[first].state == SPARE_BAD) sane = 1'b0;
      for (int second = first + 1; second < SPARES; second++) begin
        if (table_in[first].state == SPARE_MAPPED && table_in[second].state == SPARE_MAPPED &&
            table_in[first].lsect == table_in[second].lsect)
          sane = 1'b0;
      end
    end
    return sane;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  state_e                           state_q;
  logic                             boot_q;
  logic                             owner_q;

  // log scan pointers
  logic         [         SLOT_W:0] issue_slot_q;
  logic         [       COPY_W-1:0] issue_copy_q;
  logic         [         SLOT_W:0] resp_slot_q;
  logic         [       COPY_W-1:0] resp_copy_q;
  logic                             slot_nonblank_q;
  logic         [    LOG_SLOTS-1:0] nonblank_q;
  logic                             any_nonblank_q;
  logic         [       SLOT_W-1:0] top_nonblank_q;

  // copies of the slot being read, then vote and check stages
  line_t        [RECORD_COPIES-1:0] copy_data_q;
  logic         [RECORD_COPIES-1:0] copy_error_q;
  logic                             vote_valid_q;
  logic         [       SLOT_W-1:0] vote_slot_q;
  logic                             check_valid_q;
  logic         [       SLOT_W-1:0] check_slot_q;
  record_t                          check_record_q;
  logic                             check_clean_q;

  // highest accepted slot so far
  logic                             best_valid_q;
  logic         [       SLOT_W-1:0] best_slot_q;
  logic                             best_clean_q;
  spare_table_t                     best_table_q;
  logic         [        SEQ_W-1:0] best_seq_q;

  // record being written
  logic         [         SLOT_W:0] write_slot_q;
  logic         [       COPY_W-1:0] write_copy_q;
  logic         [        SEQ_W-1:0] write_seq_q;
  spare_table_t                     write_table_q;
  logic         [        CRC_W-1:0] write_crc_q;
  logic                             write_committed_q;
  logic         [      SPARE_W-1:0] shadow_index_q;

  // published state
  logic                             ready_q;
  spare_table_t                     table_q;
  logic         [        SEQ_W-1:0] seq_q;
  logic         [         SLOT_W:0] next_slot_q;
  logic                             boot_rewrite_q;
  logic                             rec_error_q;

  logic         [      ISSUERS-1:0] done_q;
  logic         [      ISSUERS-1:0] committed_q;
  logic         [      ISSUERS-1:0] error_q;

  // ---------------------------------------------------------------------------
  // CRC unit, shared by the boot check and the record write
  // ---------------------------------------------------------------------------
  line_t                            voted;
  logic                             crc_in_valid;
  logic         [       BODY_W-1:0] crc_in_body;
  logic                             crc_out_valid;
  logic         [        CRC_W-1:0] crc_out;
  logic         [       BODY_W-1:0] write_body;

  assign write_body   = {RECORD_TYPE, write_seq_q, write_table_q};

  assign crc_in_valid = vote_valid_q || (state_q == ST_CRC && write_slot_q != SLOT_NONE);
  assign crc_in_body  = (state_q == ST_CRC) ? write_body : voted[DATA_W-1:CRC_W];

  cbr_crc32 u_crc32 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (crc_in_valid),
      .in_body  (crc_in_body),
      .out_valid(crc_out_valid),
      .out_crc  (crc_out)
  );

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  ref_t blank_ref;
  ref_t blank_offset;
  logic scanning;
  logic rd_fire;

  // The blank check reads halfway between the erase-verify code and nominal.
  // Erased cells sit below the erase-verify code, so read noise there cannot
  // make a blank slot look written, while a torn pulse that moved cells past
  // the check code is still seen. A fainter tear is harmless, because its
  // cells read 1 at nominal and the program blank check at the same code
  // guards every copy written over it.
  assign blank_offset = cfg.ev_offset >> 1;
  assign blank_ref = (cfg.nominal_ref >= blank_offset) ? cfg.nominal_ref - blank_offset : '0;
  assign scanning = (state_q == ST_BLANK_SCAN) || (state_q == ST_READ_SCAN);

  assign rd.req_valid = scanning && (issue_slot_q != SLOT_NONE);
  assign rd.req_op = OP_READ;
  assign rd.req_addr = log_line(issue_slot_q[SLOT_W-1:0], issue_copy_q);
  assign rd.req_ref = (state_q == ST_BLANK_SCAN) ? blank_ref : cfg.nominal_ref;
  assign rd.req_votes = VOTE_1;
  assign rd.req_mask = '0;

  assign rd_fire = rd.req_valid && rd.req_ready;

  // ---------------------------------------------------------------------------
  // Response decode
  // ---------------------------------------------------------------------------
  logic                 copy_blank;
  logic                 slot_nonblank;
  logic [LOG_SLOTS-1:0] nonblank_next;
  logic                 resp_last_copy;

  assign copy_blank     = (&rd.rsp_voted) && (rd.rsp_status == RSP_OK);
  assign slot_nonblank  = slot_nonblank_q || !copy_blank;
  assign resp_last_copy = (resp_copy_q == COPY_LAST);

  always_comb begin
    nonblank_next = nonblank_q;
    nonblank_next[resp_slot_q[SLOT_W-1:0]] = slot_nonblank;
  end

  // ---------------------------------------------------------------------------
  // Vote and acceptance
  // ---------------------------------------------------------------------------
  logic vote_clean;
  logic table_ok;
  logic accept;

  assign voted = (copy_data_q[0] & copy_data_q[1]) | (copy_data_q[0] & copy_data_q[2]) |
                 (copy_data_q[1] & copy_data_q[2]);

  assign vote_clean = !(|copy_error_q) && (copy_data_q[0] == copy_data_q[1]) &&
                      (copy_data_q[0] == copy_data_q[2]);

  assign table_ok = table_sane(check_record_q.table_);
  assign accept = check_valid_q && crc_out_valid && (check_record_q.rtype == RECORD_TYPE) &&
                  (check_record_q.crc == crc_out) && table_ok;

  // ---------------------------------------------------------------------------
  // Boot decision
  // ---------------------------------------------------------------------------
  spare_table_t             chosen_table;
  logic         [SEQ_W-1:0] chosen_seq;
  logic         [ SLOT_W:0] log_end;
  logic                     rewrite_needed;

  assign chosen_table = best_valid_q ? best_table_q : '0;
  assign chosen_seq = best_valid_q ? best_seq_q : '0;
  assign log_end = any_nonblank_q ? (SLOT_W + 1)'(top_nonblank_q) + 1'b1 : '0;
  assign rewrite_needed = any_nonblank_q &&
                          (!best_valid_q || !best_clean_q || (top_nonblank_q != best_slot_q));

  // ---------------------------------------------------------------------------
  // Program commands and CAM shadow
  // ---------------------------------------------------------------------------
  record_t write_record;

  assign write_record       = {write_body, write_crc_q};

  assign pe.cmd_valid       = (state_q == ST_PROGRAM);
  assign pe.cmd_op          = PE_PROG;
  assign pe.cmd_addr        = log_line(write_slot_q[SLOT_W-1:0], write_copy_q);
  assign pe.cmd_data        = write_record;
  assign pe.cmd_lsect_valid = 1'b0;
  assign pe.cmd_lsect       = '0;

  assign cam.sh_we          = (state_q == ST_SHADOW);
  assign cam.sh_spare       = shadow_index_q;
  assign cam.sh_valid       = (write_table_q[shadow_index_q].state == SPARE_MAPPED);
  assign cam.sh_lsect       = write_table_q[shadow_index_q].lsect;
  assign cam.swap           = (state_q == ST_SWAP);

  // ---------------------------------------------------------------------------
  // Issuer arbitration, repair first
  // ---------------------------------------------------------------------------
  logic idle;
  logic accept_repair;
  logic accept_regs;

  assign idle          = (state_q == ST_IDLE);
  assign accept_repair = idle && rec_repair.cmd_valid;
  assign accept_regs   = idle && rec_regs.cmd_valid && !rec_repair.cmd_valid;

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= ST_BLANK_SCAN;
      boot_q            <= 1'b1;
      owner_q           <= 1'b0;
      issue_slot_q      <= '0;
      issue_copy_q      <= '0;
      resp_slot_q       <= '0;
      resp_copy_q       <= '0;
      slot_nonblank_q   <= 1'b0;
      nonblank_q        <= '0;
      any_nonblank_q    <= 1'b0;
      top_nonblank_q    <= '0;
      copy_error_q      <= '0;
      vote_valid_q      <= 1'b0;
      vote_slot_q       <= '0;
      check_valid_q     <= 1'b0;
      check_slot_q      <= '0;
      check_clean_q     <= 1'b0;
      best_valid_q      <= 1'b0;
      best_slot_q       <= '0;
      best_clean_q      <= 1'b0;
      best_table_q      <= '0;
      best_seq_q        <= '0;
      write_slot_q      <= '0;
      write_copy_q      <= '0;
      write_seq_q       <= '0;
      write_table_q     <= '0;
      write_crc_q       <= '0;
      write_committed_q <= 1'b0;
      shadow_index_q    <= '0;
      ready_q           <= 1'b0;
      table_q           <= '0;
      seq_q             <= '0;
      next_slot_q       <= '0;
      boot_rewrite_q    <= 1'b0;
      rec_error_q       <= 1'b0;
      done_q            <= '0;
      committed_q       <= '0;
      error_q           <= '0;
    end else begin
      done_q        <= '0;
      vote_valid_q  <= 1'b0;
      check_valid_q <= vote_valid_q;
      check_slot_q  <= vote_slot_q;
      check_clean_q <= vote_clean;

      // issue side of both scans
      if (rd_fire) begin
        if (issue_copy_q == COPY_LAST) begin
          issue_copy_q <= '0;
          if (state_q == ST_BLANK_SCAN) issue_slot_q <= issue_slot_q + 1'b1;
          else issue_slot_q <= next_nonblank(nonblank_q, issue_slot_q + 1'b1);
        end else begin
          issue_copy_q <= issue_copy_q + 1'b1;
        end
      end

      // highest accepted slot wins, and slots come back in ascending order
      if (accept) begin
        best_valid_q <= 1'b1;
        best_slot_q  <= check_slot_q;
        best_clean_q <= check_clean_q;
        best_table_q <= check_record_q.table_;
        best_seq_q   <= check_record_q.seq;
      end

      unique case (state_q)
        // blank check of every copy at the erase-verify code
        ST_BLANK_SCAN: begin
          if (rd.rsp_valid) begin
            if (resp_last_copy) begin
              resp_copy_q     <= '0;
              slot_nonblank_q <= 1'b0;
              nonblank_q      <= nonblank_next;
              if (slot_nonblank) begin
                any_nonblank_q <= 1'b1;
                top_nonblank_q <= resp_slot_q[SLOT_W-1:0];
              end
              if (resp_slot_q == SLOT_NONE - 1'b1) begin
                state_q <= ST_READ_START;
              end else begin
                resp_slot_q <= resp_slot_q + 1'b1;
              end
            end else begin
              resp_copy_q     <= resp_copy_q + 1'b1;
              slot_nonblank_q <= slot_nonblank;
            end
          end
        end

        // the first non-blank slot is looked up from the finished mask
        ST_READ_START: begin
          issue_slot_q <= next_nonblank(nonblank_q, '0);
          issue_copy_q <= '0;
          resp_slot_q  <= next_nonblank(nonblank_q, '0);
          resp_copy_q  <= '0;
          state_q      <= ST_READ_SCAN;
        end

        // nominal reads of the non-blank slots
        ST_READ_SCAN: begin
          if (rd.rsp_valid) begin
            copy_error_q[resp_copy_q] <= rd.rsp_single || rd.rsp_double ||
                                         (rd.rsp_status != RSP_OK);
            if (resp_last_copy) begin
              resp_copy_q  <= '0;
              vote_valid_q <= 1'b1;
              vote_slot_q  <= resp_slot_q[SLOT_W-1:0];
              resp_slot_q  <= next_nonblank(nonblank_q, resp_slot_q + 1'b1);
            end else begin
              resp_copy_q <= resp_copy_q + 1'b1;
            end
          end else if (resp_slot_q == SLOT_NONE && !vote_valid_q && !check_valid_q) begin
            state_q <= ST_CHOOSE;
          end
        end

        ST_CHOOSE: begin
          table_q        <= chosen_table;
          seq_q          <= chosen_seq;
          next_slot_q    <= log_end;
          boot_rewrite_q <= rewrite_needed;
          write_table_q  <= chosen_table;
          write_seq_q    <= chosen_seq + 1'b1;
          write_slot_q   <= log_end;
          write_copy_q   <= '0;
          shadow_index_q <= '0;
          state_q        <= rewrite_needed ? ST_CRC : ST_SHADOW;
        end

        // body CRC, or give up when the log is full
        ST_CRC: begin
          if (write_slot_q == SLOT_NONE) begin
            rec_error_q <= 1'b1;
            if (boot_q) begin
              shadow_index_q <= '0;
              state_q        <= ST_SHADOW;
            end else begin
              done_q[owner_q]  <= 1'b1;
              error_q[owner_q] <= 1'b1;
              state_q          <= ST_IDLE;
            end
          end else begin
            state_q <= ST_CRC_WAIT;
          end
        end

        ST_CRC_WAIT: begin
          if (crc_out_valid) begin
            write_crc_q  <= crc_out;
            write_copy_q <= '0;
            state_q      <= ST_PROGRAM;
          end
        end

        ST_PROGRAM: begin
          if (pe.cmd_ready) state_q <= ST_PROGRAM_WAIT;
        end

        // a failed copy abandons the slot and the record starts again above it
        ST_PROGRAM_WAIT: begin
          if (pe.done) begin
            if (pe.status == PE_OK) begin
              if (write_copy_q == COPY_LAST) begin
                write_committed_q <= 1'b1;
                shadow_index_q    <= '0;
                state_q           <= ST_SHADOW;
              end else begin
                write_copy_q <= write_copy_q + 1'b1;
                state_q      <= ST_PROGRAM;
              end
            end else begin
              write_slot_q <= write_slot_q + 1'b1;
              next_slot_q  <= write_slot_q + 1'b1;
              write_copy_q <= '0;
              state_q      <= ST_CRC;
            end
          end
        end

        ST_SHADOW: begin
          shadow_index_q <= shadow_index_q + 1'b1;
          if (shadow_index_q == SPARE_LAST) state_q <= ST_SWAP;
        end

        ST_SWAP: begin
          state_q <= ST_SWAP_WAIT;
        end

        ST_SWAP_WAIT: begin
          if (cam.swapped) begin
            if (write_committed_q) begin
              table_q     <= write_table_q;
              seq_q       <= write_seq_q;
              next_slot_q <= write_slot_q + 1'b1;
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

        ST_IDLE: begin
          if (accept_repair || accept_regs) begin
            owner_q           <= accept_repair ? 1'(ISSUER_REP) : 1'(ISSUER_REGS);
            write_table_q     <= accept_repair ? rec_repair.cmd_table : rec_regs.cmd_table;
            write_seq_q       <= seq_q + 1'b1;
            write_slot_q      <= next_slot_q;
            write_copy_q      <= '0;
            write_committed_q <= 1'b0;
            state_q           <= ST_CRC;
            if (accept_repair) begin
              committed_q[ISSUER_REP] <= 1'b0;
              error_q[ISSUER_REP]     <= 1'b0;
            end else begin
              committed_q[ISSUER_REGS] <= 1'b0;
              error_q[ISSUER_REGS]     <= 1'b0;
            end
          end
        end

        default: state_q <= ST_BLANK_SCAN;
      endcase
    end
  end

  // copy and vote data, used only under their valid flags, so left without reset
  always_ff @(posedge clk) begin
    if (state_q == ST_READ_SCAN && rd.rsp_valid) copy_data_q[resp_copy_q] <= rd.rsp_data;
    if (vote_valid_q) check_record_q <= voted;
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
  assign rec_regs.active         = 1'b0;

  assign rec_repair.ready        = ready_q;
  assign rec_repair.busy         = !idle;
  assign rec_repair.table_       = table_q;
  assign rec_repair.seq          = seq_q;
  assign rec_repair.next_slot    = next_slot_q;
  assign rec_repair.boot_rewrite = boot_rewrite_q;
  assign rec_repair.rec_error    = rec_error_q;
  assign rec_repair.active       = 1'b0;

  // ---------------------------------------------------------------------------
  // Trim areas
  // ---------------------------------------------------------------------------
  assign trim.load_valid         = 1'b0;
  assign trim.load_found         = 1'b0;
  assign trim.load_table         = '0;

endmodule
