// =============================================================================
// cbr_pe_engine_props.sv : program mask and pulse limit properties
// =============================================================================

module cbr_pe_engine_props
  import cbr_pkg::*;
  import cbr_bch_pkg::*;
(
    input logic                        clk,
    input logic                        rst_n,
    input logic      [PULSE_CNT_W-1:0] prog_max_pulses,
    input logic      [PULSE_CNT_W-1:0] erase_max_pulses,
    input ecc_mode_e                   mode,

    input logic                     cmd_valid,
    input logic                     cmd_ready,
    input pe_op_e                   cmd_op,
    input maddr_t                   cmd_addr,
    input line_t                    cmd_data,
    input line_t                    cmd_data_hi,
    input logic                     done,
    input logic   [PULSE_CNT_W-1:0] pulses,
    input logic   [PULSE_CNT_W-1:0] pulses_hi,

    input logic      req_valid,
    input logic      req_ready,
    input bank_op_e  req_op,
    input maddr_t    req_addr,
    input codeword_t req_mask
);

  // ---------------------------------------------------------------------------
  // Target codeword from the position rule and the 0x188 mask
  // ---------------------------------------------------------------------------
  function automatic codeword_t encode(input line_t data);
    logic        [CHECK_W-1:0] check;
    int unsigned               index;
    check = '0;
    index = 0;
    for (int unsigned position = 3; position <= 136; position++) begin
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

  // Pair programs of main and spare sectors in BCH mode, line 2k + 1 is high
  pair_code_t pair_code;
  logic       cmd_pair;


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

  // ---------------------------------------------------------------------------
  // Command latched at acceptance
  // ---------------------------------------------------------------------------
  logic                        taken;
  logic                        active_q;
  codeword_t                   target_q;
  codeword_t                   target_hi_q;
  logic                        low_line_q;
  pe_op_e                      op_q;
  logic      [PULSE_CNT_W-1:0] limit_q;
  logic      [  PULSE_CNT_W:0] pulse_reqs_q;
  logic      [  PULSE_CNT_W:0] pulse_reqs_hi_q;
  logic                        req_high;

  assign req_high = req_addr.line[0] != low_line_q;

  assign taken = cmd_valid & cmd_ready;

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
        low_line_q      <= cmd_addr.line[0];
        op_q            <= cmd_op;
        limit_q         <= (cmd_op == PE_ERASE) ? erase_max_pulses : prog_max_pulses;
        pulse_reqs_q    <= '0;
        pulse_reqs_hi_q <= '0;
      end else if (done) begin
        active_q <= 1'b0;
      end
      if (!taken && req_valid && req_ready && req_op == OP_PROG && req_high) begin
        pulse_reqs_hi_q <= pulse_reqs_hi_q + 1'b1;
      end else if (!taken && req_valid && req_ready && req_op != OP_READ) begin
        pulse_reqs_q <= pulse_reqs_q + 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  p_mask_only_zero_targets :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == OP_PROG |-> (req_mask & (req_high ? target_hi_q : target_q)) == '0)
  else $error("program mask holds a cell whose target is 1");

  p_prog_only_in_program :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == OP_PROG |-> active_q && op_q == PE_PROG)
  else $error("program pulse requested outside a program command");

  p_erase_only_in_erase :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && req_op == OP_ERASE |-> active_q && op_q == PE_ERASE)
  else $error("erase pulse requested outside an erase command");

  p_pulse_count_limit :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |-> pulses <= limit_q && pulses_hi <= limit_q)
  else $error("pulse count above the command limit");

  p_pulse_requests_limit :
  assert property (@(posedge clk) disable iff (!rst_n) active_q |->
      pulse_reqs_q <= {1'b0, limit_q} && pulse_reqs_hi_q <= {1'b0, limit_q})
  else $error("more pulses requested than the command limit");

endmodule

bind cbr_pe_engine cbr_pe_engine_props u_pe_engine_props (
    .clk             (clk),
    .rst_n           (rst_n),
    .prog_max_pulses (cfg.prog_max_pulses),
    .erase_max_pulses(cfg.erase_max_pulses),
    .mode            (mode),
    .cmd_valid       (cmd.cmd_valid),
    .cmd_ready       (cmd.cmd_ready),
    .cmd_op          (cmd.cmd_op),
    .cmd_addr        (cmd.cmd_addr),
    .cmd_data        (cmd.cmd_data),
    .cmd_data_hi     (cmd.cmd_data_hi),
    .done            (cmd.done),
    .pulses          (cmd.pulses),
    .pulses_hi       (cmd.pulses_hi),
    .req_valid       (rd.req_valid),
    .req_ready       (rd.req_ready),
    .req_op          (rd.req_op),
    .req_addr        (rd.req_addr),
    .req_mask        (rd.req_mask)
);
