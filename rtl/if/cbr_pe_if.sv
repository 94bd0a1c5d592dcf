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
  logic                         cmd_lsect_valid;
  logic       [    LSECT_W-1:0] cmd_lsect;

  logic                         busy;
  logic                         done;
  pe_status_e                   status;
  logic       [PULSE_CNT_W-1:0] pulses;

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
      input pulses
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
      output pulses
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
      input pulses
  );
endinterface
