// =============================================================================
// cbr_pe_engine.sv : per-bank program and erase engine
// =============================================================================

module cbr_pe_engine
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
#(
    // verilator lint_off UNUSEDPARAM
    // Both banks run the same engine. The parameter only tells the two
    // instances apart in debug.
    parameter int unsigned BANK_ID = 0
    // verilator lint_on UNUSEDPARAM
) (
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input ecc_mode_e mode,
    cbr_pe_if.engine cmd,
    cbr_bank_if.client rd,
    output logic hv_hold,

    // erase of a sector ended OK
    output logic               erase_ok,
    output logic [PSECT_W-1:0] erase_psect
);

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  // Erase-verify reads kept in flight at once. Two cover the macro at any
  // RD_WAIT, the rest absorb the vote and decode latency of the bank.
  localparam int unsigned INFLIGHT_MAX = 4;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);
  localparam logic [LINE_W-1:0] LAST_LINE = LINE_W'(LINES - 1);
  localparam int unsigned CELL_CNT_W = $clog2(CODE_W + 1);

  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_READ  = 3'd1,
    ST_PULSE = 3'd2,
    ST_SWEEP = 3'd3,
    ST_DRAIN = 3'd4
  } state_e;

  state_e                       state;
  pe_op_e                       op;
  logic       [    PSECT_W-1:0] psect;
  ref_t                         ev_code;
  ref_t                         pv_code;
  logic       [PULSE_CNT_W-1:0] max_pulses;
  logic       [PULSE_CNT_W-1:0] pulses;
  logic                         blank_phase;
  logic                         pair;
  logic                         second;
  logic       [PULSE_CNT_W-1:0] pulses_first;
  logic                         exhausted_first;
  logic                         retry;
  pe_status_e                   final_status;
  pe_status_e                   status;
  logic                         busy;
  logic                         done;

  codeword_t                    line_code;
  pair_code_t                   pair_code;
  logic                         cmd_pair;
  logic                         cmd_odd;
  codeword_t                    cmd_code;
  codeword_t                    cmd_code_hi;
  codeword_t                    mask;
  codeword_t                    mask_other;
  codeword_t                    mask_next;
  logic       [ CELL_CNT_W-1:0] mask_cells;
  logic       [ CELL_CNT_W-1:0] mask_other_cells;
  logic                         report_cells;

  logic                         req_valid;
  bank_op_e                     req_op;
  maddr_t                       req_addr;
  ref_t                         req_ref;
  logic                         req_accept;

  logic       [ INFLIGHT_W-1:0] inflight;
  logic       [ INFLIGHT_W-1:0] inflight_next;
  logic       [ INFLIGHT_W-1:0] inflight_held;
  logic       [ INFLIGHT_W-1:0] inflight_taken;
  logic       [     LINE_W-1:0] issue_line;
  logic                         issue_end;
  logic       [     LINE_W-1:0] check_line;
  logic                         sweep_issue;

  logic                         cap_valid;
  bank_rsp_e                    cap_status;
  codeword_t                    cap_cells;
  pe_status_e                   cap_error_status;
  logic                         cap_error;
  logic                         blank_fail;
  logic                         mask_clear;
  logic                         line_erased;
  logic                         pulses_left;
  logic                         unused_inputs;

  // ---------------------------------------------------------------------------
  // Target codewords
  // ---------------------------------------------------------------------------
  cbr_secded_enc u_enc (
      .data(cmd.cmd_data),
      .code(line_code)
  );

  cbr_bch_enc u_bch_enc (
      .data({cmd.cmd_data_hi, cmd.cmd_data}),
      .code(pair_code)
  );

  // pairs: programs of main and spare sectors in BCH mode
  assign cmd_pair = mode == MODE_BCH && cmd.cmd_op == PE_PROG &&
      cmd.cmd_addr.psect < PSECT_W'(PSECT_INFO_BASE);
  assign cmd_odd = cmd_pair && cmd.cmd_addr.line[0];
  assign cmd_code = cmd_pair ? pair_code[0] : line_code;
  assign cmd_code_hi = pair_code[1];

  // ---------------------------------------------------------------------------
  // Margin reference codes
  // ---------------------------------------------------------------------------
  function automatic ref_t ref_below(input ref_t base, input ref_t offset);
    return (offset > base) ? '0 : base - offset;
  endfunction

  function automatic ref_t ref_above(input ref_t base, input ref_t offset);
    logic [REF_W:0] sum;
    sum = {1'b0, base} + {1'b0, offset};
    return sum[REF_W] ? '1 : sum[REF_W-1:0];
  endfunction

  // ---------------------------------------------------------------------------
  // Response capture
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cap_valid  <= 1'b0;
      cap_status <= RSP_OK;
    end else begin
      cap_valid <= rd.rsp_valid;
      if (rd.rsp_valid) cap_status <= rd.rsp_status;
    end
  end

  always_ff @(posedge clk) begin
    if (rd.rsp_valid) cap_cells <= rd.rsp_voted;
  end

  always_comb begin
    unique case (cap_status)
      RSP_HV_TIMEOUT:     cap_error_status = PE_HV_TIMEOUT;
      RSP_SETTLE_TIMEOUT: cap_error_status = PE_SETTLE_TIMEOUT;
      default:            cap_error_status = PE_ABORTED;
    endcase
  end

  // Until the pre-verify read, the mask is the set of target-0 cells, so its
  // complement stands in for the target in the blank check.
  assign cap_error   = cap_status != RSP_OK;
  assign blank_fail  = ~&(mask | cap_cells);
  assign mask_next   = mask & cap_cells;
  assign mask_clear  = ~|mask_next;
  assign line_erased = &cap_cells;
  assign pulses_left = pulses < max_pulses;

  // ---------------------------------------------------------------------------
  // Outstanding requests
  // ---------------------------------------------------------------------------
  assign req_accept  = req_valid & rd.req_ready;

  // Both counts are formed ahead of the bank's ready, which only selects.
  assign inflight_held  = rd.rsp_valid ? inflight - INFLIGHT_W'(1) : inflight;
  assign inflight_taken = rd.rsp_valid ? inflight : inflight + INFLIGHT_W'(1);
  assign inflight_next  = req_accept ? inflight_taken : inflight_held;

  always_ff @(posedge clk) begin
    if (!rst_n) inflight <= '0;
    else inflight <= inflight_next;
  end

  // Verify reads are issued without waiting for earlier responses. A read
  // issued in the cycle a failure is seen is simply drained.
  assign sweep_issue = (state == ST_SWEEP) && !issue_end &&
      (req_valid ? rd.req_ready && (inflight_taken < INFLIGHT_W'(INFLIGHT_MAX)) :
                   (inflight_held < INFLIGHT_W'(INFLIGHT_MAX)));

  // ---------------------------------------------------------------------------
  // Command sequence
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state           <= ST_IDLE;
      op              <= PE_PROG;
      psect           <= '0;
      ev_code         <= '0;
      pv_code         <= '0;
      max_pulses      <= '0;
      pulses          <= '0;
      blank_phase     <= 1'b0;
      pair            <= 1'b0;
      second          <= 1'b0;
      pulses_first    <= '0;
      exhausted_first <= 1'b0;
      retry           <= 1'b0;
      final_status    <= PE_OK;
      status          <= PE_OK;
      busy            <= 1'b0;
      done            <= 1'b0;
      hv_hold         <= 1'b0;
      req_valid       <= 1'b0;
      req_op          <= OP_READ;
      req_addr        <= '0;
      req_ref         <= '0;
      issue_line      <= '0;
      issue_end       <= 1'b0;
      check_line      <= '0;
    end else begin
      done <= 1'b0;
      if (req_accept) req_valid <= 1'b0;

      unique case (state)

        // accept
        ST_IDLE: begin
          if (cmd.cmd_valid) begin
            op              <= cmd.cmd_op;
            psect           <= cmd.cmd_addr.psect;
            ev_code         <= ref_below(cfg.nominal_ref, cfg.ev_offset);
            pv_code         <= ref_above(cfg.nominal_ref, cfg.pv_offset);
            pulses          <= '0;
            pulses_first    <= '0;
            exhausted_first <= 1'b0;
            pair            <= cmd_pair;
            second          <= 1'b0;
            busy            <= 1'b1;
            check_line      <= '0;
            blank_phase     <= 1'b1;
            if (cmd_odd) begin
              max_pulses   <= cfg.prog_max_pulses;
              req_addr     <= cmd.cmd_addr;
              retry        <= 1'b0;
              final_status <= PE_ODD_LINE;
              state        <= ST_DRAIN;
            end else if (cmd.cmd_op == PE_ERASE) begin
              max_pulses   <= cfg.erase_max_pulses;
              retry        <= cfg.erase_max_pulses != '0;
              final_status <= PE_EXHAUSTED;
              state        <= ST_DRAIN;
            end else begin
              // The blank check reads halfway between erase verify and
              // nominal, so read noise on a cell that only just passed erase
              // verify cannot refuse the program.
              max_pulses <= cfg.prog_max_pulses;
              req_valid  <= 1'b1;
              req_op     <= OP_READ;
              req_addr   <= cmd.cmd_addr;
              req_ref    <= ref_below(cfg.nominal_ref, cfg.ev_offset >> 1);
              state      <= ST_READ;
            end
          end
        end

        // program blank check and verify reads
        ST_READ: begin
          if (cap_valid) begin
            if (cap_error) begin
              status  <= cap_error_status;
              done    <= 1'b1;
              busy    <= 1'b0;
              hv_hold <= 1'b0;
              state   <= ST_IDLE;
            end else if (blank_phase) begin
              if (blank_fail) begin
                status <= PE_NOT_BLANK;
                done   <= 1'b1;
                busy   <= 1'b0;
                state  <= ST_IDLE;
              end else if (pair && !second) begin
                // blank check of line 2k + 1 before any pulse
                second           <= 1'b1;
                req_valid        <= 1'b1;
                req_addr.line[0] <= 1'b1;
              end else begin
                second      <= 1'b0;
                blank_phase <= 1'b0;
                req_valid   <= 1'b1;
                req_ref     <= pv_code;
                if (pair) req_addr.line[0] <= 1'b0;
              end
            end else begin
              if ((mask_clear || !pulses_left) && pair && !second) begin
                // line 2k + 1 runs its own loop whatever line 2k did
                second           <= 1'b1;
                pulses_first     <= pulses;
                exhausted_first  <= !mask_clear;
                pulses           <= '0;
                req_valid        <= 1'b1;
                req_op           <= OP_READ;
                req_addr.line[0] <= 1'b1;
              end else if (mask_clear || !pulses_left) begin
                status  <= (mask_clear && !exhausted_first) ? PE_OK : PE_EXHAUSTED;
                done    <= 1'b1;
                busy    <= 1'b0;
                hv_hold <= 1'b0;
                state   <= ST_IDLE;
              end else begin
                req_valid <= 1'b1;
                req_op    <= OP_PROG;
                hv_hold   <= 1'b1;
                state     <= ST_PULSE;
              end
            end
          end
        end

        // pulse in progress
        ST_PULSE: begin
          if (cap_valid) begin
            if (cap_error) begin
              status  <= cap_error_status;
              done    <= 1'b1;
              busy    <= 1'b0;
              hv_hold <= 1'b0;
              state   <= ST_IDLE;
            end else begin
              pulses <= pulses + PULSE_CNT_W'(1);
              if (op == PE_PROG) begin
                req_valid <= 1'b1;
                req_op    <= OP_READ;
                req_ref   <= pv_code;
                state     <= ST_READ;
              end else begin
                req_op     <= OP_READ;
                req_ref    <= ev_code;
                issue_line <= check_line;
                issue_end  <= 1'b0;
                state      <= ST_SWEEP;
              end
            end
          end
        end

        // erase verify, pipelined
        ST_SWEEP: begin
          if (sweep_issue) begin
            req_valid     <= 1'b1;
            req_addr.line <= issue_line;
            issue_line    <= issue_line + LINE_W'(1);
            issue_end     <= issue_line == LAST_LINE;
          end
          if (cap_valid) begin
            if (cap_error) begin
              retry        <= 1'b0;
              final_status <= cap_error_status;
              state        <= ST_DRAIN;
            end else if (!line_erased) begin
              retry        <= pulses_left;
              final_status <= PE_EXHAUSTED;
              state        <= ST_DRAIN;
            end else if (check_line == LAST_LINE) begin
              status  <= PE_OK;
              done    <= 1'b1;
              busy    <= 1'b0;
              hv_hold <= 1'b0;
              state   <= ST_IDLE;
            end else begin
              check_line <= check_line + LINE_W'(1);
            end
          end
        end

        // let reads in flight return, then pulse again or end
        ST_DRAIN: begin
          if (!req_valid && inflight == '0) begin
            if (retry) begin
              req_valid <= 1'b1;
              req_op    <= OP_ERASE;
              req_addr  <= '{psect: psect, line: '0};
              hv_hold   <= 1'b1;
              state     <= ST_PULSE;
            end else begin
              status  <= final_status;
              done    <= 1'b1;
              busy    <= 1'b0;
              hv_hold <= 1'b0;
              state   <= ST_IDLE;
            end
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // Mask starts as the target-0 cells and only ever loses cells, so a cell
  // that has verified is never pulsed again. A pair keeps the mask of its
  // other line aside and swaps the two at every change of line, so at the end
  // the other mask holds what is left of line 2k.
  logic line_change;

  assign line_change = state == ST_READ && cap_valid && !cap_error && pair &&
      (blank_phase ? !blank_fail : (!second && (mask_clear || !pulses_left)));

  always_ff @(posedge clk) begin
    if (state == ST_IDLE && cmd.cmd_valid) begin
      mask       <= ~cmd_code;
      mask_other <= ~cmd_code_hi;
    end else if (line_change) begin
      mask       <= mask_other;
      mask_other <= blank_phase ? mask : mask_next;
    end else if (state == ST_READ && cap_valid && !blank_phase) begin
      mask <= mask_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Unverified cells
  // ---------------------------------------------------------------------------
  // adder tree over the cells, padded to a power of two
  localparam int unsigned COUNT_LEAVES = 1 << $clog2(CODE_W);

  function automatic logic [CELL_CNT_W-1:0] count_cells(input codeword_t cells);
    logic [COUNT_LEAVES-1:0][CELL_CNT_W-1:0] partial;
    for (int c = 0; c < COUNT_LEAVES; c++) begin
      partial[c] = (c < CODE_W) ? CELL_CNT_W'(cells[c]) : '0;
    end
    for (int width = COUNT_LEAVES / 2; width > 0; width = width / 2) begin
      for (int c = 0; c < width; c++) partial[c] = partial[2*c] + partial[2*c+1];
    end
    return partial[0];
  endfunction

  // The masks hold still from the last verify read until the next command is
  // taken, so the counts are formed from them without a cycle of their own.
  assign mask_cells = count_cells(mask);
  assign mask_other_cells = count_cells(mask_other);
  assign report_cells = !busy && op == PE_PROG && status == PE_EXHAUSTED;

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign cmd.cmd_ready = state == ST_IDLE;
  assign cmd.busy = busy;
  assign cmd.done = done;
  assign cmd.status = status;
  assign cmd.pulses = second ? pulses_first : pulses;
  assign cmd.pulses_hi = second ? pulses : '0;
  assign cmd.unverified = !report_cells ? '0 : PULSE_CNT_W'(pair ? mask_other_cells : mask_cells);
  assign cmd.unverified_hi = (report_cells && pair) ? PULSE_CNT_W'(mask_cells) : '0;

  assign erase_ok = done && status == PE_OK && op == PE_ERASE;
  assign erase_psect = psect;

  assign rd.req_valid = req_valid;
  assign rd.req_op = req_op;
  assign rd.req_addr = req_addr;
  assign rd.req_ref = req_ref;
  assign rd.req_votes = VOTE_1;
  assign rd.req_mask = (req_op == OP_PROG) ? mask : '0;
  assign rd.req_pair = 1'b0;

  // Configuration fields and responses this client has no use for
  assign unused_inputs = ^{
    cfg,
    cmd.cmd_lsect_valid,
    cmd.cmd_lsect,
    rd.rsp_raw,
    rd.rsp_data,
    rd.rsp_single,
    rd.rsp_double,
    rd.rsp_syndrome
  };

endmodule
