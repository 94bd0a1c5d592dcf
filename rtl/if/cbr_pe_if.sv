// =============================================================================
// cbr_pe_if.sv : program and erase command to one bank's engine
// =============================================================================

interface cbr_pe_if;
  import cbr_pkg::*;

  logic                         cmd_valid;
  logic                         cmd_ready;
  pe_op_e                       cmd_op;
  maddr_t                       cmd_addr;
  line_t                        cmd_data;
  // data of line 2k + 1 of a pair program in BCH mode
  line_t                        cmd_data_hi;
  logic                         cmd_lsect_valid;
  logic       [    LSECT_W-1:0] cmd_lsect;

  logic                         busy;
  logic                         done;
  pe_status_e                   status;
  logic       [PULSE_CNT_W-1:0] pulses;
  // result of a pair program: pulses of line 2k + 1, and cells of the named
  // line and of line 2k + 1 still failing verify at the end of an EXHAUSTED
  // command (section 17.5); 0 otherwise
  logic       [PULSE_CNT_W-1:0] pulses_hi;
  logic       [PULSE_CNT_W-1:0] unverified;
  logic       [PULSE_CNT_W-1:0] unverified_hi;

  modport issuer(
      output cmd_valid,
      input cmd_ready,
      output cmd_op,
      output cmd_addr,
      output cmd_data,
      output cmd_lsect_valid,
      output cmd_lsect,
      input busy,
      input done,
      input status,
      input pulses,
      output cmd_data_hi,
      input pulses_hi,
      input unverified,
      input unverified_hi
  );

  modport engine(
      input cmd_valid,
      output cmd_ready,
      input cmd_op,
      input cmd_addr,
      input cmd_data,
      input cmd_lsect_valid,
      input cmd_lsect,
      output busy,
      output done,
      output status,
      output pulses,
      input cmd_data_hi,
      output pulses_hi,
      output unverified,
      output unverified_hi
  );

  modport mon(
      input cmd_valid,
      input cmd_ready,
      input cmd_op,
      input cmd_addr,
      input cmd_data,
      input cmd_lsect_valid,
      input cmd_lsect,
      input busy,
      input done,
      input status,
      input pulses,
      input cmd_data_hi,
      input pulses_hi,
      input unverified,
      input unverified_hi
  );
endinterface
