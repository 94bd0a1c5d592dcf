// =============================================================================
// cbr_bank_if.sv : one client's requests to a bank arbiter
// =============================================================================

interface cbr_bank_if;
  import cbr_pkg::*;

  // request, held until accepted
  logic                   req_valid;
  logic                   req_ready;
  bank_op_e               req_op;
  maddr_t                 req_addr;
  ref_t                   req_ref;
  vote_e                  req_votes;
  codeword_t              req_mask;

  // response, in request order
  logic                   rsp_valid;
  bank_rsp_e              rsp_status;
  codeword_t              rsp_raw;
  codeword_t              rsp_voted;
  line_t                  rsp_data;
  logic                   rsp_single;
  logic                   rsp_double;
  logic      [SYND_W-1:0] rsp_syndrome;

  modport client(
      output req_valid,
      input req_ready,
      output req_op,
      output req_addr,
      output req_ref,
      output req_votes,
      output req_mask,
      input rsp_valid,
      input rsp_status,
      input rsp_raw,
      input rsp_voted,
      input rsp_data,
      input rsp_single,
      input rsp_double,
      input rsp_syndrome
  );

  modport arb(
      input req_valid,
      output req_ready,
      input req_op,
      input req_addr,
      input req_ref,
      input req_votes,
      input req_mask,
      output rsp_valid,
      output rsp_status,
      output rsp_raw,
      output rsp_voted,
      output rsp_data,
      output rsp_single,
      output rsp_double,
      output rsp_syndrome
  );

  modport mon(
      input req_valid,
      input req_ready,
      input req_op,
      input req_addr,
      input req_ref,
      input req_votes,
      input req_mask,
      input rsp_valid,
      input rsp_status,
      input rsp_raw,
      input rsp_voted,
      input rsp_data,
      input rsp_single,
      input rsp_double,
      input rsp_syndrome
  );
endinterface
