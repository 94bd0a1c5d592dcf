// =============================================================================
// cbr_hostlog_if.sv : host ECC and settle events to the register block
// =============================================================================

interface cbr_hostlog_if;
  import cbr_pkg::*;

  logic                   corr_event;
  logic [    HADDR_W-1:0] corr_addr;
  logic                   uncorr_event;
  logic [    HADDR_W-1:0] uncorr_addr;
  logic [     SYND_W-1:0] uncorr_syndrome;
  // bits corrected by the last corrected read, S3 of the last uncorrectable
  // BCH pair (0 after an uncorrectable SECDED line)
  logic [CORR_BITS_W-1:0] corr_bits;
  logic [     SYND_W-1:0] uncorr_s3;
  logic [  NUM_BANKS-1:0] access;
  logic                   settle_event;
  logic [    HADDR_W-1:0] settle_addr;

  modport host(
      output corr_event,
      output corr_addr,
      output uncorr_event,
      output uncorr_addr,
      output uncorr_syndrome,
      output access,
      output settle_event,
      output settle_addr,
      output corr_bits,
      output uncorr_s3
  );

  modport regs(
      input corr_event,
      input corr_addr,
      input uncorr_event,
      input uncorr_addr,
      input uncorr_syndrome,
      input access,
      input settle_event,
      input settle_addr,
      input corr_bits,
      input uncorr_s3
  );
endinterface
