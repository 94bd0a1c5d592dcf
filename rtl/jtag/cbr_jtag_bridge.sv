// =============================================================================
// cbr_jtag_bridge.sv : register bridge between tck and clk
// =============================================================================

module cbr_jtag_bridge
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic tck_rst_n,

    input logic [NUM_BANKS-1:0] bank_ready,

    cbr_tdr_if.bridge    tdr,
    cbr_regbus_if.master regbus
);

  // ---------------------------------------------------------------------------
  // Crossing signals
  // ---------------------------------------------------------------------------
  logic                       req_toggle;
  logic [   REG_ACCESS_W-1:0] req_data;
  logic                       ack_toggle;
  logic [BRIDGE_RESULT_W-1:0] result;
  logic                       snap_toggle;
  logic                       snap_ack_toggle;
  logic [         SNAP_W-1:0] snap_word;
  logic                       tck_reset;

  assign tck_reset = !tck_rst_n;

  // ---------------------------------------------------------------------------
  // Halves
  // ---------------------------------------------------------------------------
  cbr_jtag_bridge_tck u_tck (
      .tck            (tck),
      .tck_rst_n      (tck_rst_n),
      .tdr            (tdr),
      .req_toggle     (req_toggle),
      .req_data       (req_data),
      .ack_toggle     (ack_toggle),
      .result         (result),
      .snap_toggle    (snap_toggle),
      .snap_ack_toggle(snap_ack_toggle),
      .snap_word      (snap_word)
  );

  cbr_jtag_bridge_sys u_sys (
      .clk            (clk),
      .rst_n          (rst_n),
      .bank_ready     (bank_ready),
      .regbus         (regbus),
      .req_toggle     (req_toggle),
      .req_data       (req_data),
      .ack_toggle     (ack_toggle),
      .result         (result),
      .snap_toggle    (snap_toggle),
      .snap_ack_toggle(snap_ack_toggle),
      .snap_word      (snap_word),
      .tck_reset      (tck_reset)
  );

endmodule
