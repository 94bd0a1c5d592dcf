// =============================================================================
// cbr_regbus_if.sv : second register master from the bridge
// =============================================================================

interface cbr_regbus_if;
  import cbr_pkg::*;

  // request, held until taken, full-word writes
  logic                     req_valid;
  logic                     req_ready;
  logic                     req_write;
  logic [ REG_WORD_W-1:0]   req_addr;
  logic [           31:0]   req_wdata;

  // response, one cycle after the take
  logic                     rsp_valid;
  logic [           31:0]   rsp_rdata;
  logic                     rsp_error;

  // live state for the STATUS data register
  logic [JTAG_STATUS_W-1:0] status;

  modport master(
      output req_valid,
      input req_ready,
      output req_write,
      output req_addr,
      output req_wdata,
      input rsp_valid,
      input rsp_rdata,
      input rsp_error,
      input status
  );

  modport regs(
      input req_valid,
      output req_ready,
      input req_write,
      input req_addr,
      input req_wdata,
      output rsp_valid,
      output rsp_rdata,
      output rsp_error,
      output status
  );
endinterface
