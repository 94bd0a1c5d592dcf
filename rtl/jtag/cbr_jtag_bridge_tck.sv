// =============================================================================
// cbr_jtag_bridge_tck.sv : TCK half of the register bridge
// =============================================================================

module cbr_jtag_bridge_tck
  import cbr_pkg::*;
(
    input logic tck,
    input logic tck_rst_n,

    cbr_tdr_if.bridge tdr,

    // request toward the system half
    output logic                       req_toggle,
    output logic [   REG_ACCESS_W-1:0] req_data,
    input  logic                       ack_toggle,
    input  logic [BRIDGE_RESULT_W-1:0] result,

    // STATUS snapshot loop
    output logic              snap_toggle,
    input  logic              snap_ack_toggle,
    input  logic [SNAP_W-1:0] snap_word,

    // system domain in reset
    input logic sys_reset
);

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  logic ack_sync;
  logic snap_ack_sync;
  logic sys_reset_sync;

  cbr_sync #(
      .WIDTH(3)
  ) u_sync (
      .clk(tck),
      .d  ({ack_toggle, snap_ack_toggle, sys_reset}),
      .q  ({ack_sync, snap_ack_sync, sys_reset_sync})
  );

  // ---------------------------------------------------------------------------
  // Toggle clear
  // ---------------------------------------------------------------------------
  // The toggles keep their value through a TCK reset alone. They are cleared
  // only from the second edge of a TCK reset that overlaps a system reset, as
  // at power-up. By then the system half holds, because it has seen the TCK
  // reset, so the edge is never taken as a request.
  logic reset_seen_q;
  logic toggle_clear;

  always_ff @(posedge tck) begin
    reset_seen_q <= !tck_rst_n;
  end

  assign toggle_clear = !tck_rst_n && reset_seen_q && sys_reset_sync;

  // ---------------------------------------------------------------------------
  // Request, updated on the falling edge
  // ---------------------------------------------------------------------------
  logic req_toggle_q;
  logic issued_q;
  logic idle;
  logic poll;
  logic accept;

  // a read of the last word only fetches the result
  assign poll   = tdr.access_request[REG_ACCESS_W-1] == 1'b0
                && tdr.access_request[REG_ACCESS_W-2-:REG_WORD_W] == '1;
  assign idle = (req_toggle_q == ack_sync);
  assign accept = tdr.access_update && tck_rst_n && idle && !poll;

  always_ff @(negedge tck) begin
    if (toggle_clear) begin
      req_toggle_q <= 1'b0;
    end else if (accept) begin
      req_toggle_q <= !req_toggle_q;
    end
  end

  // held from the toggle until the acknowledge, never reset
  always_ff @(negedge tck) begin
    if (accept) begin
      req_data <= tdr.access_request;
    end
  end

  // a request of this reset period
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      issued_q <= 1'b0;
    end else if (accept) begin
      issued_q <= 1'b1;
    end
  end

  assign req_toggle = req_toggle_q;

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic                       pending_q;
  logic                       waiting;
  logic                       arriving;
  logic [BRIDGE_RESULT_W-1:0] result_q;
  logic [BRIDGE_RESULT_W-1:0] result_now;

  assign waiting  = issued_q && !idle;
  assign arriving = pending_q && idle;

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      pending_q <= 1'b0;
      result_q  <= {BRIDGE_DONE, 32'd0};
    end else begin
      pending_q <= waiting;
      if (arriving) begin
        result_q <= result;
      end
    end
  end

  // The system half holds its result from the acknowledge to the next
  // request, so it is read directly in the edge that sees the acknowledge.
  always_comb begin
    if (waiting) begin
      result_now = {BRIDGE_BUSY, 32'd0};
    end else if (arriving) begin
      result_now = result;
    end else begin
      result_now = result_q;
    end
  end

  assign tdr.access_result = REG_ACCESS_W'(result_now);

  // ---------------------------------------------------------------------------
  // STATUS snapshot
  // ---------------------------------------------------------------------------
  // The loop asks for a new snapshot as soon as the last one has arrived. The
  // first arrival after a TCK reset only restarts the loop, because a toggle
  // cleared in reset can meet an old acknowledge.
  logic              snap_toggle_q;
  logic              snap_primed_q;
  logic              snap_match;
  logic [SNAP_W-1:0] status_q;
  logic [SNAP_W-1:0] status_now;

  assign snap_match = (snap_toggle_q == snap_ack_sync);

  always_ff @(posedge tck) begin
    if (toggle_clear) begin
      snap_toggle_q <= 1'b0;
    end else if (tck_rst_n && snap_match) begin
      snap_toggle_q <= !snap_toggle_q;
    end
  end

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      snap_primed_q <= 1'b0;
      status_q      <= SNAP_W'(1) << (SNAP_W - 1);
    end else if (snap_match) begin
      snap_primed_q <= 1'b1;
      if (snap_primed_q) begin
        status_q <= snap_word;
      end
    end
  end

  assign status_now      = (snap_primed_q && snap_match) ? snap_word : status_q;
  assign tdr.status_word = JTAG_STATUS_W'(status_now);
  assign snap_toggle     = snap_toggle_q;

endmodule
