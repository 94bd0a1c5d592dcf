// =============================================================================
// cbr_jtag_bridge_fv.sv : register bridge crossing proof wrapper
// =============================================================================

module cbr_jtag_bridge_fv
  import cbr_pkg::*;
(
    // both clocks are free inputs, each proof step is one time step
    input logic clk,
    input logic tck,
    input logic rst_in,
    input logic trst_n,

    input logic                    access_update,
    input logic [REG_ACCESS_W-1:0] access_request,

    input logic                     ready_in,
    input logic [             31:0] rsp_rdata,
    input logic                     rsp_error,
    input logic [JTAG_STATUS_W-1:0] status,
    input logic [    NUM_BANKS-1:0] bank_in
);

  localparam int unsigned POWER_UP_EDGES = 8;
  localparam int unsigned TAKE_LIMIT = 8;

  // ---------------------------------------------------------------------------
  // Environment
  // ---------------------------------------------------------------------------
  // clk_count counts rising edges of clk, and each edge of tck marks it. Two
  // equal marks would mean a tck half period without a clk rise. The count
  // wraps at 16, which also leaves out half periods of exactly 16 clk rises.
  logic [          3:0] clk_count = '0;
  logic [          3:0] mark_rise = '0;
  logic [          3:0] mark_fall = 4'd8;
  logic [          3:0] power_up_edges = '0;
  logic                 tck_rst_n;

  // system inputs leave flops of clk, as in the chip
  logic                 rst_n = 1'b0;
  logic                 req_ready = 1'b0;
  logic [NUM_BANKS-1:0] bank_ready = '0;

  always_ff @(posedge clk) begin
    rst_n      <= rst_in;
    req_ready  <= ready_in;
    bank_ready <= bank_in;
  end

  always_ff @(posedge clk) begin
    clk_count <= clk_count + 4'd1;
  end

  always_ff @(posedge tck) begin
    mark_rise <= clk_count;
    if (power_up_edges != 4'hF) begin
      power_up_edges <= power_up_edges + 4'd1;
    end
  end

  always_ff @(negedge tck) begin
    mark_fall <= clk_count;
  end

  always_comb begin
    // power-up with both resets for POWER_UP_EDGES rising edges of tck
    if (power_up_edges < 4'(POWER_UP_EDGES)) begin
      assume (!rst_in && !rst_n && !trst_n);
    end

    // at least one clk rise in every half period of tck (the design has four)
    assume (mark_rise != mark_fall);
  end

  // APB-like register side, never two cycles without ready
  always_comb begin
    if (!req_ready) assume (ready_in);
  end

  // ---------------------------------------------------------------------------
  // Units under proof
  // ---------------------------------------------------------------------------
  cbr_tdr_if tdr ();
  cbr_regbus_if regbus ();

  cbr_reset_sync u_tck_reset_sync (
      .clk   (tck),
      .arst_n(trst_n),
      .rst_n (tck_rst_n)
  );

  cbr_jtag_bridge u_bridge (
      .clk       (clk),
      .rst_n     (rst_n),
      .tck       (tck),
      .tck_rst_n (tck_rst_n),
      .bank_ready(bank_ready),
      .tdr       (tdr),
      .regbus    (regbus)
  );

  logic take;
  logic rsp_valid_q;

  assign tdr.access_update  = access_update;
  assign tdr.access_request = access_request;
  assign regbus.req_ready   = req_ready;
  assign regbus.rsp_valid   = rsp_valid_q;
  assign regbus.rsp_rdata   = rsp_rdata;
  assign regbus.rsp_error   = rsp_error;
  assign regbus.status      = status;

  assign take               = rst_n && regbus.req_valid && req_ready;

  always_ff @(posedge clk) begin
    rsp_valid_q <= rst_n && take;
  end

  // ---------------------------------------------------------------------------
  // Reference bookkeeping
  // ---------------------------------------------------------------------------
  // accept_count numbers the updates that the TCK half took. The newest and
  // the one before it may be carried out, the older one only when a TCK reset
  // left it behind, and each number once and in order. sys_epoch counts
  // system resets. A request is excused from being carried out once a reset
  // or a loading bank meets it (excused_for), or when it comes soon after one.
  localparam int unsigned COUNT_W = 3;

  typedef struct packed {
    logic [REG_ACCESS_W-1:0] data;
    logic [1:0]              epoch;
    logic                    in_reset;
  } accepted_t;

  logic                            accept;
  logic                            finish;
  logic                            outstanding;
  logic                            unclean;
  logic                            take_newest;
  logic                            take_older;
  logic      [        COUNT_W-1:0] take_number;
  accepted_t                       newest = '0;
  accepted_t                       older = '0;
  logic      [        COUNT_W-1:0] accept_count = '0;
  logic      [                3:0] since_at_accept = '0;
  logic      [        COUNT_W-1:0] taken_count = '0;
  logic      [                1:0] sys_epoch = '0;
  logic                            sys_reset_q = 1'b0;
  logic      [                3:0] since_unclean = '0;
  logic      [        COUNT_W-1:0] excused_for = '0;
  logic      [        COUNT_W-1:0] waited_for = '0;
  logic      [                3:0] waited = '0;
  logic      [        COUNT_W-1:0] result_count = '0;
  logic      [BRIDGE_RESULT_W-1:0] result_model = '0;
  logic      [   REG_ACCESS_W-1:0] taken_data;

  assign accept      = u_bridge.u_tck.accept;
  assign finish      = u_bridge.u_sys.finish;
  assign outstanding = accept_count != taken_count;
  assign unclean     = !rst_n || !tck_rst_n || bank_ready != '1;
  assign taken_data  = {regbus.req_write, regbus.req_addr, regbus.req_wdata};
  assign take_newest = taken_data == newest.data;
  assign take_older  = taken_data == older.data;
  assign take_number = take_newest ? accept_count : accept_count - 1'b1;

  always_ff @(negedge tck) begin
    if (accept) begin
      accept_count    <= accept_count + 1'b1;
      older           <= newest;
      newest          <= '{data: access_request, epoch: sys_epoch, in_reset: !rst_n};
      since_at_accept <= since_unclean;
    end
  end

  always_ff @(posedge clk) begin
    sys_reset_q <= !rst_n;
    if (!rst_n && !sys_reset_q) begin
      sys_epoch <= sys_epoch + 2'd1;
    end
    if (unclean) begin
      since_unclean <= '0;
      excused_for   <= accept_count;
    end else if (since_unclean != 4'hF) begin
      since_unclean <= since_unclean + 4'd1;
    end
    if (take) begin
      taken_count <= take_number;
    end
    if (waited_for != accept_count) begin
      waited_for <= accept_count;
      waited     <= '0;
    end else if (outstanding && waited != 4'hF) begin
      waited <= waited + 4'd1;
    end
    if (finish && rst_n) begin
      result_count <= taken_count;
      if (rsp_error) begin
        result_model <= {BRIDGE_REFUSED, 32'd0};
      end else if (regbus.req_write) begin
        result_model <= {BRIDGE_DONE, 32'd0};
      end else begin
        result_model <= {BRIDGE_DONE, rsp_rdata};
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic tck_sees_result;

  assign tck_sees_result = u_bridge.u_tck.arriving && u_bridge.u_tck.issued_q;

  always_ff @(posedge clk) begin
    if (take) begin
      a_take_is_accepted : assert (take_newest || take_older);
      a_take_is_new : assert (take_number != taken_count);
      if (take_newest) begin
        a_take_not_after_reset : assert (!newest.in_reset && newest.epoch == sys_epoch);
      end else begin
        a_older_not_after_reset : assert (!older.in_reset && older.epoch == sys_epoch);
      end
    end
    if (outstanding && waited_for == accept_count && excused_for != accept_count
        && since_at_accept > 4'd8) begin
      a_take_in_time : assert (waited < 4'(TAKE_LIMIT));
    end
  end

  always_ff @(posedge tck) begin
    if (tck_rst_n && tck_sees_result) begin
      if (result_count == accept_count) begin
        a_result_carried : assert (u_bridge.result == result_model);
      end else begin
        a_result_refused : assert (u_bridge.result == {BRIDGE_SYS_RESET, 32'd0});
      end
    end
  end

endmodule
