// =============================================================================
// cbr_sense_ref_chk.sv : settle rule assertions and bind
// =============================================================================

module cbr_sense_ref_chk
  import cbr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic [ SETTLE_W-1:0] settle_min,
    input logic [TIMEOUT_W-1:0] settle_timeout,
    input logic                 settle_done,
    input logic                 change,
    input ref_t                 change_code,
    input ref_t                 ref_code,
    input logic                 settled,
    input logic                 settling,
    input logic                 timeout
);

  // ---------------------------------------------------------------------------
  // Shadow of the settle window
  // ---------------------------------------------------------------------------
  logic [TIMEOUT_W-1:0] since_q;
  logic                 low_seen_q;
  logic [TIMEOUT_W-1:0] since_now;

  // cycles since the last change, 1 in the first cycle of the new code
  assign since_now = (since_q == '1) ? since_q : since_q + 1'b1;

  // settle_done is the pin registered a cycle earlier, the sample of cycle
  // since_q of the code

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      since_q    <= '1;
      low_seen_q <= 1'b0;
    end else if (change) begin
      since_q    <= '0;
      low_seen_q <= low_seen_q && (change_code == ref_code);
    end else begin
      since_q <= since_now;
      if (since_q > TIMEOUT_W'(SETTLE_BLANK) && !settle_done) begin
        low_seen_q <= 1'b1;
      end
    end
  end

  // previous cycle, with reset, for the code register check
  ref_t code_q;
  ref_t change_code_q;
  logic change_q;
  logic rst_q;
  logic code_moved;
  logic settled_q;
  logic set_allowed_q;
  logic flag_rose;
  logic [ SETTLE_W-1:0] settle_min_q;
  logic [TIMEOUT_W-1:0] settle_timeout_q;

  always_ff @(posedge clk) begin
    code_q        <= ref_code;
    change_code_q <= change_code;
    change_q      <= change;
    rst_q         <= rst_n;
  end

  // A write of SETTLE_MIN or SETTLE_TIMEOUT reaches a settle in progress one
  // cycle late, so every compare takes the limits of the cycle before.
  always_ff @(posedge clk) begin
    settle_min_q     <= settle_min;
    settle_timeout_q <= settle_timeout;
  end

  // the flag may rise only after a low past the blanking and settle_min
  always_ff @(posedge clk) begin
    settled_q <= settled;
    set_allowed_q <= low_seen_q
                   && (since_q > TIMEOUT_W'(SETTLE_BLANK))
                   && (since_q >= TIMEOUT_W'(settle_min_q));
  end

  assign code_moved = rst_q && (ref_code != code_q);
  assign flag_rose  = rst_q && settled && !settled_q;

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  a_code_only_on_change :
  assert property (@(posedge clk) disable iff (!rst_n)
      code_moved |-> change_q && ref_code == change_code_q);

  a_clear_on_change :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && change |=> !settled && settling);

  a_set_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(settled) |-> $past(settle_done));

  a_set_after_low_blank_min :
  assert property (@(posedge clk) disable iff (!rst_n) flag_rose |-> set_allowed_q);

  a_settled_xor_settling :
  assert property (@(posedge clk) disable iff (!rst_n) !(settled && settling));

  a_timeout_late_enough :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout |-> settling && since_now >= settle_timeout_q);

  a_no_settling_past_timeout :
  assert property (@(posedge clk) disable iff (!rst_n)
      settling && !change && !timeout |-> since_now <= settle_timeout_q);

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_settled :
  cover property (@(posedge clk) disable iff (!rst_n) $rose(settled));
  c_aborted_change :
  cover property (@(posedge clk) disable iff (!rst_n) settling && change);
  c_timeout :
  cover property (@(posedge clk) disable iff (!rst_n) timeout);
  c_stale_high_ignored :
  cover property (@(posedge clk) disable iff (!rst_n)
      settling && settle_done && since_q <= TIMEOUT_W'(SETTLE_BLANK));

endmodule

bind cbr_sense_ref cbr_sense_ref_chk u_sense_ref_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .settle_min    (cfg.settle_min),
    .settle_timeout(cfg.settle_timeout),
    .settle_done   (settle_done),
    .change        (change),
    .change_code   (change_code),
    .ref_code      (ref_code),
    .settled       (settled),
    .settling      (settling),
    .timeout       (timeout)
);
