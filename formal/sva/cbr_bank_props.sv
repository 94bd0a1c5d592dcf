// =============================================================================
// cbr_bank_props.sv : bank settle, read window and grant properties
// =============================================================================

module cbr_bank_props
  import cbr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [RD_WAIT_W-1:0] rd_wait,
    input ref_t                 nominal_ref,
    input logic [ SETTLE_W-1:0] settle_min,
    input logic [TIMEOUT_W-1:0] settle_timeout,
    input logic [PREEMPT_W-1:0] preempt_limit,

    // pins
    input logic rd_strobe,
    input ref_t ref_code,
    input logic settle_done,
    input logic hv_req,
    input logic hv_ready,
    input logic prog_en,
    input logic erase_en,

    // bank
    input logic          code_change,
    input ref_t          code_next,
    input logic          code_pending,
    input logic          fast_strobe,
    input logic          host_req_valid,
    input logic          host_req_ready,
    input logic          host_req_error,
    input logic          ready,
    input logic          pulse_idle,
    input logic          lower_read_busy,
    input logic          host_pending,
    input logic          rd_issue,
    input logic          pulse_start,
    input logic          lo_issue,
    input logic          pair_busy,
    input client_e       lo_client,
    input logic    [4:0] lo_valid,
    input logic    [4:0] lo_ready
);

  // ---------------------------------------------------------------------------
  // Settle window at the pins
  // ---------------------------------------------------------------------------
  logic [TIMEOUT_W-1:0] since_q;
  logic [TIMEOUT_W-1:0] since_now;
  logic                 low_seen_q;
  logic                 pin_settled_q;

  assign since_now = (since_q == '1) ? since_q : since_q + 1'b1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q       <= '1;
      low_seen_q    <= 1'b0;
      pin_settled_q <= 1'b0;
    end else if (code_change) begin
      since_q       <= '0;
      low_seen_q    <= low_seen_q && (code_next == ref_code);
      pin_settled_q <= 1'b0;
    end else begin
      since_q <= since_now;
      if (since_now > TIMEOUT_W'(SETTLE_BLANK) && !settle_done) begin
        low_seen_q <= 1'b1;
      end
      if (low_seen_q && settle_done && since_now > TIMEOUT_W'(SETTLE_BLANK) &&
          since_now >= TIMEOUT_W'(settle_min)) begin
        pin_settled_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read window, strobe cycle 1 to capture cycle RD_WAIT
  // ---------------------------------------------------------------------------
  logic                 window_q;
  logic [RD_WAIT_W-1:0] window_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q       <= 1'b0;
      window_count_q <= '0;
    end else if (rd_strobe) begin
      window_q       <= (rd_wait > RD_WAIT_W'(1));
      window_count_q <= RD_WAIT_W'(2);
    end else if (window_q && window_count_q >= rd_wait) begin
      window_q <= 1'b0;
    end else if (window_q) begin
      window_count_q <= window_count_q + 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Host reads served while each lower client waits
  // ---------------------------------------------------------------------------
  logic                                host_issue;
  logic [          4:0][PREEMPT_W-1:0] served_q;
  logic [PREEMPT_W-1:0]                served_issuer;

  assign host_issue    = fast_strobe | host_req_ready;
  assign served_issuer = served_q[int'(lo_client)-1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      served_q <= '0;
    end else begin
      for (int c = 0; c < 5; c++) begin
        if (lo_ready[c]) begin
          served_q[c] <= '0;
        end else if (host_issue && lo_valid[c] && served_q[c] != '1) begin
          served_q[c] <= served_q[c] + 1'b1;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Held host read on an otherwise idle bank
  // ---------------------------------------------------------------------------
  // Counts the cycles a held host read waits while no lower client requests
  // or has a read in flight and no pulse runs. Any of them restarts the count.
  // The bound is SETTLE_TIMEOUT + RD_WAIT, or 2 x (SETTLE_TIMEOUT + RD_WAIT)
  // + 1 once the wait has met the change-pending flag or a change of the
  // nominal code.
  localparam int unsigned HOST_END_MARGIN = 1;

  logic [TIMEOUT_W+1:0] host_wait_q;
  logic                 host_change_q;
  ref_t                 nominal_q;
  logic                 rst_n_q;
  logic                 nominal_moved;
  logic                 host_change;
  logic [         31:0] host_end_limit;

  always_ff @(posedge clk) begin
    nominal_q <= nominal_ref;
    rst_n_q   <= rst_n;
  end

  assign nominal_moved = rst_n_q && nominal_ref != nominal_q;
  assign host_change   = host_change_q || code_pending || nominal_moved;

  always_ff @(posedge clk) begin
    if (!rst_n || !host_req_valid || host_req_ready || host_req_error || !ready || (|lo_valid) ||
        !pulse_idle || lower_read_busy) begin
      host_wait_q   <= '0;
      host_change_q <= 1'b0;
    end else begin
      if (host_wait_q != '1) begin
        host_wait_q <= host_wait_q + 1'b1;
      end
      host_change_q <= host_change;
    end
  end

  assign host_end_limit = host_change ?
      32'd2 * (32'(settle_timeout) + 32'(rd_wait)) + 32'd1 :
      32'(settle_timeout) + 32'(rd_wait);

  p_host_end_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
      32'(host_wait_q) < host_end_limit + HOST_END_MARGIN)
  else $error("held host read neither issued nor ended within its bound");

  // ---------------------------------------------------------------------------
  // Reference code and strobes
  // ---------------------------------------------------------------------------
  p_strobe_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rd_strobe |-> pin_settled_q)
  else $error("read strobe before the reference code settled");

  p_code_held_in_read :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_strobe || window_q |-> !code_change && $stable(
      ref_code
  ))
  else $error("reference code moved between strobe and capture");

  p_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_strobe |-> !window_q)
  else $error("read strobe inside the previous read");

  p_host_at_nominal :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_issue |-> ref_code == nominal_ref && pin_settled_q && !code_change)
  else $error("host read issued off the settled nominal code");

  // ---------------------------------------------------------------------------
  // Pulses
  // ---------------------------------------------------------------------------
  p_no_strobe_in_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_strobe || window_q |-> !prog_en && !erase_en)
  else $error("read during a pulse");

  p_one_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !(prog_en && erase_en))
  else $error("program and erase enables together");

  p_enable_with_hv :
  assert property (@(posedge clk) disable iff (!rst_n) prog_en || erase_en |->
      hv_req && hv_ready && $past(hv_ready))
  else $error("pulse enable without HV ready");

  // ---------------------------------------------------------------------------
  // Grants
  // ---------------------------------------------------------------------------
  p_one_macro_action :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fast_strobe, rd_issue, pulse_start}
  ))
  else $error("two macro actions in one cycle");

  p_fast_path_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
      fast_strobe |-> !code_change && !rd_issue && !pulse_start)
  else $error("fast strobe with another bank action");

  p_one_lower_client :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(lo_ready))
  else $error("two lower clients accepted in one cycle");

  p_host_excludes_lower_grant :
  assert property (@(posedge clk) disable iff (!rst_n) host_issue |-> !lo_issue && !pulse_start)
  else $error("host read and a lower client granted together");

  p_no_pulse_over_host :
  assert property (@(posedge clk) disable iff (!rst_n) pulse_start |-> !host_pending)
  else $error("pulse started over a pending host read");

  // the later reads of a BCH pair keep the bank, the host's included
  p_lower_read_over_host :
  assert property (@(posedge clk) disable iff (!rst_n)
      lo_issue && host_pending && !pair_busy |-> served_issuer >= preempt_limit)
  else $error("lower read ahead of a host read before PREEMPT_LIMIT preemptions");

endmodule

bind cbr_bank cbr_bank_props u_bank_props (
    .clk(clk),
    .rst_n(rst_n),
    .rd_wait(cfg.rd_wait),
    .nominal_ref(cfg.nominal_ref),
    .settle_min(cfg.settle_min),
    .settle_timeout(cfg.settle_timeout),
    .preempt_limit(cfg.preempt_limit),
    .rd_strobe(macro.rd_strobe),
    .ref_code(macro.ref_code),
    .settle_done(macro.settle_done),
    .hv_req(macro.hv_req),
    .hv_ready(macro.hv_ready),
    .prog_en(macro.prog_en),
    .erase_en(macro.erase_en),
    .code_change(code_change),
    .code_next(code_next),
    .code_pending(code_pending),
    .fast_strobe(host.fast_strobe),
    .host_req_valid(host.req_valid),
    .host_req_ready(host.req_ready),
    .host_req_error(host.req_error),
    .ready(ready),
    .pulse_idle(pulse_idle),
    .lower_read_busy(rd_busy && !u_bank_arb.rd_tag_q.host),
    .host_pending(host_pending),
    .rd_issue(rd_issue),
    .pulse_start(pulse_start),
    .lo_issue(u_bank_arb.lo_issue),
    .pair_busy(u_bank_arb.pair_busy),
    .lo_client(u_bank_arb.pick),
    .lo_valid({
      test_rd.req_valid, bist_rd.req_valid, repair_rd.req_valid, rec_rd.req_valid, pe_rd.req_valid
    }),
    .lo_ready({
      test_rd.req_ready, bist_rd.req_ready, repair_rd.req_ready, rec_rd.req_ready, pe_rd.req_ready
    })
);
