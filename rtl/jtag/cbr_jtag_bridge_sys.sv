// =============================================================================
// cbr_jtag_bridge_sys.sv : system half of the register bridge
// =============================================================================

module cbr_jtag_bridge_sys
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [NUM_BANKS-1:0] bank_ready,

    cbr_regbus_if.master regbus,

    // request from the TCK half
    input  logic                       req_toggle,
    input  logic [   REG_ACCESS_W-1:0] req_data,
    output logic                       ack_toggle,
    output logic [BRIDGE_RESULT_W-1:0] result,

    // STATUS snapshot loop
    input  logic              snap_toggle,
    output logic              snap_ack_toggle,
    output logic [SNAP_W-1:0] snap_word,

    // TCK domain in reset
    input logic tck_reset
);

  localparam int unsigned TAIL = 5;

  // ---------------------------------------------------------------------------
  // Synchronizers
  // ---------------------------------------------------------------------------
  // The request toggle takes one stage more than the TCK reset, so the hold
  // always comes first when a TCK reset clears the toggle.
  logic req_sync;
  logic snap_sync;
  logic tck_reset_sync;

  cbr_sync #(
      .WIDTH (1),
      .STAGES(3)
  ) u_req_sync (
      .clk(clk),
      .d  (req_toggle),
      .q  (req_sync)
  );

  cbr_sync #(
      .WIDTH(2)
  ) u_sync (
      .clk(clk),
      .d  ({snap_toggle, tck_reset}),
      .q  ({snap_sync, tck_reset_sync})
  );

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  // The half holds in reset, while it sees the TCK domain in reset, and for
  // TAIL cycles after both. A toggle that moves during a hold, or that was
  // on its way when the hold ended, is acknowledged with SYS_RESET.
  logic [TAIL-1:0] tail_q;
  logic            hold;

  always_ff @(posedge clk) begin
    if (!rst_n || tck_reset_sync) begin
      tail_q <= '1;
    end else begin
      tail_q <= tail_q >> 1;
    end
  end

  assign hold = !rst_n || tck_reset_sync || tail_q[0];

  // ---------------------------------------------------------------------------
  // Request
  // ---------------------------------------------------------------------------
  logic                  ack_q;
  logic                  exec_toggle_q;
  logic                  cancel_q;
  logic                  cancelled;
  logic                  busy_q;
  logic                  valid_q;
  logic                  taken_q;
  logic                  write_q;
  logic [REG_WORD_W-1:0] addr_q;
  logic [          31:0] wdata_q;
  logic                  banks_ready;
  logic                  arrived;
  logic                  refuse;
  logic                  start;
  logic                  take;
  logic                  finish;

  assign banks_ready = &bank_ready;
  assign arrived     = (req_sync != ack_q);
  assign refuse      = !busy_q && (hold || !banks_ready);
  assign start       = !busy_q && !hold && banks_ready && arrived;
  assign take        = valid_q && regbus.req_ready;
  assign finish      = taken_q && regbus.rsp_valid;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy_q  <= 1'b0;
      valid_q <= 1'b0;
      taken_q <= 1'b0;
    end else begin
      if (start) begin
        busy_q  <= 1'b1;
        valid_q <= 1'b1;
      end else if (finish) begin
        busy_q <= 1'b0;
      end
      if (take) begin
        valid_q <= 1'b0;
      end
      taken_q <= take;
    end
  end

  // request fields, stable on the TCK side since the toggle
  always_ff @(posedge clk) begin
    if (start) begin
      {write_q, addr_q, wdata_q} <= req_data;
    end
  end

  // A toggle that moves while its request runs was cleared by a TCK reset,
  // and a new update may already have moved it back. Such a request completes
  // without an acknowledge, so the next toggle is taken as new.
  always_ff @(posedge clk) begin
    if (start) begin
      exec_toggle_q <= req_sync;
      cancel_q      <= 1'b0;
    end else if (busy_q && req_sync != exec_toggle_q) begin
      cancel_q <= 1'b1;
    end
  end

  assign cancelled = cancel_q || (req_sync != exec_toggle_q);

  assign regbus.req_valid = valid_q;
  assign regbus.req_write = write_q;
  assign regbus.req_addr = addr_q;
  assign regbus.req_wdata = wdata_q;

  // ---------------------------------------------------------------------------
  // Acknowledge and result
  // ---------------------------------------------------------------------------
  // The result changes only together with the acknowledge, and a reset does
  // not touch it otherwise, because the TCK half may be reading it.
  logic [BRIDGE_RESULT_W-1:0] result_q;

  always_ff @(posedge clk) begin
    if (!rst_n || refuse || (finish && !cancelled)) begin
      ack_q <= req_sync;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n || refuse) begin
      if (arrived) begin
        result_q <= {BRIDGE_SYS_RESET, 32'd0};
      end
    end else if (finish && !cancelled) begin
      if (regbus.rsp_error) begin
        result_q <= {BRIDGE_REFUSED, 32'd0};
      end else if (write_q) begin
        result_q <= {BRIDGE_DONE, 32'd0};
      end else begin
        result_q <= {BRIDGE_DONE, regbus.rsp_rdata};
      end
    end
  end

  assign ack_toggle = ack_q;
  assign result     = result_q;

  // ---------------------------------------------------------------------------
  // STATUS snapshot
  // ---------------------------------------------------------------------------
  // snap_ack_q is the edge detector of the loop. It runs in reset as well, so
  // the reset flag of the snapshot shows while the system domain is in reset.
  logic              snap_ack_q;
  logic [SNAP_W-1:0] snap_q;
  logic              loading;

  assign loading = !rst_n || !banks_ready;

  always_ff @(posedge clk) begin
    snap_ack_q <= snap_sync;
    if (snap_sync != snap_ack_q) begin
      snap_q <= {loading, regbus.status[SNAP_W-2:0]};
    end
  end

  assign snap_ack_toggle = snap_ack_q;
  assign snap_word       = snap_q;

  // upper STATUS bits are reserved
  logic unused_status;
  assign unused_status = ^regbus.status[JTAG_STATUS_W-1:SNAP_W-1];

endmodule
