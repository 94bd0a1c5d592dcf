// =============================================================================
// cbr_macro_if.sv : flash macro pins of one bank
// =============================================================================

interface cbr_macro_if;
  import cbr_pkg::*;

  logic      rd_strobe;
  maddr_t    addr;
  codeword_t rdata;
  ref_t      ref_code;
  logic      settle_done;
  logic      hv_req;
  logic      hv_mode;
  logic      hv_ready;
  logic      prog_en;
  codeword_t prog_mask;
  logic      erase_en;

  modport seq(
      output rd_strobe,
      output addr,
      input rdata,
      output ref_code,
      input settle_done,
      output hv_req,
      output hv_mode,
      input hv_ready,
      output prog_en,
      output prog_mask,
      output erase_en
  );

  modport macro(
      input rd_strobe,
      input addr,
      output rdata,
      input ref_code,
      output settle_done,
      input hv_req,
      input hv_mode,
      output hv_ready,
      input prog_en,
      input prog_mask,
      input erase_en
  );

  modport mon(
      input rd_strobe,
      input addr,
      input rdata,
      input ref_code,
      input settle_done,
      input hv_req,
      input hv_mode,
      input hv_ready,
      input prog_en,
      input prog_mask,
      input erase_en
  );
endinterface
