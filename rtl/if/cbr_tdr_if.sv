// =============================================================================
// cbr_tdr_if.sv : TAP data registers served by the bridge
// =============================================================================

interface cbr_tdr_if;
  import cbr_pkg::*;

  // REG_ACCESS update, taken on the falling edge of tck
  logic                     access_update;
  logic [ REG_ACCESS_W-1:0] access_request;

  // capture values
  logic [ REG_ACCESS_W-1:0] access_result;
  logic [JTAG_STATUS_W-1:0] status_word;

  modport tap(output access_update, output access_request, input access_result, input status_word);

  modport bridge(
      input access_update,
      input access_request,
      output access_result,
      output status_word
  );
endinterface
