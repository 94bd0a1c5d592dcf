// =============================================================================
// cbr_pe_engine_fv.sv : program and erase engine proof wrapper
// =============================================================================

module cbr_pe_engine_fv
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
(
    input logic      clk,
    input logic      rst_n,
    input cfg_t      cfg,
    input ecc_mode_e mode,

    // issuer
    input logic   cmd_valid,
    input pe_op_e cmd_op,
    input maddr_t cmd_addr,
    input line_t  cmd_data,
    input line_t  cmd_data_hi,

    // bank
    input logic      req_ready,
    input logic      rsp_valid,
    input bank_rsp_e rsp_status,
    input codeword_t rsp_voted
);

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
  cbr_pe_if cmd ();
  cbr_bank_if rd ();
  logic hv_hold;

  assign cmd.cmd_valid       = cmd_valid;
  assign cmd.cmd_op          = cmd_op;
  assign cmd.cmd_addr        = cmd_addr;
  assign cmd.cmd_data        = cmd_data;
  assign cmd.cmd_data_hi     = cmd_data_hi;
  assign cmd.cmd_lsect_valid = 1'b0;
  assign cmd.cmd_lsect       = '0;

  assign rd.req_ready        = req_ready;
  assign rd.rsp_valid        = rsp_valid;
  assign rd.rsp_status       = rsp_status;
  assign rd.rsp_raw          = '0;
  assign rd.rsp_voted        = rsp_voted;
  assign rd.rsp_data         = '0;
  assign rd.rsp_single       = 1'b0;
  assign rd.rsp_double       = 1'b0;
  assign rd.rsp_syndrome     = '0;

  cbr_pe_engine u_engine (
      .clk    (clk),
      .rst_n  (rst_n),
      .cfg    (cfg),
      .mode   (mode),
      .cmd    (cmd),
      .rd     (rd),
      .hv_hold(hv_hold)
  );

  // ---------------------------------------------------------------------------
  // Bank rules
  // ---------------------------------------------------------------------------
  // Responses come in order, one per accepted request, never in the cycle of
  // the acceptance.
  logic [3:0] outstanding_q;
  logic       accept;

  assign accept = rd.req_valid & req_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) outstanding_q <= '0;
    else outstanding_q <= outstanding_q + 4'(accept) - 4'(rsp_valid);
  end

  always_comb begin
    if (rst_n) begin
      assume (!rsp_valid || outstanding_q != '0);
      assume (outstanding_q != 4'd15);
      assume (cmd_op == PE_PROG || cmd_op == PE_ERASE);
    end
  end

  // ---------------------------------------------------------------------------
  // Command target and pulse limit, latched at acceptance
  // ---------------------------------------------------------------------------
  // The target codeword is the data of the accepted command encoded with the
  // affine code, check bits formed here from the position rule. A pair
  // program of a main or spare sector in BCH mode takes its two targets from
  // a division by the generator, and line 2k + 1 is its high line.
  logic                         taken;
  codeword_t                    target_q;
  codeword_t                    target_hi_q;
  logic                         pair_q;
  logic                         low_line_q;
  pe_op_e                       op_q;
  logic       [PULSE_CNT_W-1:0] limit_q;
  logic       [  PULSE_CNT_W:0] pulse_reqs_q;
  logic       [  PULSE_CNT_W:0] pulse_reqs_hi_q;
  logic                         active_q;
  pair_code_t                   pair_code;
  logic                         cmd_pair;
  logic                         req_high;
  logic                         engine_high;

  assign taken = cmd_valid & cmd.cmd_ready;

  // Pair check bits as a sum of columns, column i being x^(18+i) mod g(x)
  // with g(x) = 0x495C9, and stored inverted by the all-ones mask 0x1FEDB.
  // The columns are constants, so the solver sees only the XOR network.
  typedef logic [PAIR_DATA_W-1:0][PAIR_CHECK_W-1:0] pair_columns_t;

  function automatic pair_columns_t divide_columns();
    pair_columns_t                  columns;
    logic          [PAIR_CHECK_W:0] remainder;
    remainder = {1'b0, PAIR_CHECK_W'(1)};
    for (int position = 0; position < PAIR_CHECK_W + PAIR_DATA_W; position++) begin
      if (position >= PAIR_CHECK_W) columns[position-PAIR_CHECK_W] = remainder[PAIR_CHECK_W-1:0];
      remainder = {remainder[PAIR_CHECK_W-1:0], 1'b0};
      if (remainder[PAIR_CHECK_W]) remainder = remainder ^ 19'h495C9;
    end
    return columns;
  endfunction

  localparam pair_columns_t PAIR_COLUMNS = divide_columns();

  function automatic pair_code_t encode_pair(input pair_data_t data);
    logic       [PAIR_CHECK_W-1:0] check;
    pair_code_t                    code;
    check = 18'h1FEDB;
    for (int i = 0; i < PAIR_DATA_W; i++)
    check = check ^ ({PAIR_CHECK_W{data[i]}} & PAIR_COLUMNS[i]);
    code[1] = {check[PAIR_CHECK_W-1:CHECK_W], data[PAIR_DATA_W-1:DATA_W]};
    code[0] = {check[CHECK_W-1:0], data[DATA_W-1:0]};
    return code;
  endfunction

  assign pair_code = encode_pair({cmd_data_hi, cmd_data});

  assign cmd_pair = mode == MODE_BCH && cmd_op == PE_PROG && cmd_addr.psect < PSECT_W'(PSECT_INFO_BASE);
  assign req_high = rd.req_addr.line[0] != low_line_q;
  assign engine_high = u_engine.req_addr.line[0] != low_line_q;

  function automatic codeword_t encode(input line_t data);
    logic        [CHECK_W-1:0] check;
    int unsigned               position;
    int unsigned               index;
    check = '0;
    index = 0;
    for (position = 3; position <= 136; position++) begin
      if ((position & (position - 1)) != 0) begin
        for (int j = 0; j < 8; j++) begin
          if (position[j]) check[j] = check[j] ^ data[index];
        end
        index++;
      end
    end
    check[8] = ^data ^ ^check[7:0];
    return {check ^ 9'h188, data};
  endfunction

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q        <= 1'b0;
      pulse_reqs_q    <= '0;
      pulse_reqs_hi_q <= '0;
    end else begin
      if (taken) begin
        active_q        <= 1'b1;
        target_q        <= cmd_pair ? pair_code[0] : encode(cmd_data);
        target_hi_q     <= pair_code[1];
        pair_q          <= cmd_pair;
        low_line_q      <= cmd_addr.line[0];
        op_q            <= cmd_op;
        limit_q         <= (cmd_op == PE_ERASE) ? cfg.erase_max_pulses : cfg.prog_max_pulses;
        pulse_reqs_q    <= '0;
        pulse_reqs_hi_q <= '0;
      end else if (cmd.done) begin
        active_q <= 1'b0;
      end
      if (!taken && accept && rd.req_op == OP_PROG && req_high) begin
        pulse_reqs_hi_q <= pulse_reqs_hi_q + 1'b1;
      end else if (!taken && accept && rd.req_op != OP_READ) begin
        pulse_reqs_q <= pulse_reqs_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // The engine pulses done in its first idle cycle, one cycle before active_q
  // falls.
  logic live;

  assign live = active_q & ~cmd.done;

  always_comb begin
    if (rst_n && rd.req_valid && rd.req_op == OP_PROG) begin
      a_mask_only_zero_targets : assert ((rd.req_mask & (req_high ? target_hi_q : target_q)) == '0);

      a_prog_only_in_program : assert (active_q && op_q == PE_PROG);
    end

    if (rst_n && rd.req_valid && rd.req_op == OP_ERASE) begin
      a_erase_only_in_erase : assert (active_q && op_q == PE_ERASE);
    end

    // state tracking for the induction step
    if (rst_n) begin
      a_busy_tracks : assert (u_engine.busy == live && (u_engine.state == 3'd0) == !live);

      a_inflight_tracks :
      assert (u_engine.inflight == 3'(outstanding_q) && outstanding_q + 4'(rd.req_valid) <= 4'd4);

      a_request_in_command : assert (!rd.req_valid || live);

      a_pulse_request_state :
      assert (!(rd.req_valid && rd.req_op != OP_READ) || u_engine.state == 3'd2);

      a_pulse_state_op : assert (u_engine.state != 3'd2 || rd.req_op != OP_READ);

      a_read_state_request :
      assert ((u_engine.state != 3'd1 && u_engine.state != 3'd3) || rd.req_op == OP_READ);

      a_single_read_outside_sweep :
      assert (!(u_engine.state == 3'd1 || u_engine.state == 3'd2) ||
              outstanding_q + 4'(rd.req_valid) <= 4'd1);

      a_state_op :
      assert ((u_engine.state != 3'd3 && u_engine.state != 3'd4) || u_engine.op == PE_ERASE ||
              (u_engine.state == 3'd4 && !u_engine.retry && u_engine.final_status == PE_ODD_LINE));

      a_read_state_op : assert (u_engine.state != 3'd1 || u_engine.op == PE_PROG);

      a_idle_quiet : assert (u_engine.state != 3'd0 || (outstanding_q == '0 && !rd.req_valid));
    end
    if (rst_n && active_q) begin
      a_command_tracks :
      assert (u_engine.op == op_q && u_engine.max_pulses == limit_q &&
              (op_q == PE_PROG || op_q == PE_ERASE));

      a_mask_tracks :
      assert (op_q != PE_PROG || (u_engine.mask & (engine_high ? target_hi_q : target_q)) == '0);

      a_mask_other_tracks :
      assert (op_q != PE_PROG || !pair_q ||
              (u_engine.mask_other & (engine_high ? target_q : target_hi_q)) == '0);

      a_pair_tracks :
      assert (u_engine.pair == pair_q && (op_q == PE_PROG || !pair_q) &&
              (op_q != PE_PROG || pair_q || !engine_high));

      a_blank_tracks :
      assert (op_q != PE_PROG || !u_engine.blank_phase ||
              (u_engine.state != 3'd2 && u_engine.pulses == '0 && u_engine.pulses_first == '0 &&
               pulse_reqs_q == '0 && pulse_reqs_hi_q == '0));

      a_odd_line_tracks :
      assert (!(pair_q && low_line_q) ||
              ((u_engine.state == 3'd4 || u_engine.state == 3'd0) && !u_engine.retry &&
               !rd.req_valid && outstanding_q == '0 && u_engine.pulses == '0 &&
               pulse_reqs_q == '0 && pulse_reqs_hi_q == '0));

      a_pulse_kind_tracks :
      assert (u_engine.state != 3'd2 || rd.req_op == ((u_engine.op == PE_PROG) ? OP_PROG : OP_ERASE));

      a_second_tracks : assert (pair_q ? (engine_high == u_engine.second) : !u_engine.second);

      a_pulse_left_in_pulse :
      assert (!(u_engine.state == 3'd2 || (u_engine.state == 3'd4 && u_engine.retry)) ||
              u_engine.pulses < limit_q);
    end
    if (rst_n && u_engine.state == 3'd3) begin
      a_sweep_tracks :
      assert ((u_engine.issue_end ? 10'd512 : 10'(u_engine.issue_line)) - 10'(u_engine.check_line)
              == 10'(outstanding_q) + 10'(rd.req_valid) + 10'(u_engine.cap_valid));
    end
    if (rst_n && live) begin
      a_requests_track :
      assert (pulse_reqs_q + pulse_reqs_hi_q == {1'b0, u_engine.pulses} +
              {1'b0, u_engine.pulses_first} +
              ((u_engine.state == 3'd2 && !rd.req_valid) ? 9'd1 : 9'd0));

      a_line_requests_track :
      assert (u_engine.second ? (pulse_reqs_q == {1'b0, u_engine.pulses_first}) :
              (pulse_reqs_hi_q == '0 && u_engine.pulses_first == '0));
    end

    if (rst_n && active_q) begin
      a_pulse_count_limit : assert (cmd.pulses <= limit_q && cmd.pulses_hi <= limit_q);

      a_pulse_requests_limit :
      assert (pulse_reqs_q <= {1'b0, limit_q} && pulse_reqs_hi_q <= {1'b0, limit_q});
    end
  end

endmodule
