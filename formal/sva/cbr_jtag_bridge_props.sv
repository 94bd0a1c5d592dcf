// =============================================================================
// cbr_jtag_bridge_props.sv : bridge crossing proved properties for simulation
// =============================================================================

module cbr_jtag_bridge_props
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic tck_rst_n,

    input logic [NUM_BANKS-1:0] bank_ready,

    input logic                    accept,
    input logic [REG_ACCESS_W-1:0] access_request,
    input logic                    tck_sees_result,

    input logic                       req_valid,
    input logic                       req_ready,
    input logic                       req_write,
    input logic [     REG_WORD_W-1:0] req_addr,
    input logic [               31:0] req_wdata,
    input logic                       rsp_valid,
    input logic [               31:0] rsp_rdata,
    input logic                       rsp_error,
    input logic                       finish,
    input logic [BRIDGE_RESULT_W-1:0] result
);

  localparam int unsigned TAKE_LIMIT = 8;

  // ---------------------------------------------------------------------------
  // Reference bookkeeping
  // ---------------------------------------------------------------------------
  int unsigned                       accept_count;
  int unsigned                       taken_count;
  int unsigned                       result_count;
  int unsigned                       excused_for;
  int unsigned                       waited_for;
  int unsigned                       waited;
  int unsigned                       sys_epoch;
  int unsigned                       since_unclean;
  int unsigned                       since_at_accept;
  logic        [   REG_ACCESS_W-1:0] newest_data;
  logic        [   REG_ACCESS_W-1:0] older_data;
  int unsigned                       newest_epoch;
  int unsigned                       older_epoch;
  logic                              newest_in_reset;
  logic                              older_in_reset;
  logic        [BRIDGE_RESULT_W-1:0] result_model;
  logic                              sys_reset_q;
  logic                              ready_low_q;
  logic                              take;
  logic                              take_newest;
  logic                              take_older;
  logic                              unclean;
  int unsigned                       take_number;

  initial begin
    accept_count  = 0;
    taken_count   = 0;
    result_count  = 0;
    excused_for   = 0;
    waited_for    = 0;
    waited        = 0;
    sys_epoch     = 0;
    since_unclean = 0;
    sys_reset_q   = 1'b0;
    ready_low_q   = 1'b0;
  end

  assign take        = rst_n && req_valid && req_ready;
  // The proof assumes a register side that is never two cycles without ready,
  // so a longer stall excuses the request here.
  assign unclean     = !rst_n || !tck_rst_n || bank_ready != '1 || (ready_low_q && !req_ready);
  assign take_newest = {req_write, req_addr, req_wdata} == newest_data;
  assign take_older  = accept_count > 1 && {req_write, req_addr, req_wdata} == older_data;
  assign take_number = take_newest ? accept_count : accept_count - 1;

  always @(negedge tck) begin
    if (accept) begin
      accept_count    <= accept_count + 1;
      older_data      <= newest_data;
      older_epoch     <= newest_epoch;
      older_in_reset  <= newest_in_reset;
      newest_data     <= access_request;
      newest_epoch    <= sys_epoch;
      newest_in_reset <= !rst_n;
      since_at_accept <= since_unclean;
    end
  end

  always @(posedge clk) begin
    sys_reset_q <= !rst_n;
    ready_low_q <= !req_ready;
    if (!rst_n && !sys_reset_q) sys_epoch <= sys_epoch + 1;
    if (unclean) begin
      since_unclean <= 0;
      excused_for   <= accept_count;
    end else begin
      since_unclean <= since_unclean + 1;
    end
    if (take) taken_count <= take_number;
    if (waited_for != accept_count) begin
      waited_for <= accept_count;
      waited     <= 0;
    end else if (accept_count != taken_count) begin
      waited <= waited + 1;
    end
    if (finish && rst_n) begin
      result_count <= taken_count;
      if (rsp_error) result_model <= {BRIDGE_REFUSED, 32'd0};
      else if (req_write) result_model <= {BRIDGE_DONE, 32'd0};
      else result_model <= {BRIDGE_DONE, rsp_rdata};
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  p_take_is_accepted :
  assert property (@(posedge clk) take |-> take_newest || take_older)
  else $error("bridge take matches no accepted update");

  p_take_is_new :
  assert property (@(posedge clk) take |-> take_number > taken_count)
  else $error("bridge update carried out twice or out of order");

  p_take_not_after_reset :
  assert property (@(posedge clk) take |->
      (take_newest ? !newest_in_reset && newest_epoch == sys_epoch
                   : !older_in_reset && older_epoch == sys_epoch))
  else $error("bridge update carried out after a system reset");

  p_take_in_time :
  assert property (@(posedge clk)
      accept_count != taken_count && waited_for == accept_count && excused_for != accept_count
      && since_at_accept > 8 |-> waited < TAKE_LIMIT)
  else $error("bridge update not carried out in time");

  p_result :
  assert property (@(posedge tck) disable iff (!tck_rst_n)
      tck_sees_result |-> (result_count == accept_count ? result == result_model
                                                         : result == {BRIDGE_SYS_RESET, 32'd0}))
  else $error("bridge result differs from the register response");

endmodule

bind cbr_jtag_bridge cbr_jtag_bridge_props u_jtag_bridge_props (
    .clk            (clk),
    .rst_n          (rst_n),
    .tck            (tck),
    .tck_rst_n      (tck_rst_n),
    .bank_ready     (bank_ready),
    .accept         (u_tck.accept),
    .access_request (tdr.access_request),
    .tck_sees_result(u_tck.arriving && u_tck.issued_q),
    .req_valid      (regbus.req_valid),
    .req_ready      (regbus.req_ready),
    .req_write      (regbus.req_write),
    .req_addr       (regbus.req_addr),
    .req_wdata      (regbus.req_wdata),
    .rsp_valid      (regbus.rsp_valid),
    .rsp_rdata      (regbus.rsp_rdata),
    .rsp_error      (regbus.rsp_error),
    .finish         (u_sys.finish),
    .result         (result)
);
