// =============================================================================
// cbr_macro_seq_chk.sv : macro pin protocol assertions and bind
// =============================================================================

module cbr_macro_seq_chk
  import cbr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [RD_WAIT_W-1:0] rd_wait,
    input ref_t                 nominal_ref,
    input logic [  PULSE_W-1:0] prog_pulse,

    // pins
    input logic   rd_strobe,
    input maddr_t addr,
    input ref_t   ref_code,
    input logic   hv_req,
    input logic   hv_ready,
    input logic   prog_en,
    input logic   erase_en,

    // bank state
    input logic settled,
    input logic code_change,
    input logic code_pending,
    input logic host_strobe,
    input logic host_pair_next,
    input logic invalidate
);

  // ---------------------------------------------------------------------------
  // Read window from strobe to capture
  // ---------------------------------------------------------------------------
  logic                 window_q;
  logic [RD_WAIT_W-1:0] window_count_q;
  logic                 window_end;
  logic                 host_issue;
  logic                 host_read_q;
  logic [  PULSE_W-1:0] prog_run_q;
  logic [  PULSE_W-1:0] prog_length;
  logic                 prog_q;
  logic                 prog_end;
  logic                 rst_q;

  // the window covers strobe cycle 1 through capture cycle rd_wait
  assign window_end = window_q && (window_count_q >= rd_wait);

  // host reads and the second read of a host pair, in their issue cycle
  assign host_issue = host_strobe || host_pair_next;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      window_q       <= 1'b0;
      window_count_q <= '0;
      host_read_q    <= 1'b0;
    end else begin
      host_read_q <= host_issue;
      if (rd_strobe) begin
        window_q       <= (rd_wait > RD_WAIT_W'(1));
        window_count_q <= RD_WAIT_W'(2);
      end else if (window_end) begin
        window_q <= 1'b0;
      end else if (window_q) begin
        window_count_q <= window_count_q + 1'b1;
      end
    end
  end

  // a program pulse that ends in this cycle, not cut by a reset
  always_ff @(posedge clk) begin
    prog_q <= prog_en;
    rst_q  <= rst_n;
  end

  assign prog_end    = rst_q && prog_q && !prog_en;
  assign prog_length = (prog_pulse == '0) ? PULSE_W'(1) : prog_pulse;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prog_run_q <= '0;
    end else if (prog_en) begin
      prog_run_q <= prog_run_q + 1'b1;
    end else begin
      prog_run_q <= '0;
    end
  end

  // ---------------------------------------------------------------------------
  // Reference code and strobes
  // ---------------------------------------------------------------------------
  a_host_at_nominal :
  assert property (@(posedge clk) disable iff (!rst_n)
      host_issue |-> settled && !code_change && ref_code == nominal_ref);

  // An untrimmed bank takes its nominal code from the register, loaded on the
  // write edge, and a trimmed bank from the effective code, loaded on the next
  // edge. In the pending cycle between them a trimmed bank still holds the old
  // code, so no host read issues then, and from the next cycle both hold the
  // new one. A read issued in the cycle that ends on the write edge is strobed
  // in the pending cycle at the old code, which is legal, so the check is made
  // at the issue.
  a_host_not_while_pending :
  assert property (@(posedge clk) disable iff (!rst_n) host_issue |-> !code_pending);

  a_host_strobe_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
      rd_strobe && host_read_q |-> settled && ref_code == $past(
      ref_code
  ));

  a_strobe_settled :
  assert property (@(posedge clk) disable iff (!rst_n) rd_strobe |-> settled && $past(settled));

  a_code_held_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) (rd_strobe || window_q) |-> $stable(
      ref_code
  ) && !code_change);

  // a read issued in the capture cycle of the one before moves the address
  // only on the capture edge
  a_addr_held_in_read :
  assert property (@(posedge clk) disable iff (!rst_n) window_q |-> $stable(addr));

  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_strobe |-> !window_q);

  a_strobe_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && rd_strobe |=> !rd_strobe);

  // ---------------------------------------------------------------------------
  // Pulses and HV
  // ---------------------------------------------------------------------------
  a_enable_with_hv :
  assert property (@(posedge clk) disable iff (!rst_n) (prog_en || erase_en) |->
      hv_req && hv_ready && $past(
      hv_ready
  ));

  a_one_enable :
  assert property (@(posedge clk) disable iff (!rst_n) !(prog_en && erase_en));

  a_no_strobe_in_pulse :
  assert property (@(posedge clk) disable iff (!rst_n)
      (rd_strobe || window_q) |-> !prog_en && !erase_en);

  a_prog_length :
  assert property (@(posedge clk) disable iff (!rst_n)
      prog_end |-> prog_run_q == prog_length || !hv_ready);

  a_invalidate_on_start :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(prog_en || erase_en) |-> invalidate);

  // Pins are checked in reset as well, so this one has no disable.
  a_pins_low_after_reset :
  assert property (@(posedge clk) !rst_n |=> !rd_strobe && !prog_en && !erase_en && !hv_req);

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_host_strobe :
  cover property (@(posedge clk) disable iff (!rst_n) host_strobe);
  c_back_to_back :
  cover property (@(posedge clk) disable iff (!rst_n) window_end ##1 rd_strobe);
  c_erase_suspend :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(erase_en) && hv_req && hv_ready);
  c_prog_pulse :
  cover property (@(posedge clk) disable iff (!rst_n) $fell(prog_en));

endmodule

bind cbr_bank cbr_macro_seq_chk u_macro_seq_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .rd_wait       (cfg.rd_wait),
    .nominal_ref   (cfg.nominal_ref),
    .prog_pulse    (cfg.prog_pulse),
    .rd_strobe     (macro.rd_strobe),
    .addr          (macro.addr),
    .ref_code      (macro.ref_code),
    .hv_req        (macro.hv_req),
    .hv_ready      (macro.hv_ready),
    .prog_en       (macro.prog_en),
    .erase_en      (macro.erase_en),
    .settled       (settled),
    .code_change   (code_change),
    .code_pending  (code_pending),
    .host_strobe   (host.fast_strobe || host.req_ready),
    .host_pair_next(u_bank_arb.host_next_issue),
    .invalidate    (invalidate)
);
