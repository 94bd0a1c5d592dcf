// =============================================================================
// cbr_rec_if.sv : record writes and log state of one bank's record store
// =============================================================================

interface cbr_rec_if;
  import cbr_pkg::*;

  // record write request, one at a time
  logic                     cmd_valid;
  logic                     cmd_ready;
  spare_table_t             cmd_table;
  logic                     cmd_store;
  logic                     done;
  logic                     committed;
  logic                     error;

  // state
  logic                     ready;
  logic                     busy;
  spare_table_t             table_;
  logic         [SEQ_W-1:0] seq;
  logic         [ SLOT_W:0] next_slot;
  logic                     boot_rewrite;
  logic                     rec_error;
  logic                     active;

  // Read code of the bank (section 17.3): the mode in use, taken by the boot
  // load, and REC_MODE.STORE, the mode of every later record, which the boot
  // load sets to the mode in use and a test-mode write changes.
  ecc_mode_e                mode_use;
  ecc_mode_e                mode_store;
  logic                     mode_wr_valid;
  ecc_mode_e                mode_wr_data;

  modport store(
      input cmd_valid,
      output cmd_ready,
      input cmd_table,
      input cmd_store,
      output done,
      output committed,
      output error,
      output ready,
      output busy,
      output table_,
      output seq,
      output next_slot,
      output boot_rewrite,
      output rec_error,
      output active,
      output mode_use,
      output mode_store,
      input mode_wr_valid,
      input mode_wr_data
  );

  modport issuer(
      output cmd_valid,
      input cmd_ready,
      output cmd_table,
      output cmd_store,
      input done,
      input committed,
      input error,
      input ready,
      input busy,
      input table_,
      input seq,
      input next_slot,
      input boot_rewrite,
      input rec_error,
      input active,
      input mode_use,
      input mode_store,
      output mode_wr_valid,
      output mode_wr_data
  );
endinterface
