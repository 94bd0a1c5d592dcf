// =============================================================================
// cbr_margin_bist.sv : margin scan engine for both banks
// =============================================================================

module cbr_margin_bist
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    // registered nominal code of each bank
    input ref_t [NUM_BANKS-1:0] bank_nominal,
    input ecc_mode_e [NUM_BANKS-1:0] bank_mode,

    cbr_bist_if.engine cmd,
    cbr_cam_if.user    lk,

    cbr_bank_if.client rd_0,
    cbr_bank_if.client rd_1,

    cbr_macro_if.mon macro_0,
    cbr_macro_if.mon macro_1,

    input logic [NUM_BANKS-1:0] bank_ready,
    input logic [NUM_BANKS-1:0] cam_swapped
);

  // ---------------------------------------------------------------------------
  // Sizes and states
  // ---------------------------------------------------------------------------
  // Reads kept in flight. Two cover the macro at any RD_WAIT, the rest absorb
  // the vote and decode latency of the bank.
  localparam int unsigned INFLIGHT_MAX = 4;
  localparam int unsigned INFLIGHT_W = $clog2(INFLIGHT_MAX + 1);
  localparam int unsigned RSP_COUNT_W = LINE_W + 1;
  localparam logic [LINE_W-1:0] LAST_LINE = LINE_W'(LINES - 1);
  localparam logic [LINE_W-1:0] LAST_PAIR_LINE = LINE_W'(LINES - 2);
  localparam int unsigned HALF_WORDS = LINES / 2;
  localparam int unsigned HALF_ADDR_W = LINE_W - 1;
  localparam logic [RSP_COUNT_W-1:0] PASS_LINES = RSP_COUNT_W'(LINES);
  localparam int unsigned QUOTIENT_W = FRAC_W + 1;
  localparam int unsigned NUMERATOR_W = 2 * FRAC_W + 1;
  localparam int unsigned PASS_W = $clog2(SIDE_PASSES_MAX + 1);

  typedef enum logic [2:0] {
    ST_IDLE   = 3'd0,
    ST_PASS   = 3'd1,
    ST_FLUSH  = 3'd2,
    ST_SEARCH = 3'd3,
    ST_DRAIN  = 3'd4
  } state_e;

  state_e                     state;
  logic                       busy;
  logic                       done;
  scan_status_e               status;
  logic         [ BANK_W-1:0] bank;
  logic         [PSECT_W-1:0] psect;
  logic         [LSECT_W-1:0] lsect;
  logic                       lsect_valid;
  vote_e                      votes;
  ref_t                       code;
  logic                       golden;
  logic                       bch;
  logic                       pairs;
  fail_count_t                nominal_fp;
  fail_count_t                nominal_fe;
  logic                       stop;
  scan_status_e               stop_status;

  logic                       accept;
  logic                       start_q;
  logic                       count_clear;
  logic                       log_clear;
  logic                       log_write;
  logic                       result_valid;

  // ---------------------------------------------------------------------------
  // Bank port of the scanned bank
  // ---------------------------------------------------------------------------
  logic                       req_valid;
  maddr_t                     req_addr;
  logic                       req_ready;
  logic                       req_accept;
  logic                       rsp_valid;
  bank_rsp_e                  rsp_status;
  codeword_t                  rsp_voted;
  line_t                      rsp_data;
  logic                       rsp_double;
  codeword_t                  rsp_code;
  codeword_t                  rsp_voted_hi;
  codeword_t                  rsp_code_hi;

  assign req_ready = (bank == BANK_W'(1)) ? rd_1.req_ready : rd_0.req_ready;
  assign rsp_valid = (bank == BANK_W'(1)) ? rd_1.rsp_valid : rd_0.rsp_valid;
  assign rsp_status = (bank == BANK_W'(1)) ? rd_1.rsp_status : rd_0.rsp_status;
  assign rsp_voted = (bank == BANK_W'(1)) ? rd_1.rsp_voted : rd_0.rsp_voted;
  assign rsp_data = (bank == BANK_W'(1)) ? rd_1.rsp_data : rd_0.rsp_data;
  assign rsp_double = (bank == BANK_W'(1)) ? rd_1.rsp_double : rd_0.rsp_double;
  assign rsp_code = (bank == BANK_W'(1)) ? rd_1.rsp_code : rd_0.rsp_code;
  assign rsp_voted_hi = (bank == BANK_W'(1)) ? rd_1.rsp_voted_hi : rd_0.rsp_voted_hi;
  assign rsp_code_hi = (bank == BANK_W'(1)) ? rd_1.rsp_code_hi : rd_0.rsp_code_hi;

  assign req_accept = req_valid & req_ready;

  // The idle port keeps every request field at a constant.
  assign rd_0.req_valid = req_valid & (bank == BANK_W'(0));
  assign rd_0.req_op = OP_READ;
  assign rd_0.req_addr = (bank == BANK_W'(0)) ? req_addr : '0;
  assign rd_0.req_ref = (bank == BANK_W'(0)) ? code : '0;
  assign rd_0.req_votes = (bank == BANK_W'(0)) ? votes : VOTE_1;
  assign rd_0.req_mask = '0;
  assign rd_0.req_pair = (bank == BANK_W'(0)) && pairs;

  assign rd_1.req_valid = req_valid & (bank == BANK_W'(1));
  assign rd_1.req_op = OP_READ;
  assign rd_1.req_addr = (bank == BANK_W'(1)) ? req_addr : '0;
  assign rd_1.req_ref = (bank == BANK_W'(1)) ? code : '0;
  assign rd_1.req_votes = (bank == BANK_W'(1)) ? votes : VOTE_1;
  assign rd_1.req_mask = '0;
  assign rd_1.req_pair = (bank == BANK_W'(1)) && pairs;

  // ---------------------------------------------------------------------------
  // Outstanding reads
  // ---------------------------------------------------------------------------
  logic [ INFLIGHT_W-1:0] inflight;
  logic [ INFLIGHT_W-1:0] inflight_next;
  logic [ INFLIGHT_W-1:0] inflight_held;
  logic [ INFLIGHT_W-1:0] inflight_taken;
  logic [     LINE_W-1:0] issue_line;
  logic                   issue_end;
  logic [RSP_COUNT_W-1:0] rsp_count;
  logic                   issue;

  // Both counts are formed ahead of the bank's ready, which only selects.
  assign inflight_held  = rsp_valid ? inflight - INFLIGHT_W'(1) : inflight;
  assign inflight_taken = rsp_valid ? inflight : inflight + INFLIGHT_W'(1);
  assign inflight_next  = req_accept ? inflight_taken : inflight_held;

  always_ff @(posedge clk) begin
    if (!rst_n) inflight <= '0;
    else inflight <= inflight_next;
  end

  // The next line is requested in the cycle the previous one is taken.
  assign issue = (state == ST_PASS) && !stop && !issue_end &&
      (req_valid ? req_ready && (inflight_taken < INFLIGHT_W'(INFLIGHT_MAX)) :
                   (inflight_held < INFLIGHT_W'(INFLIGHT_MAX)));

  // ---------------------------------------------------------------------------
  // Abort sources
  // ---------------------------------------------------------------------------
  logic         [NUM_BANKS-1:0] prog_en_q;
  logic         [NUM_BANKS-1:0] erase_en_q;
  logic         [NUM_BANKS-1:0] pulse_rise;
  maddr_t       [NUM_BANKS-1:0] pulse_addr;
  logic                         pulse_hit;
  logic                         rsp_error;
  logic                         rsp_uncorrectable;
  logic                         abort_hit;
  scan_status_e                 rsp_error_status;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_en_q  <= '0;
      erase_en_q <= '0;
    end else begin
      prog_en_q  <= {macro_1.prog_en, macro_0.prog_en};
      erase_en_q <= {macro_1.erase_en, macro_0.erase_en};
    end
  end

  assign pulse_rise[0] = (macro_0.prog_en & ~prog_en_q[0]) | (macro_0.erase_en & ~erase_en_q[0]);
  assign pulse_rise[1] = (macro_1.prog_en & ~prog_en_q[1]) | (macro_1.erase_en & ~erase_en_q[1]);
  assign pulse_addr[0] = macro_0.addr;
  assign pulse_addr[1] = macro_1.addr;
  assign pulse_hit = pulse_rise[bank] && (pulse_addr[bank].psect == psect);

  assign rsp_error = (state == ST_PASS) && rsp_valid && (rsp_status != RSP_OK);
  assign rsp_uncorrectable = (state == ST_PASS) && rsp_valid && golden && rsp_double;
  assign rsp_error_status = (rsp_status == RSP_SETTLE_TIMEOUT) ? SCAN_SETTLE_TIMEOUT : SCAN_ABORTED;
  assign abort_hit = cmd.abort || pulse_hit || cam_swapped[bank] || !bank_ready[bank];

  // ---------------------------------------------------------------------------
  // Response stage and golden RAM
  // ---------------------------------------------------------------------------
  // The RAM is read in the response cycle, so the golden data of a line meets
  // its registered response one cycle later without stalling the bank. Even
  // and odd lines sit in separate halves, so a pair is written in one cycle
  // and a search read gets both lines of its pair.
  logic                        stage_valid;
  logic                        stage_golden;
  logic                        stage_pair;
  logic                        stage_odd;
  codeword_t                   stage_voted;
  line_t                       stage_data;
  check_t                      stage_check;
  codeword_t                   stage_voted_hi;
  codeword_t                   stage_code_hi;
  logic                        second_valid;
  logic                        rsp_pair;
  logic                        rsp_odd;
  logic      [HALF_ADDR_W-1:0] ram_addr;
  logic                        ram_ce;
  logic                        ram_ce_even;
  logic                        ram_ce_odd;
  line_t                       ram_wdata_even;
  line_t                       ram_wdata_odd;
  line_t                       ram_rdata_even;
  line_t                       ram_rdata_odd;
  line_t                       golden_line;
  line_t                       golden_other;

  assign ram_ce = (state == ST_PASS) && rsp_valid;
  assign rsp_pair = pairs;
  assign rsp_odd = rsp_count[0];
  assign ram_addr = rsp_count[LINE_W-1:1];

  // a BCH search read fetches the other line of its pair as well
  assign ram_ce_even = ram_ce && (rsp_pair || bch || !rsp_odd);
  assign ram_ce_odd = ram_ce && (rsp_pair || bch || rsp_odd);
  assign ram_wdata_even = rsp_pair ? rsp_code[DATA_W-1:0] : rsp_data;
  assign ram_wdata_odd = rsp_pair ? rsp_code_hi[DATA_W-1:0] : rsp_data;

  cbr_ram_sp #(
      .WORDS(HALF_WORDS),
      .WIDTH(DATA_W)
  ) u_golden_ram_even (
      .clk  (clk),
      .ce   (ram_ce_even),
      .we   (golden),
      .addr (ram_addr),
      .wdata(ram_wdata_even),
      .rdata(ram_rdata_even)
  );

  cbr_ram_sp #(
      .WORDS(HALF_WORDS),
      .WIDTH(DATA_W)
  ) u_golden_ram_odd (
      .clk  (clk),
      .ce   (ram_ce_odd),
      .we   (golden),
      .addr (ram_addr),
      .wdata(ram_wdata_odd),
      .rdata(ram_rdata_odd)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid  <= 1'b0;
      second_valid <= 1'b0;
    end else begin
      stage_valid  <= ram_ce;
      second_valid <= stage_valid && stage_pair;
    end
  end

  // The line 2k + 1 fields of a pair stay in the stage for the cycle after
  // it, because a pair response is never followed by a response at once.
  always_ff @(posedge clk) begin
    if (ram_ce) begin
      stage_golden   <= golden;
      stage_pair     <= rsp_pair;
      stage_odd      <= rsp_odd;
      stage_voted    <= rsp_voted;
      stage_data     <= rsp_pair ? rsp_code[DATA_W-1:0] : rsp_data;
      stage_check    <= rsp_code[CODE_W-1:DATA_W];
      stage_voted_hi <= rsp_voted_hi;
      stage_code_hi  <= rsp_code_hi;
    end
  end

  assign golden_line  = stage_golden ? stage_data : stage_odd ? ram_rdata_odd : ram_rdata_even;
  assign golden_other = stage_odd ? ram_rdata_even : ram_rdata_odd;

  // The golden line is registered once more before its encode. The select
  // fans out to all 128 bits, and with the RAM output and the encode in the
  // same cycle the layout estimate left under 20 ps.
  logic      expect_valid;
  logic      expect_given;
  logic      expect_odd;
  codeword_t expect_voted;
  line_t     expect_data;
  line_t     expect_other;
  check_t    expect_check;

  always_ff @(posedge clk) begin
    if (!rst_n) expect_valid <= 1'b0;
    else expect_valid <= stage_valid || second_valid;
  end

  always_ff @(posedge clk) begin
    if (second_valid) begin
      expect_given <= 1'b1;
      expect_odd   <= 1'b1;
      expect_voted <= stage_voted_hi;
      expect_data  <= stage_code_hi[DATA_W-1:0];
      expect_check <= stage_code_hi[CODE_W-1:DATA_W];
    end else if (stage_valid) begin
      expect_given <= stage_pair;
      expect_odd   <= stage_odd;
      expect_voted <= stage_voted;
      expect_data  <= golden_line;
      expect_check <= stage_check;
    end
  end

  always_ff @(posedge clk) begin
    if (stage_valid && bch && !stage_golden) expect_other <= golden_other;
  end

  // Expected cells. A search pass of a BCH sector takes the check cells from
  // the encode of the pair, which gives those of the corrected golden pair.
  cbr_bch_pkg::pair_data_t expect_pair;
  cbr_bch_pkg::pair_code_t pair_code;
  codeword_t               line_code;
  check_t                  pair_check;
  codeword_t               expected;

  assign expect_pair = expect_odd ? {expect_data, expect_other} : {expect_other, expect_data};

  cbr_bch_enc u_pair_enc (
      .data(expect_pair),
      .code(pair_code)
  );

  cbr_secded_enc u_line_enc (
      .data(expect_data),
      .code(line_code)
  );

  assign pair_check = expect_odd ? pair_code[1][CODE_W-1:DATA_W] : pair_code[0][CODE_W-1:DATA_W];

  always_comb begin
    expected = line_code;
    if (expect_given) expected[CODE_W-1:DATA_W] = expect_check;
    else if (bch) expected[CODE_W-1:DATA_W] = pair_check;
  end

  // ---------------------------------------------------------------------------
  // Fail-bit statistics and search
  // ---------------------------------------------------------------------------
  logic                          stats_busy;
  fail_count_t                   count_program;
  fail_count_t                   count_erase;
  logic                          div_start;
  logic        [NUMERATOR_W-1:0] div_numerator;
  fail_count_t                   div_denominator;
  logic                          div_busy;
  logic                          div_done;
  logic        [ QUOTIENT_W-1:0] div_quotient;
  logic                          next_valid;
  logic                          next_pass;
  ref_t                          next_code;
  logic        [     PASS_W-1:0] side_passes;
  logic                          search_cancel;
  ref_t                          start_nominal;

  cbr_failbit_stats u_stats (
      .clk            (clk),
      .rst_n          (rst_n),
      .in_valid       (expect_valid),
      .in_voted       (expect_voted),
      .in_expected    (expected),
      .count_clear    (count_clear),
      .busy           (stats_busy),
      .count_program  (count_program),
      .count_erase    (count_erase),
      .log_clear      (log_clear),
      .log_write      (log_write),
      .log_code       (code),
      .log_count      (cmd.log_count),
      .log_index      (cmd.log_index),
      .log_entry      (cmd.log_entry),
      .div_start      (div_start),
      .div_numerator  (div_numerator),
      .div_denominator(div_denominator),
      .div_busy       (div_busy),
      .div_done       (div_done),
      .div_quotient   (div_quotient)
  );

  cbr_bist_search u_search (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (accept),
      .cancel         (search_cancel),
      .nominal_load   (start_q),
      .nominal        (start_nominal),
      .limit_program  (cmd.limit_program),
      .limit_erase    (cmd.limit_erase),
      .result_valid   (result_valid),
      .result_golden  (golden),
      .result_program (count_program),
      .result_erase   (count_erase),
      .next_valid     (next_valid),
      .next_pass      (next_pass),
      .next_code      (next_code),
      .side_passes    (side_passes),
      .div_start      (div_start),
      .div_numerator  (div_numerator),
      .div_denominator(div_denominator),
      .div_done       (div_done),
      .div_quotient   (div_quotient),
      .edge_found     (cmd.edge_found),
      .edge_at_nominal(cmd.edge_at_nominal),
      .edge_position  (cmd.edge_position),
      .edge_margin    (cmd.edge_margin),
      .weak_sector    (cmd.weak_sector)
  );

  // ---------------------------------------------------------------------------
  // Scan sequence
  // ---------------------------------------------------------------------------
  logic               pass_complete;
  logic               drained;
  logic [PSECT_W-1:0] scan_psect;
  logic               scan_bch;

  assign accept = (state == ST_IDLE) && cmd.cmd_valid;
  assign start_nominal = bank_nominal[bank];
  assign scan_psect = cmd.cmd_phys ? cmd.cmd_sect : lk.psect;
  assign scan_bch = (bank_mode[cmd.cmd_bank] == MODE_BCH) && (scan_psect < PSECT_W'(PSECT_INFO_BASE));
  assign pass_complete = (rsp_count == PASS_LINES) && !stage_valid && !second_valid &&
      !expect_valid && !stats_busy;
  assign drained = !req_valid && (inflight == '0) && !stage_valid && !second_valid &&
      !expect_valid && !stats_busy;
  assign result_valid = (state == ST_FLUSH) && pass_complete;
  assign log_write = result_valid;
  assign search_cancel = (state == ST_DRAIN) && drained;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state       <= ST_IDLE;
      start_q     <= 1'b0;
      busy        <= 1'b0;
      done        <= 1'b0;
      status      <= SCAN_OK;
      bank        <= '0;
      psect       <= '0;
      lsect       <= '0;
      lsect_valid <= 1'b0;
      votes       <= VOTE_1;
      code        <= '0;
      golden      <= 1'b0;
      bch         <= 1'b0;
      pairs       <= 1'b0;
      nominal_fp  <= '0;
      nominal_fe  <= '0;
      stop        <= 1'b0;
      stop_status <= SCAN_OK;
      req_valid   <= 1'b0;
      req_addr    <= '0;
      issue_line  <= '0;
      issue_end   <= 1'b0;
      rsp_count   <= '0;
      count_clear <= 1'b0;
      log_clear   <= 1'b0;
    end else begin
      done        <= 1'b0;
      start_q     <= accept;
      count_clear <= 1'b0;
      log_clear   <= 1'b0;

      if (req_accept) req_valid <= 1'b0;
      if (issue) begin
        req_valid     <= 1'b1;
        req_addr.line <= issue_line;
        issue_line    <= issue_line + (pairs ? LINE_W'(2) : LINE_W'(1));
        issue_end     <= issue_line == (pairs ? LAST_PAIR_LINE : LAST_LINE);
      end
      if (ram_ce) rsp_count <= rsp_count + (rsp_pair ? RSP_COUNT_W'(2) : RSP_COUNT_W'(1));

      // The nominal code after the start edge is the registered code of the
      // next cycle. No read is requested before the code is taken here.
      if (start_q) code <= start_nominal;

      // first cause of an early end wins
      if (state != ST_IDLE && !stop) begin
        if (rsp_error) begin
          stop        <= 1'b1;
          stop_status <= rsp_error_status;
        end else if (rsp_uncorrectable) begin
          stop        <= 1'b1;
          stop_status <= SCAN_UNCORRECTABLE;
        end else if (abort_hit) begin
          stop        <= 1'b1;
          stop_status <= SCAN_ABORTED;
        end
      end

      unique case (state)

        // a scan of a bank that is not ready ends at once, with no read
        ST_IDLE: begin
          if (cmd.cmd_valid) begin
            bank        <= cmd.cmd_bank;
            psect       <= scan_psect;
            lsect       <= cmd.cmd_sect[LSECT_W-1:0];
            lsect_valid <= !cmd.cmd_phys;
            votes       <= cmd.cmd_votes;
            golden      <= 1'b1;
            bch         <= scan_bch;
            pairs       <= scan_bch;
            nominal_fp  <= '0;
            nominal_fe  <= '0;
            stop        <= !bank_ready[cmd.cmd_bank];
            stop_status <= SCAN_ABORTED;
            busy        <= 1'b1;
            log_clear   <= 1'b1;
            req_addr    <= '{psect: scan_psect, line: '0};
            issue_line  <= '0;
            issue_end   <= 1'b0;
            rsp_count   <= '0;
            count_clear <= 1'b1;
            state       <= ST_PASS;
          end
        end

        // reads of one pass, responses counted in order
        ST_PASS: begin
          if (stop) begin
            state <= ST_DRAIN;
          end else if (rsp_count == PASS_LINES) begin
            state <= ST_FLUSH;
          end
        end

        // last lines through the adder tree, then log and search
        ST_FLUSH: begin
          if (stop) begin
            state <= ST_DRAIN;
          end else if (pass_complete) begin
            if (golden) begin
              nominal_fp <= count_program;
              nominal_fe <= count_erase;
            end
            state <= ST_SEARCH;
          end
        end

        ST_SEARCH: begin
          if (stop) begin
            state <= ST_DRAIN;
          end else if (next_valid) begin
            if (next_pass) begin
              code        <= next_code;
              golden      <= 1'b0;
              pairs       <= 1'b0;
              issue_line  <= '0;
              issue_end   <= 1'b0;
              rsp_count   <= '0;
              count_clear <= 1'b1;
              state       <= ST_PASS;
            end else begin
              done   <= 1'b1;
              busy   <= 1'b0;
              status <= SCAN_OK;
              state  <= ST_IDLE;
            end
          end
        end

        // requests already made are taken and answered before the end
        ST_DRAIN: begin
          if (drained) begin
            done   <= 1'b1;
            busy   <= 1'b0;
            status <= stop_status;
            state  <= ST_IDLE;
          end
        end

        default: state <= ST_IDLE;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Command port and lookup
  // ---------------------------------------------------------------------------
  assign lk.bank = cmd.cmd_bank;
  assign lk.lsect = cmd.cmd_sect[LSECT_W-1:0];

  assign cmd.cmd_ready = state == ST_IDLE;
  assign cmd.busy = busy;
  assign cmd.done = done;
  assign cmd.status = status;
  assign cmd.psect = psect;
  assign cmd.lsect = lsect;
  assign cmd.lsect_valid = lsect_valid;
  assign cmd.nominal_fp = nominal_fp;
  assign cmd.nominal_fe = nominal_fe;

  // Pins and responses this client has no use for
  logic unused_inputs;
  assign unused_inputs = ^{
    cfg,
    lk.hit,
    macro_0.rd_strobe,
    macro_0.rdata,
    macro_0.ref_code,
    macro_0.settle_done,
    macro_0.hv_req,
    macro_0.hv_mode,
    macro_0.hv_ready,
    macro_0.prog_mask,
    macro_1.rd_strobe,
    macro_1.rdata,
    macro_1.ref_code,
    macro_1.settle_done,
    macro_1.hv_req,
    macro_1.hv_mode,
    macro_1.hv_ready,
    macro_1.prog_mask,
    rd_0.rsp_raw,
    rd_0.rsp_single,
    rd_0.rsp_syndrome,
    rd_0.rsp_data_hi,
    rd_0.rsp_bits,
    rd_0.rsp_s3,
    rd_1.rsp_raw,
    rd_1.rsp_single,
    rd_1.rsp_syndrome,
    rd_1.rsp_data_hi,
    rd_1.rsp_bits,
    rd_1.rsp_s3,
    div_busy,
    side_passes
  };

endmodule
