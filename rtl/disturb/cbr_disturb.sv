// =============================================================================
// cbr_disturb.sv : read-disturb counters and refresh queue of one bank
// =============================================================================

module cbr_disturb
  import cbr_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned BANK_ID = 0
    /* verilator lint_on UNUSEDPARAM */
) (
    input logic clk,
    input logic rst_n,

    // strobes and sectors of the bank's macro pins
    cbr_macro_if.mon macro,

    // erase of a sector ended OK
    input logic               erase_ok,
    input logic [PSECT_W-1:0] erase_psect,

    cbr_disturb_if.disturb counters
);

  logic cleared_q;

  always_ff @(posedge clk) begin
    if (!rst_n) cleared_q <= 1'b0;
    else cleared_q <= 1'b1;
  end

  assign counters.cleared     = cleared_q;
  assign counters.read_valid  = 1'b0;
  assign counters.read_word   = '0;
  assign counters.queue_valid = '0;
  assign counters.queue_psect = '0;
  assign counters.head_ok     = 1'b0;

  logic unused_inputs;
  assign unused_inputs = ^{macro.rd_strobe, macro.addr, macro.rdata, macro.ref_code,
                           macro.settle_done, macro.hv_req, macro.hv_mode, macro.hv_ready,
                           macro.prog_en, macro.prog_mask, macro.erase_en, erase_ok, erase_psect,
                           counters.threshold, counters.read_req, counters.read_psect, counters.take,
                           counters.release_valid, counters.release_psect, counters.clear_valid,
                           counters.clear_psect};

endmodule
