// =============================================================================
// cbr_bist_if.sv : margin scan command, results and step log
// =============================================================================

interface cbr_bist_if;
  import cbr_pkg::*;

  // command
  logic                             cmd_valid;
  logic                             cmd_ready;
  logic            [    BANK_W-1:0] cmd_bank;
  logic            [   PSECT_W-1:0] cmd_sect;
  logic                             cmd_phys;
  vote_e                            cmd_votes;
  logic                             abort;

  // state and results, held until the next scan starts
  logic                             busy;
  logic                             done;
  scan_status_e                     status;
  logic                             weak_sector;
  logic            [   PSECT_W-1:0] psect;
  logic            [   LSECT_W-1:0] lsect;
  logic                             lsect_valid;
  logic            [SCAN_EDGES-1:0] edge_found;
  logic            [SCAN_EDGES-1:0] edge_at_nominal;
  edge_t           [SCAN_EDGES-1:0] edge_position;
  margin_t         [SCAN_EDGES-1:0] edge_margin;
  fail_count_t                      nominal_fp;
  fail_count_t                      nominal_fe;
  logic            [  SCAN_LOG_W:0] log_count;

  // step log read, data one cycle after the index
  logic            [SCAN_LOG_W-1:0] log_index;
  scan_log_entry_t                  log_entry;

  // margin limits from the registers
  margin_t                          limit_program;
  margin_t                          limit_erase;

  modport engine(
      input cmd_valid,
      output cmd_ready,
      input cmd_bank,
      input cmd_sect,
      input cmd_phys,
      input cmd_votes,
      input abort,
      output busy,
      output done,
      output status,
      output weak_sector,
      output psect,
      output lsect,
      output lsect_valid,
      output edge_found,
      output edge_at_nominal,
      output edge_position,
      output edge_margin,
      output nominal_fp,
      output nominal_fe,
      output log_count,
      input log_index,
      output log_entry,
      input limit_program,
      input limit_erase
  );

  modport issuer(
      output cmd_valid,
      input cmd_ready,
      output cmd_bank,
      output cmd_sect,
      output cmd_phys,
      output cmd_votes,
      output abort,
      input busy,
      input done,
      input status,
      input weak_sector,
      input psect,
      input lsect,
      input lsect_valid,
      input edge_found,
      input edge_at_nominal,
      input edge_position,
      input edge_margin,
      input nominal_fp,
      input nominal_fe,
      input log_count,
      output log_index,
      input log_entry,
      output limit_program,
      output limit_erase
  );
endinterface
