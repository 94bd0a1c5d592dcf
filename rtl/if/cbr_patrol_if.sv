// =============================================================================
// cbr_patrol_if.sv : patrol scan requests to the scan command slot
// =============================================================================

interface cbr_patrol_if;
  import cbr_pkg::*;

  // request, held until taken or ended
  logic                          req_valid;
  logic                          req_taken;
  logic    [       BANK_W-1:0]   req_bank;
  logic    [      LSECT_W-1:0]   req_lsect;
  vote_e                         req_votes;
  logic                          abort;

  // a register scan is pending or running
  logic                          user_busy;

  // the results of a register scan wait for software
  logic                          results_held;

  // end of a patrol request, whether or not the engine took it
  logic                          done;
  scan_status_e                  status;
  logic                          preempted;
  logic                          weak_sector;
  logic    [   SCAN_EDGES-1:0]   edge_found;
  margin_t [   SCAN_EDGES-1:0]   edge_margin;

  modport patrol(
      output req_valid,
      input req_taken,
      output req_bank,
      output req_lsect,
      output req_votes,
      output abort,
      input user_busy,
      input results_held,
      input done,
      input status,
      input preempted,
      input weak_sector,
      input edge_found,
      input edge_margin
  );

  modport scan(
      input req_valid,
      output req_taken,
      input req_bank,
      input req_lsect,
      input req_votes,
      input abort,
      output user_busy,
      output results_held,
      output done,
      output status,
      output preempted,
      output weak_sector,
      output edge_found,
      output edge_margin
  );
endinterface
