// =============================================================================
// cbr_temp_trim.sv : temperature bands and effective reference codes
// =============================================================================

module cbr_temp_trim
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // sensor
    input logic [TEMP_W-1:0] temp_code,
    input logic              temp_valid,

    cbr_trim_reg_if.trim regs,
    cbr_trim_if.trim     store_0,
    cbr_trim_if.trim     store_1
);

  // ---------------------------------------------------------------------------
  // Effective codes
  // ---------------------------------------------------------------------------
  eff_codes_t [NUM_BANKS-1:0] codes_q;
  logic       [NUM_BANKS-1:0] clamped;
  eff_codes_t [NUM_BANKS-1:0] codes_next;

  always_comb begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      codes_next[bank] = eff_codes(regs.nominal_next, regs.pv_offset_next, regs.ev_offset_next,
                                   1'b0, '0, clamped[bank]);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      codes_q <= '0;
    end else begin
      codes_q <= codes_next;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign regs.band        = '0;
  assign regs.table_valid = '0;
  assign regs.table_test  = '0;
  assign regs.table_ok    = '0;
  assign regs.active      = '0;
  assign regs.clamp       = '0;
  assign regs.stale       = 1'b0;
  assign regs.seen        = 1'b0;
  assign regs.sample      = '0;
  assign regs.codes       = codes_q;
  assign regs.table_      = '0;
  assign regs.stale_event = 1'b0;
  assign regs.clamp_event = 1'b0;

  assign store_0.boot_go   = 1'b1;
  assign store_0.use_valid = 1'b0;
  assign store_0.use_table = '0;
  assign store_1.boot_go   = 1'b1;
  assign store_1.use_valid = 1'b0;
  assign store_1.use_table = '0;

endmodule
