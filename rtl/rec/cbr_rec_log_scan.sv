// =============================================================================
// cbr_rec_log_scan.sv : boot scan of one sector's record log
// =============================================================================

module cbr_rec_log_scan
  import cbr_pkg::*, cbr_ecc_pkg::CRC_W;
#(
    parameter int unsigned SLOTS = LOG_SLOTS
) (
    input logic clk,
    input logic rst_n,

    // pass control, codes held by the caller for the whole pass
    input  logic start,
    input  logic sector,
    input  ref_t nominal_ref,
    input  ref_t verify_ref,
    input  ref_t blank_ref,
    output logic done,

    // bank reads
    output logic      req_valid,
    input  logic      req_ready,
    output maddr_t    req_addr,
    output ref_t      req_ref,
    input  logic      rsp_valid,
    input  bank_rsp_e rsp_status,
    input  codeword_t rsp_voted,
    input  line_t     rsp_data,
    input  logic      rsp_single,
    input  logic      rsp_double,

    // shared record CRC
    output logic                    crc_valid,
    output logic [DATA_W-CRC_W-1:0] crc_body,
    input  logic                    crc_out_valid,
    input  logic [       CRC_W-1:0] crc_out,

    // result of the pass
    output logic                      any_nonblank,
    output logic                      first_nonblank,
    output logic         [SLOT_W-1:0] top_nonblank,
    output logic                      best_valid,
    output logic         [SLOT_W-1:0] best_slot,
    output logic                      best_clean,
    output logic                      any_whole,
    output logic                      any_stable,
    output logic                      any_third_written,
    output spare_table_t              best_table,
    output logic         [ SEQ_W-1:0] best_seq,
    output ecc_mode_e                 best_mode,
    output logic         [ SEQ_W-1:0] first_seq
);

  // ---------------------------------------------------------------------------
  // Constants and types
  // ---------------------------------------------------------------------------
  localparam int unsigned COPY_W = 2;
  localparam int unsigned STEP_W = 3;
  localparam logic [SLOT_W:0] SLOT_NONE = (SLOT_W + 1)'(SLOTS);

  // Reads of one slot: the blank pass takes copies 0, 1 and 2, the second
  // pass takes them at nominal and then copies 0 and 1 again at the
  // program-verify code.
  localparam logic [STEP_W-1:0] BLANK_LAST = STEP_W'(RECORD_COPIES - 1);
  localparam logic [STEP_W-1:0] VERIFY_FIRST = STEP_W'(RECORD_COPIES);
  localparam logic [STEP_W-1:0] VERIFY_LAST = STEP_W'(RECORD_COPIES + 1);

  typedef enum logic [1:0] {
    SC_IDLE,
    SC_BLANK,
    SC_READ_START,
    SC_READ
  } scan_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [COPY_W-1:0] step_copy(input logic [STEP_W-1:0] step);
    return (step >= VERIFY_FIRST) ? COPY_W'(step - VERIFY_FIRST) : COPY_W'(step);
  endfunction

  // Two or more programmed cells, by a tree of (any, several) pairs so that
  // the depth grows with the log of the width.
  localparam int unsigned TREE_W = 256;

  function automatic logic several_programmed(input codeword_t cells);
    logic [TREE_W-1:0] any;
    logic [TREE_W-1:0] several;
    any             = '0;
    any[CODE_W-1:0] = ~cells;
    several         = '0;
    for (int width = TREE_W / 2; width >= 1; width = width / 2) begin
      for (int i = 0; i < width; i++) begin
        several[i] = several[2*i] || several[2*i+1] || (any[2*i] && any[2*i+1]);
        any[i]     = any[2*i] || any[2*i+1];
      end
    end
    return several[0];
  endfunction

  function automatic logic [SLOT_W:0] next_nonblank(input logic [SLOTS-1:0] mask,
                                                    input logic [SLOT_W:0] from);
    logic [SLOT_W:0] result;
    result = SLOT_NONE;
    for (int slot = SLOTS - 1; slot >= 0; slot--) begin
      if (mask[slot] && ((SLOT_W + 1)'(slot) >= from)) result = (SLOT_W + 1)'(slot);
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  scan_e                       state_q;
  logic                        sector_q;

  logic    [         SLOT_W:0] issue_slot_q;
  logic    [       STEP_W-1:0] issue_step_q;
  logic    [         SLOT_W:0] resp_slot_q;
  logic    [       STEP_W-1:0] resp_step_q;
  logic                        slot_nonblank_q;
  logic    [        SLOTS-1:0] nonblank_q;

  line_t   [RECORD_COPIES-1:0] copy_data_q;
  logic    [RECORD_COPIES-1:0] copy_error_q;
  logic    [RECORD_COPIES-1:0] copy_fault_q;
  logic                        verify_ok_q;
  logic                        vote_valid_q;
  logic    [       SLOT_W-1:0] vote_slot_q;
  logic                        vote_stable_q;
  logic                        check_valid_q;
  logic    [       SLOT_W-1:0] check_slot_q;
  record_t                     check_record_q;
  logic                        check_clean_q;
  logic                        check_whole_q;
  logic                        check_stable_q;

  // ---------------------------------------------------------------------------
  // Read requests
  // ---------------------------------------------------------------------------
  logic              scanning;
  logic              rd_fire;
  logic [STEP_W-1:0] issue_last;

  assign scanning = (state_q == SC_BLANK) || (state_q == SC_READ);
  assign req_valid = scanning && (issue_slot_q != SLOT_NONE);
  assign req_addr.psect = PSECT_W'(PSECT_INFO_BASE) + PSECT_W'(sector_q);
  assign req_addr.line = LINE_W'(step_copy(issue_step_q)) * LINE_W'(LOG_SLOTS) +
                         LINE_W'(issue_slot_q[SLOT_W-1:0]);
  assign req_ref = (state_q == SC_BLANK) ? blank_ref :
                   (issue_step_q >= VERIFY_FIRST) ? verify_ref : nominal_ref;
  assign rd_fire = req_valid && req_ready;
  assign issue_last = (state_q == SC_BLANK) ? BLANK_LAST : VERIFY_LAST;

  // ---------------------------------------------------------------------------
  // Response decode
  // ---------------------------------------------------------------------------
  logic              copy_blank;
  logic              slot_nonblank;
  logic [COPY_W-1:0] resp_copy;
  logic              resp_verify;

  assign copy_blank    = (&rsp_voted) && (rsp_status == RSP_OK);
  assign slot_nonblank = slot_nonblank_q || !copy_blank;
  assign resp_copy     = step_copy(resp_step_q);
  assign resp_verify   = (resp_step_q >= VERIFY_FIRST);

  // ---------------------------------------------------------------------------
  // Vote and acceptance
  // ---------------------------------------------------------------------------
  line_t voted;
  logic  vote_clean;
  logic  vote_whole;
  logic  verify_ok;
  logic  type_ok;
  logic  accept;

  assign voted = (copy_data_q[0] & copy_data_q[1]) | (copy_data_q[0] & copy_data_q[2]) |
                 (copy_data_q[1] & copy_data_q[2]);

  assign vote_clean = !(|copy_error_q) && (copy_data_q[0] == copy_data_q[1]) &&
                      (copy_data_q[0] == copy_data_q[2]);

  // a corrected bit leaves a copy whole
  assign vote_whole = !(|copy_fault_q) && (copy_data_q[0] == copy_data_q[1]) &&
                      (copy_data_q[0] == copy_data_q[2]);

  // A copy that reads right at the program-verify code has all its cells but
  // one past that code, so it reads the same at nominal on every later boot
  // whatever its history. The nominal copies of the slot are complete by the
  // time these reads return, and the next slot's come after them.
  assign verify_ok = (rsp_status == RSP_OK) && !rsp_double && (rsp_data == voted);

  assign type_ok = (check_record_q.rtype == RECORD_TYPE) ||
                   (check_record_q.rtype == RECORD_TYPE_BCH);
  assign accept = check_valid_q && crc_out_valid && type_ok && (check_record_q.crc == crc_out) &&
                  spare_table_ok(
      check_record_q.table_
  );

  assign first_nonblank = nonblank_q[0];

  assign crc_valid = vote_valid_q;
  assign crc_body = voted[DATA_W-1:CRC_W];

  // ---------------------------------------------------------------------------
  // Control
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state_q           <= SC_IDLE;
      sector_q          <= 1'b0;
      issue_slot_q      <= '0;
      issue_step_q      <= '0;
      resp_slot_q       <= '0;
      resp_step_q       <= '0;
      slot_nonblank_q   <= 1'b0;
      nonblank_q        <= '0;
      copy_error_q      <= '0;
      copy_fault_q      <= '0;
      verify_ok_q       <= 1'b0;
      vote_valid_q      <= 1'b0;
      vote_slot_q       <= '0;
      vote_stable_q     <= 1'b0;
      check_valid_q     <= 1'b0;
      check_slot_q      <= '0;
      check_clean_q     <= 1'b0;
      check_whole_q     <= 1'b0;
      check_stable_q    <= 1'b0;
      any_nonblank      <= 1'b0;
      top_nonblank      <= '0;
      best_valid        <= 1'b0;
      best_slot         <= '0;
      best_clean        <= 1'b0;
      any_whole         <= 1'b0;
      any_stable        <= 1'b0;
      any_third_written <= 1'b0;
      best_table        <= '0;
      best_seq          <= '0;
      best_mode         <= MODE_SECDED;
      first_seq         <= '0;
      done              <= 1'b0;
    end else begin
      done           <= 1'b0;
      vote_valid_q   <= 1'b0;
      check_valid_q  <= vote_valid_q;
      check_slot_q   <= vote_slot_q;
      check_clean_q  <= vote_clean;
      check_whole_q  <= vote_whole;
      check_stable_q <= vote_stable_q;

      // issue side of both passes
      if (rd_fire) begin
        if (issue_step_q == issue_last) begin
          issue_step_q <= '0;
          if (state_q == SC_BLANK) issue_slot_q <= issue_slot_q + 1'b1;
          else issue_slot_q <= next_nonblank(nonblank_q, issue_slot_q + 1'b1);
        end else begin
          issue_step_q <= issue_step_q + 1'b1;
        end
      end

      // slots come back in ascending order, so the last accepted one is the highest
      if (accept && !best_valid) first_seq <= check_record_q.seq;
      if (accept) begin
        best_valid <= 1'b1;
        best_slot  <= check_slot_q;
        best_clean <= check_clean_q;
        best_table <= check_record_q.table_;
        best_seq   <= check_record_q.seq;
        best_mode  <= (check_record_q.rtype == RECORD_TYPE_BCH) ? MODE_BCH : MODE_SECDED;
      end

      // any accepted slot whole or stable
      if (accept && check_whole_q) any_whole <= 1'b1;
      if (accept && check_stable_q) any_stable <= 1'b1;

      unique case (state_q)
        SC_IDLE: begin
          if (start) begin
            sector_q          <= sector;
            issue_slot_q      <= '0;
            issue_step_q      <= '0;
            resp_slot_q       <= '0;
            resp_step_q       <= '0;
            slot_nonblank_q   <= 1'b0;
            nonblank_q        <= '0;
            any_nonblank      <= 1'b0;
            top_nonblank      <= '0;
            best_valid        <= 1'b0;
            best_slot         <= '0;
            best_clean        <= 1'b0;
            any_whole         <= 1'b0;
            any_stable        <= 1'b0;
            any_third_written <= 1'b0;
            best_table        <= '0;
            best_seq          <= '0;
            best_mode         <= MODE_SECDED;
            first_seq         <= '0;
            state_q           <= SC_BLANK;
          end
        end

        // blank check of every copy
        SC_BLANK: begin
          if (rsp_valid) begin
            if (resp_step_q == BLANK_LAST) begin
              resp_step_q                         <= '0;
              slot_nonblank_q                     <= 1'b0;
              nonblank_q[resp_slot_q[SLOT_W-1:0]] <= slot_nonblank;

              // A read error counts as a written copy 2, so a sector whose
              // copy 2 cannot be read is never passed over. One programmed
              // cell does not, since an erased cell can be disturbed past
              // the blank-check code.
              if (rsp_status != RSP_OK || several_programmed(rsp_voted))
                any_third_written <= 1'b1;

              if (slot_nonblank) begin
                any_nonblank <= 1'b1;
                top_nonblank <= resp_slot_q[SLOT_W-1:0];
              end
              if (resp_slot_q == SLOT_NONE - 1'b1) state_q <= SC_READ_START;
              else resp_slot_q <= resp_slot_q + 1'b1;
            end else begin
              resp_step_q     <= resp_step_q + 1'b1;
              slot_nonblank_q <= slot_nonblank;
            end
          end
        end

        // the first non-blank slot is looked up from the finished mask
        SC_READ_START: begin
          issue_slot_q <= next_nonblank(nonblank_q, '0);
          issue_step_q <= '0;
          resp_slot_q  <= next_nonblank(nonblank_q, '0);
          resp_step_q  <= '0;
          state_q      <= SC_READ;
        end

        // Nominal and program-verify reads of the non-blank slots. A response
        // after the last slot is dropped, so that it can never form a vote.
        SC_READ: begin
          if (rsp_valid && resp_slot_q != SLOT_NONE) begin
            if (!resp_verify) begin
              copy_error_q[resp_copy] <= rsp_single || rsp_double || (rsp_status != RSP_OK);
              copy_fault_q[resp_copy] <= rsp_double || (rsp_status != RSP_OK);
            end
            if (resp_step_q == VERIFY_FIRST) verify_ok_q <= verify_ok;
            if (resp_step_q == VERIFY_LAST) begin
              resp_step_q   <= '0;
              vote_valid_q  <= 1'b1;
              vote_slot_q   <= resp_slot_q[SLOT_W-1:0];
              vote_stable_q <= verify_ok_q && verify_ok;
              resp_slot_q   <= next_nonblank(nonblank_q, resp_slot_q + 1'b1);
            end else begin
              resp_step_q <= resp_step_q + 1'b1;
            end
          end else if (resp_slot_q == SLOT_NONE && !vote_valid_q && !check_valid_q) begin
            done    <= 1'b1;
            state_q <= SC_IDLE;
          end
        end

        default: state_q <= SC_IDLE;
      endcase
    end
  end

  // copy and vote data, used only under their valid flags
  always_ff @(posedge clk) begin
    if (state_q == SC_READ && rsp_valid && !resp_verify) copy_data_q[resp_copy] <= rsp_data;
    if (vote_valid_q) check_record_q <= voted;
  end

endmodule
