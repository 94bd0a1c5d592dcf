// =============================================================================
// cbr_pe_engine_chk.sv : program and erase engine assertions and bind
// =============================================================================

module cbr_pe_engine_chk
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input ref_t                        nominal_ref,
    input ref_t                        pv_offset,
    input ref_t                        ev_offset,
    input logic      [PULSE_CNT_W-1:0] prog_max_pulses,
    input logic      [PULSE_CNT_W-1:0] erase_max_pulses,
    input ecc_mode_e                   mode,

    input logic                         cmd_valid,
    input logic                         cmd_ready,
    input pe_op_e                       cmd_op,
    input maddr_t                       cmd_addr,
    input line_t                        cmd_data,
    input line_t                        cmd_data_hi,
    input logic                         busy,
    input logic                         done,
    input pe_status_e                   status,
    input logic       [PULSE_CNT_W-1:0] pulses,
    input logic       [PULSE_CNT_W-1:0] pulses_hi,
    input logic       [PULSE_CNT_W-1:0] unverified,
    input logic       [PULSE_CNT_W-1:0] unverified_hi,

    input logic      req_valid,
    input logic      req_ready,
    input bank_op_e  req_op,
    input maddr_t    req_addr,
    input ref_t      req_ref,
    input vote_e     req_votes,
    input codeword_t req_mask,
    input logic      rsp_valid,

    input logic hv_hold
);

  localparam int unsigned COUNT_W = PULSE_CNT_W + 1;
  localparam int unsigned OUTSTANDING_W = 4;

  // ---------------------------------------------------------------------------
  // Command shadow
  // ---------------------------------------------------------------------------
  logic                           accept;
  logic                           req_accept;
  logic                           pulse_accept;
  codeword_t                      code;
  pair_code_t                     pair_code;
  logic                           cmd_pair;
  codeword_t                      target;
  codeword_t                      target_hi;
  logic                           pair;
  logic                           odd;
  pe_op_e                         op;
  maddr_t                         addr;
  ref_t                           ev_code;
  ref_t                           pv_code;
  ref_t                           blank_code;
  logic       [  PULSE_CNT_W-1:0] limit;
  logic       [      COUNT_W-1:0] pulse_requests;
  logic       [OUTSTANDING_W-1:0] outstanding;

  assign accept       = cmd_valid && cmd_ready;
  assign req_accept   = req_valid && req_ready;
  assign pulse_accept = req_accept && (req_op != OP_READ);

  cbr_secded_enc u_enc (
      .data(cmd_data),
      .code(code)
  );

  // Pair codewords by long division with g(x) = 0x495C9, stored check bits
  // inverted by the all-ones mask 0x1FEDB
  function automatic pair_code_t encode_pair(input pair_data_t data);
    logic [PAIR_CODE_W-1:0] remainder;
    logic [PAIR_CHECK_W-1:0] check;
    pair_code_t code;
    remainder = {data, PAIR_CHECK_W'(0)};
    for (int degree = PAIR_CODE_W - 1; degree >= PAIR_CHECK_W; degree--) begin
      if (remainder[degree])
        remainder = remainder ^ (PAIR_CODE_W'(19'h495C9) << (degree - PAIR_CHECK_W));
    end
    check   = remainder[PAIR_CHECK_W-1:0] ^ 18'h1FEDB;
    code[1] = {check[PAIR_CHECK_W-1:CHECK_W], data[PAIR_DATA_W-1:DATA_W]};
    code[0] = {check[CHECK_W-1:0], data[DATA_W-1:0]};
    return code;
  endfunction

  assign pair_code = encode_pair({cmd_data_hi, cmd_data});

  assign cmd_pair = mode == MODE_BCH && cmd_op == PE_PROG && cmd_addr.psect < PSECT_W'(PSECT_INFO_BASE);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      op             <= PE_PROG;
      addr           <= '0;
      target         <= '0;
      target_hi      <= '0;
      pair           <= 1'b0;
      odd            <= 1'b0;
      ev_code        <= '0;
      pv_code        <= '0;
      blank_code     <= '0;
      limit          <= '0;
      pulse_requests <= '0;
    end else begin
      if (accept) begin
        op             <= cmd_op;
        addr           <= cmd_addr;
        target         <= cmd_pair ? pair_code[0] : code;
        target_hi      <= pair_code[1];
        pair           <= cmd_pair;
        odd            <= cmd_pair && cmd_addr.line[0];
        ev_code        <= (ev_offset > nominal_ref) ? '0 : nominal_ref - ev_offset;
        pv_code        <= (9'(nominal_ref) + 9'(pv_offset) > 9'd255) ? '1 : nominal_ref + pv_offset;
        blank_code     <= ((ev_offset >> 1) > nominal_ref) ? '0 : nominal_ref - (ev_offset >> 1);
        limit          <= (cmd_op == PE_ERASE) ? erase_max_pulses : prog_max_pulses;
        pulse_requests <= '0;
      end else if (pulse_accept) begin
        pulse_requests <= pulse_requests + COUNT_W'(1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding <= '0;
    else outstanding <= outstanding + OUTSTANDING_W'(req_accept) - OUTSTANDING_W'(rsp_valid);
  end

  // ---------------------------------------------------------------------------
  // Pair program shadow
  // ---------------------------------------------------------------------------
  // Line 2k + 1 of a pair is "high". Its loop starts with the first verify
  // read of that line, and the pulses of each line are counted apart.
  logic               req_high;
  logic               req_verify;
  logic               any_request;
  logic               blank_low;
  logic               blank_high;
  logic               high_loop;
  logic [COUNT_W-1:0] pulses_low_seen;
  logic [COUNT_W-1:0] pulses_high_seen;

  assign req_high   = req_addr.line[0] != addr.line[0];
  assign req_verify = req_op == OP_READ && req_ref == pv_code;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any_request      <= 1'b0;
      blank_low        <= 1'b0;
      blank_high       <= 1'b0;
      high_loop        <= 1'b0;
      pulses_low_seen  <= '0;
      pulses_high_seen <= '0;
    end else if (accept) begin
      any_request      <= 1'b0;
      blank_low        <= 1'b0;
      blank_high       <= 1'b0;
      high_loop        <= 1'b0;
      pulses_low_seen  <= '0;
      pulses_high_seen <= '0;
    end else if (req_accept) begin
      any_request <= 1'b1;
      if (req_op == OP_READ && req_ref == blank_code) begin
        if (req_high) blank_high <= 1'b1;
        else blank_low <= 1'b1;
      end
      if (req_verify && req_high && blank_high) high_loop <= 1'b1;
      if (req_op == OP_PROG && req_high) pulses_high_seen <= pulses_high_seen + COUNT_W'(1);
      if (req_op == OP_PROG && !req_high) pulses_low_seen <= pulses_low_seen + COUNT_W'(1);
    end
  end

  // Every check also needs rst_n high in the previous cycle, because $past,
  // $fell and |=> would otherwise look at values from before a reset edge.
  // disable iff reads current values, so the flop goes into the antecedent.
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Command handshake
  // ---------------------------------------------------------------------------
  a_ready_idle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && cmd_ready |-> !busy)
  else $error("cmd_ready while busy");

  a_accept_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && accept |=> busy)
  else $error("busy not raised after an accepted command");

  a_done_single :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |=> !done)
  else $error("done longer than one cycle");

  a_done_ends_busy :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |-> !busy && $past(busy))
  else $error("done without a command ending");

  a_busy_falls_done :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $fell(busy) |-> done)
  else $error("busy dropped without done");

  a_status_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && !done |-> $stable(status))
  else $error("status changed outside done");

  a_pulses_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && !busy |-> $stable(pulses))
  else $error("pulse count changed while idle");

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  a_req_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid |-> busy)
  else $error("bank request outside a command");

  a_req_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && !req_ready |=> req_valid &&
      $stable(
      req_op
  ) && $stable(
      req_addr
  ) && $stable(
      req_ref
  ) && $stable(
      req_mask
  ))
  else $error("bank request dropped or changed before it was accepted");

  a_single_vote :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid |-> req_votes == VOTE_1)
  else $error("engine read with more than one vote");

  a_op_matches :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid |->
      req_op != ((op == PE_PROG) ? OP_ERASE : OP_PROG))
  else $error("pulse of the wrong kind for the command");

  a_addr_matches :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid |->
      (op == PE_PROG && !pair) ? (req_addr == addr) : (req_addr.psect == addr.psect))
  else $error("bank request to an address outside the command");

  a_pair_lines :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && pair |->
      req_addr.line[LINE_W-1:1] == addr.line[LINE_W-1:1])
  else $error("pair program request outside its two lines");

  a_read_ref :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && req_op == OP_READ |->
      (op == PE_ERASE && req_ref == ev_code) ||
      (op == PE_PROG && (req_ref == pv_code || req_ref == blank_code)))
  else $error("read at a code other than erase verify, blank check or program verify");

  a_rsp_expected :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && rsp_valid |-> outstanding != '0)
  else $error("response with no request outstanding");

  a_done_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |-> !req_valid && outstanding == '0)
  else $error("command ended with a request in flight");

  // ---------------------------------------------------------------------------
  // Pulses and high voltage
  // ---------------------------------------------------------------------------
  a_pulse_hv :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && req_op != OP_READ |-> hv_hold)
  else $error("pulse request without hv_hold");

  a_hv_in_command :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && hv_hold |-> busy)
  else $error("hv_hold outside a command");

  a_hv_rise :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $rose(
      hv_hold
  ) |-> req_valid && req_op != OP_READ)
  else $error("hv_hold raised without a pulse request");

  a_hv_fall :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && $fell(hv_hold) |-> done)
  else $error("hv_hold dropped before the command ended");

  a_mask_target :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && req_op == OP_PROG |->
      (req_mask & (req_high ? target_hi : target)) == '0)
  else $error("program pulse on a cell whose target is 1");

  a_mask_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && req_op == OP_PROG |->
      req_mask != '0)
  else $error("program pulse with an empty mask");

  a_pulse_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |->
      pulses_low_seen <= COUNT_W'(limit) && pulses_high_seen <= COUNT_W'(limit) &&
      (pair || pulse_requests <= COUNT_W'(limit)))
  else $error("more pulses than the command limit");

  a_pulses_counted :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status inside {PE_OK, PE_NOT_BLANK,
      PE_EXHAUSTED} |-> COUNT_W'(pulses) + COUNT_W'(pulses_hi) == pulse_requests &&
      (!pair || (COUNT_W'(pulses) == pulses_low_seen && COUNT_W'(pulses_hi) == pulses_high_seen)))
  else $error("reported pulse count differs from the pulses requested");

  a_exhausted_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_EXHAUSTED |->
      pulses == limit || (pair && pulses_hi == limit))
  else $error("exhausted before the pulse limit");

  // ---------------------------------------------------------------------------
  // Pair programs
  // ---------------------------------------------------------------------------
  a_odd_line_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_ODD_LINE |->
      odd && !any_request && pulses == '0 && pulses_hi == '0)
  else $error("odd-line status on a command that is not an odd pair line, or after a request");

  a_odd_line_status :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && odd |-> status == PE_ODD_LINE)
  else $error("program of an odd pair line did not end with the odd-line status");

  a_odd_line_no_request :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid |-> !odd)
  else $error("bank request for a program of an odd pair line");

  a_pair_blank_first :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && req_op == OP_PROG && pair |->
      blank_low && blank_high)
  else $error("pair pulse before the blank check of both lines");

  a_pair_low_before_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && req_valid && pair && high_loop |->
      req_high)
  else $error("line 2k request after the loop of line 2k + 1 began");

  a_pair_high_loop :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && pair && status inside {PE_OK,
      PE_EXHAUSTED} |-> high_loop)
  else $error("pair program ended without the loop of line 2k + 1");

  a_single_no_high :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && !pair |-> pulses_hi == '0 &&
      unverified_hi == '0)
  else $error("second-line result of a command that is not a pair");

  a_unverified_exhausted :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && !(op == PE_PROG &&
      status == PE_EXHAUSTED) |-> unverified == '0 && unverified_hi == '0)
  else $error("unverified cells reported for a command that did not end exhausted");

  a_unverified_bound :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done |->
      unverified <= PULSE_CNT_W'(CODE_W) && unverified_hi <= PULSE_CNT_W'(CODE_W))
  else $error("more unverified cells than a line holds");

  a_unverified_exhausted_line :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && op == PE_PROG &&
      status == PE_EXHAUSTED |-> (unverified != '0 || unverified_hi != '0) &&
      (unverified == '0 || pulses == limit) && (unverified_hi == '0 || pulses_hi == limit))
  else
    $error("exhausted program without unverified cells, or with cells on a line below the limit");

  a_not_blank_no_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_NOT_BLANK |->
      pulse_requests == '0 && op == PE_PROG)
  else $error("not-blank status after a pulse or on an erase");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> !$isunknown(
      {cmd_ready, busy, done, status, pulses, req_valid, hv_hold}
  ))
  else $error("engine control output unknown after reset");

  // ---------------------------------------------------------------------------
  // Cover points
  // ---------------------------------------------------------------------------
  c_prog_ok :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && op == PE_PROG && status == PE_OK &&
      pulses != '0);
  c_prog_no_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && op == PE_PROG && status == PE_OK &&
      pulses == '0);
  c_not_blank :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_NOT_BLANK);
  c_prog_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && op == PE_PROG &&
      status == PE_EXHAUSTED);
  c_erase_retry :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && op == PE_ERASE && status == PE_OK &&
      pulses > 8'd1);
  c_erase_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && op == PE_ERASE &&
      status == PE_EXHAUSTED);
  c_hv_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_HV_TIMEOUT);
  c_settle_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_SETTLE_TIMEOUT);
  c_reads_overlap :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && outstanding > OUTSTANDING_W'(1));
  c_pair_ok :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && pair && status == PE_OK &&
      pulses != '0 && pulses_hi != '0);
  c_pair_low_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && pair && status == PE_EXHAUSTED &&
      unverified != '0 && pulses_hi != '0);
  c_pair_high_exhausted :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && pair && status == PE_EXHAUSTED &&
      unverified == '0 && unverified_hi != '0);
  c_pair_not_blank_high :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && pair && status == PE_NOT_BLANK &&
      blank_high);
  c_odd_line :
  cover property (@(posedge clk) disable iff (!rst_n) rst_n_q && done && status == PE_ODD_LINE);

endmodule

bind cbr_pe_engine cbr_pe_engine_chk u_pe_engine_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .nominal_ref     (cfg.nominal_ref),
    .pv_offset       (cfg.pv_offset),
    .ev_offset       (cfg.ev_offset),
    .prog_max_pulses (cfg.prog_max_pulses),
    .erase_max_pulses(cfg.erase_max_pulses),
    .mode            (mode),
    .cmd_valid       (cmd.cmd_valid),
    .cmd_ready       (cmd.cmd_ready),
    .cmd_op          (cmd.cmd_op),
    .cmd_addr        (cmd.cmd_addr),
    .cmd_data        (cmd.cmd_data),
    .cmd_data_hi     (cmd.cmd_data_hi),
    .busy            (cmd.busy),
    .done            (cmd.done),
    .status          (cmd.status),
    .pulses          (cmd.pulses),
    .pulses_hi       (cmd.pulses_hi),
    .unverified      (cmd.unverified),
    .unverified_hi   (cmd.unverified_hi),
    .req_valid       (rd.req_valid),
    .req_ready       (rd.req_ready),
    .req_op          (rd.req_op),
    .req_addr        (rd.req_addr),
    .req_ref         (rd.req_ref),
    .req_votes       (rd.req_votes),
    .req_mask        (rd.req_mask),
    .rsp_valid       (rd.rsp_valid),
    .hv_hold         (hv_hold)
);
