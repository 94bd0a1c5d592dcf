// =============================================================================
// cbr_patrol.sv : idle-time patrol scan scheduler
// =============================================================================

module cbr_patrol
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W = 12
) (
    input logic clk,
    input logic rst_n,

    // register access, write committed in the request cycle
    input  logic              acc_valid,
    input  logic              acc_write,
    input  logic [ADDR_W-1:2] acc_addr,
    input  logic [      31:0] acc_wdata,
    input  logic [       3:0] acc_strb,
    output logic              acc_hit,
    output logic [      31:0] acc_rdata,
    output logic              acc_error,

    // bank state
    input logic [NUM_BANKS-1:0] host_access,
    input logic [NUM_BANKS-1:0] bank_ready,

    // sectors to skip
    input logic [NUM_BANKS-1:0]              cand_valid,
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect,
    input logic [NUM_BANKS-1:0]              repair_hold,
    input logic [  LSECT_W-1:0]              repair_hold_lsect,

    // scan requests
    cbr_patrol_if.patrol scan,

    // state and events
    output logic active,
    output logic round_done_event
);

  assign acc_hit          = 1'b0;
  assign acc_rdata        = '0;
  assign acc_error        = 1'b0;
  assign scan.req_valid   = 1'b0;
  assign scan.req_bank    = '0;
  assign scan.req_lsect   = '0;
  assign scan.req_votes   = VOTE_1;
  assign scan.abort       = 1'b0;
  assign active           = 1'b0;
  assign round_done_event = 1'b0;

endmodule
