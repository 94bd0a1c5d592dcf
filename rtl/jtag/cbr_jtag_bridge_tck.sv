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
    input  logic [SNAP_W-1:0] snap_word
);

  localparam int unsigned DRAIN_EDGES = 7;

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  logic ack_sync;
  logic snap_ack_sync;

  cbr_sync #(
      .WIDTH(2)
  ) u_sync (
      .clk(tck),
      .d  ({ack_toggle, snap_ack_toggle}),
      .q  ({ack_sync, snap_ack_sync})
  );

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

  // A TCK reset clears the toggle at once. The system half sees the reset
  // through a shorter synchronizer than the toggle and holds before the edge
  // arrives, so the edge is never taken as a request.
  always_ff @(negedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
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
  // The loop asks for a new snapshot as soon as the last one has arrived.
  // After a TCK reset it waits DRAIN_EDGES rising edges first, so that the
  // echoes of toggles moved by the reset have passed. Seven edges cover the
  // round trip for any tck period of at least two clk periods.
  logic              snap_toggle_q;
  logic [       2:0] drain_q;
  logic              snap_ready;
  logic              snap_match;
  logic [SNAP_W-1:0] status_q;
  logic [SNAP_W-1:0] status_now;

  assign snap_ready = (drain_q == 3'(DRAIN_EDGES));
  assign snap_match = snap_ready && (snap_toggle_q == snap_ack_sync);

  always_ff @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) begin
      snap_toggle_q <= 1'b0;
      drain_q       <= '0;
      status_q      <= SNAP_W'(1) << (SNAP_W - 1);
    end else begin
      if (!snap_ready) begin
        drain_q <= drain_q + 3'd1;
      end
      if (snap_match) begin
        snap_toggle_q <= !snap_toggle_q;
        status_q      <= snap_word;
      end
    end
  end

  assign status_now      = snap_match ? snap_word : status_q;
  assign tdr.status_word = JTAG_STATUS_W'(status_now);
  assign snap_toggle     = snap_toggle_q;

endmodule
