// =============================================================================
// cbr_sense_ref.sv : reference code register and settle tracking
// =============================================================================

module cbr_sense_ref
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input cfg_t cfg,

    input logic settle_done,

    input logic change,
    input ref_t change_code,

    output ref_t ref_code,
    output logic settled,
    output logic settled_next,
    output logic settling,
    output logic timeout
);

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  ref_t                 code_q;
  logic                 settled_q;
  logic                 settling_q;
  logic                 seen_low_q;
  logic [TIMEOUT_W-1:0] elapsed_q;
  logic                 blank_over_q;
  logic                 min_met_q;
  logic                 timeout_due_q;

  logic [TIMEOUT_W-1:0] elapsed_inc;
  logic [  TIMEOUT_W:0] elapsed_ahead;
  logic                 blanked;
  logic                 settle_set;
  logic                 timed_out;
  logic                 same_code;

  // ---------------------------------------------------------------------------
  // Settle rules
  // ---------------------------------------------------------------------------
  // Elapsed counts the cycles since the change, the first cycle with the new
  // code driven being 1. It saturates so a huge time-out cannot wrap.
  assign elapsed_inc = (elapsed_q == '1) ? elapsed_q : elapsed_q + 1'b1;

  // settle_done is the pin registered one cycle earlier, so its sample
  // belongs to cycle elapsed_q of the code and the blanking and SETTLE_MIN
  // are judged on that count. The compares are made a cycle ahead and
  // registered, which keeps the counter out of the clients' issue paths.
  assign elapsed_ahead = {1'b0, elapsed_q} + (TIMEOUT_W + 1)'(2);
  assign blanked       = ~blank_over_q;

  // A high settle_done only counts after a low one seen since the blanking
  // ended, so a high left over from an earlier code never sets the flag.
  assign settle_set = settling_q
                    & ~blanked
                    & seen_low_q
                    & settle_done
                    & min_met_q;

  // The same code driven again after a time-out is no change at the pins,
  // so the macro does not drop settle-done for it. The low already seen for
  // that code is kept, and its late rise then settles it.
  assign same_code = (change_code == code_q);

  assign timed_out = settling_q & ~settle_set & timeout_due_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      code_q     <= '0;
      settled_q  <= 1'b0;
      settling_q <= 1'b0;
      seen_low_q <= 1'b0;
      elapsed_q  <= '0;
    end else if (change) begin
      code_q     <= change_code;
      settled_q  <= 1'b0;
      settling_q <= 1'b1;
      seen_low_q <= seen_low_q & same_code;
      elapsed_q  <= '0;
    end else if (settling_q) begin
      elapsed_q <= elapsed_inc;
      if (!blanked && !settle_done) begin
        seen_low_q <= 1'b1;
      end
      if (settle_set) begin
        settled_q  <= 1'b1;
        settling_q <= 1'b0;
      end else if (timed_out) begin
        settling_q <= 1'b0;
      end
    end
  end

  // window flags for the next cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      blank_over_q  <= 1'b0;
      min_met_q     <= 1'b0;
      timeout_due_q <= 1'b0;
    end else if (change) begin
      blank_over_q  <= 1'b0;
      min_met_q     <= (cfg.settle_min == '0);
      timeout_due_q <= (cfg.settle_timeout <= TIMEOUT_W'(1));
    end else if (settling_q) begin
      blank_over_q  <= (elapsed_inc > TIMEOUT_W'(SETTLE_BLANK));
      min_met_q     <= (elapsed_inc >= TIMEOUT_W'(cfg.settle_min));
      timeout_due_q <= (elapsed_ahead >= {1'b0, cfg.settle_timeout});
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign ref_code     = code_q;
  assign settled      = settled_q;
  // The flag as it will stand next cycle leaves out a settle in this cycle,
  // so settle-done, a late macro input, never reaches the issue logic of the
  // clients. A read then issues one cycle after the flag rises.
  assign settled_next = ~change & settled_q;
  assign settling     = settling_q;
  assign timeout      = timed_out;

  // fields of the shared configuration used elsewhere
  logic unused_cfg;
  assign unused_cfg = ^cfg;

endmodule
