// =============================================================================
// cbr_bank_arb_chk.sv : bank arbiter handshake assertions and bind
// =============================================================================

module cbr_bank_arb_chk
  import cbr_pkg::*;
#(
    parameter int unsigned LOWER = NUM_CLIENTS - 1,
    parameter int unsigned REQ_W = $bits(
        bank_op_e
    ) + $bits(
        maddr_t
    ) + REF_W + $bits(
        vote_e
    ) + CODE_W
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic [RD_WAIT_W-1:0] rd_wait,
    input ref_t                 nominal_ref,
    input logic [PREEMPT_W-1:0] preempt_limit,
    input logic                 ready,

    // sense reference
    input ref_t ref_code,
    input logic settled,

    // host port
    input logic fast_ok,
    input logic fast_strobe,
    input logic host_req_valid,
    input logic host_req_ready,
    input logic host_req_error,
    input logic flag_valid,
    input logic data_valid,

    // pairs
    input logic code_pending,
    input logic capture_now,
    input logic pair_in_flight,
    input logic pair_host,
    input logic pair_issued,
    input logic host_pair_start,
    input logic host_pair_next,
    input logic pair_out_valid,
    input logic pair_out_host,

    // lower clients, PE first
    input logic [LOWER-1:0]            req_valid,
    input logic [LOWER-1:0]            req_ready,
    input logic [LOWER-1:0][REQ_W-1:0] req_bits,
    input logic [LOWER-1:0]            rsp_valid,
    input logic                        pe_read,

    // actions on the macro
    input logic rd_issue,
    input logic code_change,
    input logic pulse_start
);

  localparam int unsigned HOST_COUNT_W = RD_WAIT_W + 2;
  localparam int unsigned OUTSTANDING_W = 4;

  // ---------------------------------------------------------------------------
  // Host read timing shadow
  // ---------------------------------------------------------------------------
  logic                    host_issue;
  logic                    host_track_q;
  logic                    host_pair_q;
  logic [HOST_COUNT_W-1:0] host_count_q;
  logic [HOST_COUNT_W-1:0] flag_cycle;
  logic [HOST_COUNT_W-1:0] host_flag_cycle;

  // The flags of a pair come from the second read, one cycle later than a
  // single line's because of the second decoder stage.
  assign host_issue      = ((fast_strobe || host_req_ready) && !host_pair_start) || host_pair_next;
  // RD_WAIT 0 captures like RD_WAIT 1
  assign flag_cycle      = (rd_wait == '0) ? HOST_COUNT_W'(2) : HOST_COUNT_W'(rd_wait) + 1'b1;
  assign host_flag_cycle = host_pair_q ? flag_cycle + 1'b1 : flag_cycle;

  // cycle 1 is the strobe cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host_track_q <= 1'b0;
      host_pair_q  <= 1'b0;
      host_count_q <= '0;
    end else if (host_issue) begin
      host_track_q <= 1'b1;
      host_pair_q  <= host_pair_next;
      host_count_q <= HOST_COUNT_W'(1);
    end else if (host_track_q) begin
      host_count_q <= host_count_q + 1'b1;
      if (host_count_q > host_flag_cycle) begin
        host_track_q <= 1'b0;
      end
    end
  end

  a_fast_strobe_needs_ok :
  assert property (@(posedge clk) disable iff (!rst_n) fast_strobe |-> fast_ok);

  a_fast_or_held :
  assert property (@(posedge clk) disable iff (!rst_n) !(fast_strobe && host_req_valid));

  a_host_ready_needs_valid :
  assert property (@(posedge clk) disable iff (!rst_n) host_req_ready |-> host_req_valid && ready);

  a_host_held_until_ready :
  assert property (@(posedge clk) disable iff (!rst_n)
      rst_n && host_req_valid && !host_req_ready && !host_req_error |=> host_req_valid);

  a_host_error_on_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_req_error |-> (host_req_valid && !host_req_ready || pair_in_flight && pair_host && !pair_issued)
      && ref_code == nominal_ref && !settled);

  a_fast_ok_at_nominal :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_ok |-> settled && ref_code == nominal_ref);

  a_no_host_while_not_ready :
  assert property (@(posedge clk) disable iff (!rst_n) fast_ok |-> $past(ready));

  a_flag_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flag_valid == (host_track_q && host_count_q == host_flag_cycle));

  a_data_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      data_valid == (host_track_q && host_count_q == host_flag_cycle + 1'b1));

  // ---------------------------------------------------------------------------
  // Pairs
  // ---------------------------------------------------------------------------
  a_pair_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_in_flight |-> !fast_strobe && !host_req_ready && !pulse_start);

  a_host_pair_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_in_flight && pair_host && rd_issue |-> host_pair_next);

  a_pair_chained :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_in_flight && !pair_issued && capture_now && rd_wait > RD_WAIT_W'(1)
      && (!pair_host || !code_pending && ref_code == nominal_ref) |-> rd_issue);

  a_pair_client_response :
  assert property (@(posedge clk) disable iff (!rst_n)
      pair_out_valid && !pair_out_host |=> $countones(
      rsp_valid
  ) == 1);

  c_host_pair_chained :
  cover property (@(posedge clk) disable iff (!rst_n) host_pair_next && capture_now);
  c_client_pair_chained :
  cover property (@(posedge clk) disable iff (!rst_n)
      pair_in_flight && !pair_host && rd_issue && capture_now);
  c_host_pair_waits :
  cover property (@(posedge clk) disable iff (!rst_n) host_pair_next && !capture_now);

  // ---------------------------------------------------------------------------
  // Host turn with a preemption limit of 0
  // ---------------------------------------------------------------------------
  // Every lower read is protected at this limit, so one lower read or group
  // that ends while a held host read waits must be the last before it.
  logic [LOWER-1:0] read_kind;
  logic             lower_read_done;
  logic             host_waits;
  logic             lower_done_q;

  assign read_kind       = {{(LOWER - 1) {1'b1}}, pe_read};
  assign lower_read_done = |(req_valid & req_ready & read_kind);
  assign host_waits      = host_req_valid && ready && !host_req_ready && !host_req_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      lower_done_q <= 1'b0;
    end else begin
      lower_done_q <= host_waits && (lower_done_q || lower_read_done);
    end
  end

  a_host_after_one_lower :
  assert property (@(posedge clk) disable iff (!rst_n)
      preempt_limit == '0 && lower_done_q && host_waits |-> !lower_read_done);

  c_host_after_one_lower :
  cover property (@(posedge clk) disable iff (!rst_n)
      preempt_limit == '0 && lower_done_q && host_req_ready);

  // ---------------------------------------------------------------------------
  // Nothing else acts while the host may strobe
  // ---------------------------------------------------------------------------
  a_quiet_under_fast_ok :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_ok |-> !code_change && !pulse_start && !(rd_issue && !host_req_ready));

  a_one_action :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(fast_strobe && (rd_issue || code_change || pulse_start)));

  // ---------------------------------------------------------------------------
  // Lower client handshakes and responses
  // ---------------------------------------------------------------------------
  for (genvar c = 0; c < LOWER; c++) begin : g_client
    logic [OUTSTANDING_W-1:0] outstanding_q;

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        outstanding_q <= '0;
      end else begin
        outstanding_q <= outstanding_q + OUTSTANDING_W'(req_valid[c] && req_ready[c])
                                       - OUTSTANDING_W'(rsp_valid[c]);
      end
    end

    a_ready_needs_valid :
    assert property (@(posedge clk) disable iff (!rst_n) req_ready[c] |-> req_valid[c]);

    a_request_stable :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[c] && !req_ready[c] |=> req_valid[c] && $stable(
        req_bits[c]
    ));

    a_response_expected :
    assert property (@(posedge clk) disable iff (!rst_n) rsp_valid[c] |-> outstanding_q != '0);

    c_accepted :
    cover property (@(posedge clk) disable iff (!rst_n) req_valid[c] && req_ready[c]);
  end

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_fast_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) fast_strobe);
  c_held_read :
  cover property (@(posedge clk) disable iff (!rst_n) host_req_ready);
  c_host_settle_error :
  cover property (@(posedge clk) disable iff (!rst_n) host_req_error);
  c_held_while_lower_waits :
  cover property (@(posedge clk) disable iff (!rst_n) host_req_ready && (|req_valid));

endmodule

bind cbr_bank_arb cbr_bank_arb_chk u_bank_arb_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_wait(cfg.rd_wait),
    .nominal_ref(cfg.nominal_ref),
    .preempt_limit(cfg.preempt_limit),
    .ready(ready),
    .ref_code(ref_code),
    .settled(settled),
    .fast_ok(host.fast_ok),
    .fast_strobe(host.fast_strobe),
    .host_req_valid(host.req_valid),
    .host_req_error(host.req_error),
    .host_req_ready(host.req_ready),
    .flag_valid(host.flag_valid),
    .data_valid(host.data_valid),
    .code_pending(code_pending),
    .capture_now(capture_now),
    .pair_in_flight(pair_q),
    .pair_host(pair_host_q),
    .pair_issued(pair_issued_q),
    .host_pair_start(pair_start && !lo_issue),
    .host_pair_next(host_next_issue),
    .pair_out_valid(pair_out_valid),
    .pair_out_host(pair_flag_tag.host),
    .req_valid({
      test_rd.req_valid, bist_rd.req_valid, repair_rd.req_valid, rec_rd.req_valid, pe_rd.req_valid
    }),
    .req_ready({
      test_rd.req_ready, bist_rd.req_ready, repair_rd.req_ready, rec_rd.req_ready, pe_rd.req_ready
    }),
    .req_bits({
      {test_rd.req_op, test_rd.req_addr, test_rd.req_ref, test_rd.req_votes, test_rd.req_mask},
      {bist_rd.req_op, bist_rd.req_addr, bist_rd.req_ref, bist_rd.req_votes, bist_rd.req_mask},
      {
        repair_rd.req_op,
        repair_rd.req_addr,
        repair_rd.req_ref,
        repair_rd.req_votes,
        repair_rd.req_mask
      },
      {rec_rd.req_op, rec_rd.req_addr, rec_rd.req_ref, rec_rd.req_votes, rec_rd.req_mask},
      {pe_rd.req_op, pe_rd.req_addr, pe_rd.req_ref, pe_rd.req_votes, pe_rd.req_mask}
    }),
    .rsp_valid({
      test_rd.rsp_valid, bist_rd.rsp_valid, repair_rd.rsp_valid, rec_rd.rsp_valid, pe_rd.rsp_valid
    }),
    .pe_read(pe_rd.req_op == OP_READ),
    .rd_issue(rd_issue),
    .code_change(code_change),
    .pulse_start(pulse_start)
);
