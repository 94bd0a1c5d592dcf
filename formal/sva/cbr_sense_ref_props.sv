// =============================================================================
// cbr_sense_ref_props.sv : settle flag proved properties for simulation
// =============================================================================

module cbr_sense_ref_props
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
  // Reference settle window
  // ---------------------------------------------------------------------------
  ref_t                 model_code_q;
  logic [TIMEOUT_W-1:0] since_q;
  logic [TIMEOUT_W-1:0] since_now;
  logic                 open_q;
  logic                 low_seen_q;
  logic                 set_allowed;
  logic [ SETTLE_W-1:0] settle_min_q;
  logic [TIMEOUT_W-1:0] settle_timeout_q;

  // A write of SETTLE_MIN or SETTLE_TIMEOUT reaches a settle in progress one
  // cycle late, so every compare takes the limits of the cycle before.
  always_ff @(posedge clk) begin
    settle_min_q     <= settle_min;
    settle_timeout_q <= settle_timeout;
  end

  assign since_now = (since_q == '1) ? since_q : since_q + 1'b1;

  // settle_done is the pin registered a cycle earlier, the sample of cycle
  // since_q of the code
  assign set_allowed = open_q
                     && low_seen_q
                     && settle_done
                     && (since_q > TIMEOUT_W'(SETTLE_BLANK))
                     && (since_q >= TIMEOUT_W'(settle_min_q));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_code_q <= '0;
      since_q      <= '1;
      open_q       <= 1'b0;
      low_seen_q   <= 1'b0;
    end else if (change) begin
      model_code_q <= change_code;
      since_q      <= '0;
      open_q       <= 1'b1;
      low_seen_q   <= low_seen_q && (change_code == model_code_q);
    end else begin
      since_q <= since_now;
      if (since_q > TIMEOUT_W'(SETTLE_BLANK) && !settle_done) begin
        low_seen_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  p_code_follows_change :
  assert property (@(posedge clk) disable iff (!rst_n) ref_code == model_code_q)
  else $error("reference code moved without a change");

  p_not_settled_in_blank :
  assert property (@(posedge clk) disable iff (!rst_n)
      since_now <= TIMEOUT_W'(SETTLE_BLANK + 2) |-> !settled)
  else $error("settled within the blanking after a code change");

  p_never_settled_without_change :
  assert property (@(posedge clk) disable iff (!rst_n) !open_q |-> !settled && !settling)
  else $error("settled or settling with no code driven since reset");

  p_settled_or_settling :
  assert property (@(posedge clk) disable iff (!rst_n) !(settled && settling))
  else $error("settled and settling at once");

  p_timeout_late :
  assert property (@(posedge clk) disable iff (!rst_n)
      timeout |-> settling && since_now >= settle_timeout_q)
  else $error("settle time-out too early");

  p_rise_after_rule :
  assert property (@(posedge clk) disable iff (!rst_n) !settled ##1 settled |-> $past(
      set_allowed
  ) && !$past(
      change
  ))
  else $error("settled flag rose against the settle rule");

endmodule

bind cbr_sense_ref cbr_sense_ref_props u_sense_ref_props (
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
