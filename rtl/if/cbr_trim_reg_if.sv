// =============================================================================
// cbr_trim_reg_if.sv : trim registers and trim unit state
// =============================================================================

interface cbr_trim_reg_if #(
    parameter int unsigned MASTERS = 2
);
  import cbr_pkg::*;

  // registered code settings
  logic                                    enable;
  ref_t                                    nominal_ref;
  ref_t                                    pv_offset;
  ref_t                                    ev_offset;

  // writes of this cycle, per master, a store counting only with its select
  logic        [  MASTERS-1:0][      31:0] wdata;
  logic        [  MASTERS-1:0][       3:0] wstrb;
  logic        [  MASTERS-1:0]             write_select;
  logic        [  MASTERS-1:0]             enable_store;
  logic        [  MASTERS-1:0]             nominal_store;
  logic        [  MASTERS-1:0]             pv_offset_store;
  logic        [  MASTERS-1:0]             ev_offset_store;
  logic        [  MASTERS-1:0]             table_store;
  /* verilator lint_off UNUSEDSIGNAL */
  logic        [  MASTERS-1:0]             enable_write;  // write terms, for the checkers
  logic        [  MASTERS-1:0]             nominal_write;
  logic        [  MASTERS-1:0]             pv_offset_write;
  logic        [  MASTERS-1:0]             ev_offset_write;
  logic        [  MASTERS-1:0]             table_write;
  /* verilator lint_on UNUSEDSIGNAL */
  logic        [  MASTERS-1:0][BANK_W-1:0] table_bank;
  logic        [  MASTERS-1:0][BAND_W-1:0] table_band;

  // registered settings
  logic        [   TEMP_W-1:0]             hyst;
  logic        [  DWELL_W-1:0]             dwell;
  logic        [  STALE_W-1:0]             stale_limit;

  // entry of each master's table write, already merged
  trim_entry_t [  MASTERS-1:0]             wr_entry;

  // write-one-to-clear of the sticky clamp flags
  logic        [NUM_BANKS-1:0]             clamp_clear;

  // trim unit state
  logic        [NUM_BANKS-1:0][BAND_W-1:0] band;
  logic        [NUM_BANKS-1:0]             table_valid;
  logic        [NUM_BANKS-1:0]             table_test;
  logic        [NUM_BANKS-1:0]             table_ok;
  logic        [NUM_BANKS-1:0]             active;
  logic        [NUM_BANKS-1:0]             clamp;
  logic                                    stale;
  logic                                    seen;
  logic        [   TEMP_W-1:0]             sample;
  eff_codes_t  [NUM_BANKS-1:0]             codes;
  logic        [NUM_BANKS-1:0]             code_pending;
  trim_table_t [NUM_BANKS-1:0]             table_;

  // interrupt events, one cycle
  logic                                    stale_event;
  logic                                    clamp_event;

  modport regs(
      output write_select,
      output enable_store,
      output nominal_store,
      output pv_offset_store,
      output ev_offset_store,
      output table_store,
      output enable,
      output nominal_ref,
      output pv_offset,
      output ev_offset,
      output wdata,
      output wstrb,
      output enable_write,
      output nominal_write,
      output pv_offset_write,
      output ev_offset_write,
      output table_write,
      output table_bank,
      output table_band,
      output hyst,
      output dwell,
      output stale_limit,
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
      input code_pending,
      input table_,
      input stale_event,
      input clamp_event
  );

  modport trim(
      input write_select,
      input enable_store,
      input nominal_store,
      input pv_offset_store,
      input ev_offset_store,
      input table_store,
      input enable,
      input nominal_ref,
      input pv_offset,
      input ev_offset,
      input wdata,
      input wstrb,
      input enable_write,
      input nominal_write,
      input pv_offset_write,
      input ev_offset_write,
      input table_write,
      input table_bank,
      input table_band,
      input hyst,
      input dwell,
      input stale_limit,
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
      output code_pending,
      output table_,
      output stale_event,
      output clamp_event
  );
endinterface
