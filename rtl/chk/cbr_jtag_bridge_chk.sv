// =============================================================================
// cbr_jtag_bridge_chk.sv : register bridge crossing assertions and bind
// =============================================================================

module cbr_jtag_bridge_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic tck,
    input logic tck_rst_n,

    input logic [NUM_BANKS-1:0] bank_ready,

    // TCK half
    input logic                    access_update,
    input logic [REG_ACCESS_W-1:0] access_request,
    input logic                    accept,
    input logic                    tck_idle,
    input logic                    arriving,

    // crossing
    input logic                       req_toggle,
    input logic [   REG_ACCESS_W-1:0] req_data,
    input logic                       ack_toggle,
    input logic [BRIDGE_RESULT_W-1:0] result,
    input logic                       snap_ack_toggle,
    input logic [         SNAP_W-1:0] snap_word,

    // system half
    input logic                  sys_pending,
    input logic                  sys_hold,
    input logic                  req_valid,
    input logic                  req_ready,
    input logic                  req_write,
    input logic [REG_WORD_W-1:0] req_addr,
    input logic [          31:0] req_wdata,
    input logic                  rsp_valid
);

  // ---------------------------------------------------------------------------
  // Request bookkeeping across the domains
  // ---------------------------------------------------------------------------
  // Each accepted update gets a number. A take carries the data of the newest
  // update or of the one before, which a TCK reset may leave running, and
  // uses each number once and in order.
  int unsigned                    accept_count;
  int unsigned                    taken_number;
  logic        [REG_ACCESS_W-1:0] newest_data;
  logic        [REG_ACCESS_W-1:0] older_data;
  logic        [REG_ACCESS_W-1:0] taken_data;
  logic                           take;
  logic                           take_newest;
  logic                           take_older;
  int unsigned                    take_number;

  initial begin
    accept_count = 0;
    taken_number = 0;
  end

  always @(negedge tck) begin
    if (accept) begin
      accept_count <= accept_count + 1;
      newest_data  <= access_request;
      older_data   <= newest_data;
    end
  end

  assign take        = rst_n && req_valid && req_ready;
  assign taken_data  = {req_write, req_addr, req_wdata};
  assign take_newest = taken_data == newest_data;
  assign take_older  = accept_count > 1 && taken_data == older_data;
  assign take_number = take_newest ? accept_count : accept_count - 1;

  always @(posedge clk) begin
    if (take) begin
      taken_number <= take_number;
    end
  end

  // ---------------------------------------------------------------------------
  // Request assertions
  // ---------------------------------------------------------------------------
  a_take_data :
  assert property (@(posedge clk) take |-> take_newest || take_older)
  else $error("bridge request data differs from the last two updates");

  a_take_is_new :
  assert property (@(posedge clk) take |-> take_number > taken_number)
  else $error("bridge request taken twice or without an update");

  a_start_not_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) $rose(
      req_valid
  ) |-> $past(
      rst_n && !sys_hold && (&bank_ready)
  ))
  else $error("bridge request started in reset or while a bank loads");

  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> req_valid && $stable(
      {req_write, req_addr, req_wdata}
  ));

  a_response_after_take :
  assert property (@(posedge clk) disable iff (!rst_n) take |=> rsp_valid);

  // The toggle holds its start value until the first TCK reset, so the
  // check waits for one. A random start state would otherwise fail it.
  bit tck_reset_seen;

  initial tck_reset_seen = 1'b0;

  always @(negedge tck) begin
    if (!tck_rst_n) begin
      tck_reset_seen <= 1'b1;
    end
  end

  // a change without an update is the clear of a TCK reset
  a_one_update_one_toggle :
  assert property (@(negedge tck) disable iff (!tck_rst_n || !tck_reset_seen) !$isunknown(
      $past(req_toggle)
  ) && $changed(
      req_toggle
  ) |-> $past(
      accept
  ) || !req_toggle);

  a_update_ignored_in_flight :
  assert property (@(negedge tck) disable iff (!tck_rst_n) access_update && !tck_idle |=> $stable(
      req_toggle
  ));

  // ---------------------------------------------------------------------------
  // Crossing stability
  // ---------------------------------------------------------------------------
  a_data_stable_tck :
  assert property (@(negedge tck) !tck_idle |=> $stable(req_data))
  else $error("request data moved before the acknowledge");

  a_data_stable_sys :
  assert property (@(posedge clk) sys_pending |=> $stable(req_data))
  else $error("request data moved while the system half reads it");

  // $past is meaningful from the second edge on
  logic armed_q;

  initial armed_q = 1'b0;

  always @(posedge clk) armed_q <= 1'b1;

  a_result_with_ack :
  assert property (@(posedge clk) armed_q && !$isunknown(
      $past(result)
  ) && $changed(
      result
  ) |-> $changed(
      ack_toggle
  ))
  else $error("bridge result moved without an acknowledge");

  a_result_stable_at_read :
  assert property (@(posedge tck) disable iff (!tck_rst_n) arriving |-> $stable(result));

  a_snapshot_with_ack :
  assert property (@(posedge clk) armed_q && !$isunknown(
      $past(snap_word)
  ) && $changed(
      snap_word
  ) |-> $changed(
      snap_ack_toggle
  ))
  else $error("STATUS snapshot moved without its toggle");

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_ignored_update :
  cover property (@(negedge tck) disable iff (!tck_rst_n) access_update && !tck_idle);
  c_refused_in_hold :
  cover property (@(posedge clk) sys_hold && sys_pending);
  c_take_stalled :
  cover property (@(posedge clk) disable iff (!rst_n) req_valid && !req_ready);

endmodule

bind cbr_jtag_bridge cbr_jtag_bridge_chk u_jtag_bridge_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .tck            (tck),
    .tck_rst_n      (tck_rst_n),
    .bank_ready     (bank_ready),
    .access_update  (tdr.access_update),
    .access_request (tdr.access_request),
    .accept         (u_tck.accept),
    .tck_idle       (u_tck.idle),
    .arriving       (u_tck.arriving),
    .req_toggle     (req_toggle),
    .req_data       (req_data),
    .ack_toggle     (ack_toggle),
    .result         (result),
    .snap_ack_toggle(snap_ack_toggle),
    .snap_word      (snap_word),
    .sys_pending    (u_sys.arrived),
    .sys_hold       (u_sys.hold),
    .req_valid      (regbus.req_valid),
    .req_ready      (regbus.req_ready),
    .req_write      (regbus.req_write),
    .req_addr       (regbus.req_addr),
    .req_wdata      (regbus.req_wdata),
    .rsp_valid      (regbus.rsp_valid)
);
