// =============================================================================
// cbr_repair_if.sv : relocation command, state and command hold
// =============================================================================

interface cbr_repair_if;
  import cbr_pkg::*;

  // command
  logic                                        cmd_valid;
  logic                                        cmd_ready;
  logic           [   BANK_W-1:0]              cmd_bank;
  logic           [  LSECT_W-1:0]              cmd_lsect;
  repair_mode_e                                cmd_mode;
  logic           [   LINE_W-1:0]              cmd_line;
  line_t                                       cmd_data;
  // patch data of line 2k + 1 in BCH mode, cmd_data then holds line 2k
  line_t                                       cmd_data_hi;
  logic                                        cmd_queued;
  logic           [  PSECT_W-1:0]              cmd_psect;

  // candidates of each bank, which a refresh never replaces
  logic           [NUM_BANKS-1:0]              cand_valid;
  logic           [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect;

  // state and result, held until the next command
  logic                                        busy;
  logic                                        done;
  repair_status_e                              status;
  logic           [  SPARE_W-1:0]              spare;
  logic           [    SPARE_W:0]              retired;
  logic           [   LINE_W-1:0]              fail_line;
  logic           [  LSECT_W-1:0]              result_lsect;
  logic           [  PSECT_W-1:0]              result_source;

  // user commands to the relocated sector wait while this is high
  logic           [NUM_BANKS-1:0]              hold;
  logic           [  LSECT_W-1:0]              hold_lsect;

  modport engine(
      input cmd_valid,
      output cmd_ready,
      input cmd_bank,
      input cmd_lsect,
      input cmd_mode,
      input cmd_line,
      input cmd_data,
      input cmd_queued,
      input cmd_psect,
      input cand_valid,
      input cand_lsect,
      output busy,
      output done,
      output status,
      output spare,
      output retired,
      output fail_line,
      output result_lsect,
      output result_source,
      output hold,
      output hold_lsect,
      input cmd_data_hi
  );

  modport issuer(
      output cmd_valid,
      input cmd_ready,
      output cmd_bank,
      output cmd_lsect,
      output cmd_mode,
      output cmd_line,
      output cmd_data,
      output cmd_queued,
      output cmd_psect,
      output cand_valid,
      output cand_lsect,
      input busy,
      input done,
      input status,
      input spare,
      input retired,
      input fail_line,
      input result_lsect,
      input result_source,
      input hold,
      input hold_lsect,
      output cmd_data_hi
  );
endinterface
