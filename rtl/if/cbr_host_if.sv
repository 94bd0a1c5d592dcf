// =============================================================================
// cbr_host_if.sv : host read port to one bank
// =============================================================================

interface cbr_host_if;
  import cbr_pkg::*;

  // bank state, registered in the bank
  logic                     ready;
  logic                     fast_ok;

  // address-phase strobe, taken only while fast_ok is high
  logic                     fast_strobe;
  maddr_t                   fast_addr;

  // held read, accepted in the cycle its strobe issues
  logic                     req_valid;
  logic                     req_ready;
  maddr_t                   req_addr;

  // held read ended by a settle time-out at the nominal code
  logic                     req_error;

  // early flags, then corrected data one cycle later
  logic                     flag_valid;
  logic                     flag_single;
  logic                     flag_double;
  logic   [     SYND_W-1:0] flag_syndrome;
  // bits corrected (1 for a SECDED single, 1 or 2 for a BCH pair) and S3 of
  // an uncorrectable BCH pair (flag_syndrome then holds S1), 0 otherwise
  logic   [CORR_BITS_W-1:0] flag_bits;
  logic   [     SYND_W-1:0] flag_s3;
  logic                     data_valid;
  line_t                    data;

  // line buffer invalidation: program or erase pulse start, CAM swap
  logic                     invalidate;

  modport host(
      input ready,
      input fast_ok,
      output fast_strobe,
      output fast_addr,
      output req_valid,
      input req_ready,
      output req_addr,
      input req_error,
      input flag_valid,
      input flag_single,
      input flag_double,
      input flag_syndrome,
      input data_valid,
      input data,
      input invalidate,
      input flag_bits,
      input flag_s3
  );

  modport bank(
      output ready,
      output fast_ok,
      input fast_strobe,
      input fast_addr,
      input req_valid,
      output req_ready,
      input req_addr,
      output req_error,
      output flag_valid,
      output flag_single,
      output flag_double,
      output flag_syndrome,
      output data_valid,
      output data,
      output invalidate,
      output flag_bits,
      output flag_s3
  );

  modport mon(
      input ready,
      input fast_ok,
      input fast_strobe,
      input fast_addr,
      input req_valid,
      input req_ready,
      input req_addr,
      input req_error,
      input flag_valid,
      input flag_single,
      input flag_double,
      input flag_syndrome,
      input data_valid,
      input data,
      input invalidate,
      input flag_bits,
      input flag_s3
  );
endinterface
