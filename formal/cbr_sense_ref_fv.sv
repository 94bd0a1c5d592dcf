// =============================================================================
// cbr_sense_ref_fv.sv : sense reference settle proof wrapper
// =============================================================================

module cbr_sense_ref_fv
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,
    input logic settle_done,
    input logic change,
    input ref_t change_code
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  // The configuration stays fixed, as the register block writes it only
  // while the bank does not settle.
  cfg_t cfg_q;

  always_ff @(posedge clk) cfg_q <= cfg;

  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q) assume (cfg == cfg_q);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  ref_t ref_code;
  logic settled;
  logic settled_next;
  logic settling;
  logic timeout;

  cbr_sense_ref u_sense_ref (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .settle_done (settle_done),
      .change      (change),
      .change_code (change_code),
      .ref_code    (ref_code),
      .settled     (settled),
      .settled_next(settled_next),
      .settling    (settling),
      .timeout     (timeout)
  );

  // ---------------------------------------------------------------------------
  // Reference settle window
  // ---------------------------------------------------------------------------
  // since_q holds the cycle number of the new code, 1 in its first cycle, and
  // saturates. A reset counts as a code that never settles.
  ref_t                 model_code;
  logic [TIMEOUT_W-1:0] since_q;
  logic [TIMEOUT_W-1:0] since_now;
  logic                 open_q;
  logic                 low_seen_q;

  assign since_now = (since_q == '1) ? since_q : since_q + 1'b1;

  // settle_done is the pin registered a cycle earlier, the sample of cycle
  // since_q of the code

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_code <= '0;
      since_q    <= '1;
      open_q     <= 1'b0;
      low_seen_q <= 1'b0;
    end else if (change) begin
      model_code <= change_code;
      since_q    <= '0;
      open_q     <= 1'b1;
      low_seen_q <= low_seen_q && (change_code == model_code);
    end else begin
      since_q <= since_now;
      if (since_q > TIMEOUT_W'(SETTLE_BLANK) && !settle_done) begin
        low_seen_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic rst_q;
  logic settled_q;
  logic set_allowed_q;
  logic change_q;

  always_ff @(posedge clk) begin
    rst_q <= rst_n;
    settled_q <= settled;
    change_q <= change;
    set_allowed_q <= open_q
                   && low_seen_q
                   && settle_done
                   && (since_q > TIMEOUT_W'(SETTLE_BLANK))
                   && (since_q >= TIMEOUT_W'(cfg.settle_min));
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_code_follows_change : assert (ref_code == model_code);

      a_not_settled_in_blank : assert (!(settled && since_now <= TIMEOUT_W'(SETTLE_BLANK + 2)));

      a_never_settled_without_change : assert (!(settled && !open_q));

      a_settled_or_settling : assert (!(settled && settling));

      a_timeout_late : assert (!timeout || (settling && since_now >= cfg.settle_timeout));

    end

    if (rst_n && rst_q) begin
      a_rise_after_rule : assert (!(settled && !settled_q) || (set_allowed_q && !change_q));
    end

    // state tracking for the induction step
    if (rst_n && open_q) begin
      a_elapsed_tracks : assert (!settling || u_sense_ref.elapsed_q == since_q);

      a_window_tracks :
      assert (!settling || (u_sense_ref.blank_over_q == (since_q > TIMEOUT_W'(SETTLE_BLANK))
                            && u_sense_ref.min_met_q == (since_q >= TIMEOUT_W'(cfg.settle_min))
                            && u_sense_ref.timeout_due_q == (since_now >= cfg.settle_timeout)));

      // the reference keeps updating its low after a time-out, the unit not
      a_low_tracks : assert (!u_sense_ref.seen_low_q || low_seen_q);
    end
    if (rst_n && !open_q) begin
      a_idle_after_reset :
      assert (!settled && !settling && since_q == '1 && !u_sense_ref.seen_low_q);
    end
    if (rst_n && open_q && since_q == '0) begin
      a_change_tracks : assert (settling && !settled);
    end
  end

endmodule
