// =============================================================================
// cbr_reg_scan_chk.sv : hold of register scan results
// =============================================================================

module cbr_reg_scan_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // hold state
    input logic results_held,
    input logic scan_done_event,
    input logic scan_done,

    // scan engine
    input logic                          cmd_valid,
    input logic                          busy,
    input scan_status_e                  status,
    input logic                          weak_sector,
    input logic                          result_patrol,
    input logic         [   PSECT_W-1:0] psect,
    input logic         [SCAN_EDGES-1:0] edge_found,
    input logic         [SCAN_EDGES-1:0] edge_at_nominal,
    input edge_t        [SCAN_EDGES-1:0] edge_position,
    input margin_t      [SCAN_EDGES-1:0] edge_margin,
    input fail_count_t                   nominal_fp,
    input fail_count_t                   nominal_fe,
    input logic         [  SCAN_LOG_W:0] log_count,

    // patrol requests
    input logic patrol_req_valid
);

  // every check starts one cycle after reset
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  a_hold_at_end :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && scan_done_event |=>
                   results_held && scan_done)
  else $error("register scan ended without holding its results");

  a_held_no_command :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && results_held |->
                   !cmd_valid && !busy && !patrol_req_valid)
  else $error("scan command or patrol request while register scan results are held");

  a_held_stable :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && results_held && $past(
      results_held
  ) |-> $stable(
      {
        status,
        weak_sector,
        result_patrol,
        psect,
        edge_found,
        edge_at_nominal,
        edge_position,
        edge_margin,
        nominal_fp,
        nominal_fe,
        log_count
      }
  ))
  else $error("scan results changed while held");

endmodule

bind cbr_reg_scan cbr_reg_scan_chk u_cbr_reg_scan_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .results_held    (results_held),
    .scan_done_event (scan_done_event),
    .scan_done       (scan_done),
    .cmd_valid       (bist.cmd_valid),
    .busy            (bist.busy),
    .status          (bist.status),
    .weak_sector     (bist.weak_sector),
    .result_patrol   (result_patrol),
    .psect           (bist.psect),
    .edge_found      (bist.edge_found),
    .edge_at_nominal (bist.edge_at_nominal),
    .edge_position   (bist.edge_position),
    .edge_margin     (bist.edge_margin),
    .nominal_fp      (bist.nominal_fp),
    .nominal_fe      (bist.nominal_fe),
    .log_count       (bist.log_count),
    .patrol_req_valid(patrol.req_valid)
);
