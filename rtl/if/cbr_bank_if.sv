// =============================================================================
// cbr_bank_if.sv : one client's requests to a bank arbiter
// =============================================================================

interface cbr_bank_if;
  import cbr_pkg::*;

  // request, held until accepted
  logic                        req_valid;
  logic                        req_ready;
  bank_op_e                    req_op;
  maddr_t                      req_addr;
  ref_t                        req_ref;
  vote_e                       req_votes;
  codeword_t                   req_mask;
  // read of the BCH pair at req_addr (line 2k) and line 2k + 1 as one unit
  logic                        req_pair;

  // response, in request order
  logic                        rsp_valid;
  bank_rsp_e                   rsp_status;
  codeword_t                   rsp_raw;
  codeword_t                   rsp_voted;
  line_t                       rsp_data;
  logic                        rsp_single;
  logic                        rsp_double;
  logic      [     SYND_W-1:0] rsp_syndrome;
  // Corrected codeword in stored form of a single line or of line 2k of a
  // pair, and of line 2k + 1 of a pair. On a pair response rsp_voted,
  // rsp_data and rsp_code are line 2k, rsp_single is high for 1 or 2
  // corrected bits, rsp_double for an uncorrectable pair, rsp_syndrome is
  // S1 and rsp_s3 is S3 (section 17.2).
  codeword_t                   rsp_code;
  codeword_t                   rsp_voted_hi;
  line_t                       rsp_data_hi;
  codeword_t                   rsp_code_hi;
  logic      [CORR_BITS_W-1:0] rsp_bits;
  logic      [     SYND_W-1:0] rsp_s3;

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
      input rsp_syndrome,
      output req_pair,
      input rsp_code,
      input rsp_voted_hi,
      input rsp_data_hi,
      input rsp_code_hi,
      input rsp_bits,
      input rsp_s3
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
      output rsp_syndrome,
      input req_pair,
      output rsp_code,
      output rsp_voted_hi,
      output rsp_data_hi,
      output rsp_code_hi,
      output rsp_bits,
      output rsp_s3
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
      input rsp_syndrome,
      input req_pair,
      input rsp_code,
      input rsp_voted_hi,
      input rsp_data_hi,
      input rsp_code_hi,
      input rsp_bits,
      input rsp_s3
  );
endinterface
