// =============================================================================
// cbr_trim_reg_if.sv : trim registers and trim unit state
// =============================================================================

interface cbr_trim_reg_if;
  import cbr_pkg::*;

  // Values the registers hold after the current clock edge, so that the
  // effective codes load on the same edge as the register write.
  logic                                  enable_next;
  ref_t                                  nominal_next;
  ref_t                                  pv_offset_next;
  ref_t                                  ev_offset_next;

  // registered settings
  logic        [   TEMP_W-1:0]           hyst;
  logic        [  DWELL_W-1:0]           dwell;
  logic        [  STALE_W-1:0]           stale_limit;

  // table register write in test mode, entry already merged
  logic                                  wr_valid;
  logic        [   BANK_W-1:0]           wr_bank;
  logic        [   BAND_W-1:0]           wr_band;
  trim_entry_t                           wr_entry;

  // write-one-to-clear of the sticky clamp flags
  logic        [NUM_BANKS-1:0]           clamp_clear;

  // trim unit state
  logic        [NUM_BANKS-1:0][BAND_W-1:0] band;
  logic        [NUM_BANKS-1:0]           table_valid;
  logic        [NUM_BANKS-1:0]           table_test;
  logic        [NUM_BANKS-1:0]           table_ok;
  logic        [NUM_BANKS-1:0]           active;
  logic        [NUM_BANKS-1:0]           clamp;
  logic                                  stale;
  logic                                  seen;
  logic        [   TEMP_W-1:0]           sample;
  eff_codes_t  [NUM_BANKS-1:0]           codes;
  trim_table_t [NUM_BANKS-1:0]           table_;

  // interrupt events, one cycle
  logic                                  stale_event;
  logic                                  clamp_event;

  modport regs(
      output enable_next,
      output nominal_next,
      output pv_offset_next,
      output ev_offset_next,
      output hyst,
      output dwell,
      output stale_limit,
      output wr_valid,
      output wr_bank,
      output wr_band,
      output wr_entry,
      output clamp_clear,
      input band,
      input table_valid,
      input table_test,
      input table_ok,
      input active,
      input clamp,
      input stale,
      input seen,
      input sample,
      input codes,
      input table_,
      input stale_event,
      input clamp_event
  );

  modport trim(
      input enable_next,
      input nominal_next,
      input pv_offset_next,
      input ev_offset_next,
      input hyst,
      input dwell,
      input stale_limit,
      input wr_valid,
      input wr_bank,
      input wr_band,
      input wr_entry,
      input clamp_clear,
      output band,
      output table_valid,
      output table_test,
      output table_ok,
      output active,
      output clamp,
      output stale,
      output seen,
      output sample,
      output codes,
      output table_,
      output stale_event,
      output clamp_event
  );
endinterface
