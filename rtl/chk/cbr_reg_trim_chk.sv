// =============================================================================
// cbr_reg_trim_chk.sv : trim register write and refusal assertions
// =============================================================================

module cbr_reg_trim_chk
  import cbr_pkg::*;
#(
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // register access
    input logic acc_valid,
    input logic acc_write,
    input logic acc_error,
    input logic test_mode,

    // settings
    input logic                     enable,
    input logic                     enable_next,
    input logic [MASTERS-1:0]       enable_write,
    input logic [MASTERS-1:0][31:0] wdata,
    input logic [MASTERS-1:0][ 3:0] wstrb,
    input logic [ TEMP_W-1:0]       hyst,
    input logic [DWELL_W-1:0]       dwell,
    input logic [STALE_W-1:0]       stale_limit,

    // writes towards the trim unit
    input logic                                    wr_valid,
    input logic        [   BANK_W-1:0]             wr_bank,
    input logic        [   BAND_W-1:0]             wr_band,
    input logic        [  MASTERS-1:0]             table_write_master,
    input logic        [  MASTERS-1:0][BANK_W-1:0] table_bank_master,
    input logic        [  MASTERS-1:0][BAND_W-1:0] table_band_master,
    input trim_entry_t                             wr_entry,
    input trim_entry_t [  MASTERS-1:0]             wr_entry_master,
    input logic        [NUM_BANKS-1:0]             clamp_clear,

    // stores and access selects towards the trim unit
    input logic [MASTERS-1:0] write_select,
    input logic [MASTERS-1:0] enable_store,
    input logic [MASTERS-1:0] nominal_store,
    input logic [MASTERS-1:0] pv_offset_store,
    input logic [MASTERS-1:0] ev_offset_store,
    input logic [MASTERS-1:0] table_store,
    input logic [MASTERS-1:0] nominal_write,
    input logic [MASTERS-1:0] pv_offset_write,
    input logic [MASTERS-1:0] ev_offset_write
);

  // every check starts one cycle after reset
  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  // ---------------------------------------------------------------------------
  // Table writes
  // ---------------------------------------------------------------------------
  a_table_write_test_mode :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> test_mode)
  else $error("trim table written outside test mode");

  a_table_write_accepted :
  assert property (@(posedge clk) disable iff (!rst_n) wr_valid |-> acc_valid && acc_write &&
                   !acc_error)
  else $error("trim table write without an accepted register write");

  // Each master's table write select and address must give the write of
  // the port.
  a_table_write_masters :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      table_write_master
  ) && wr_valid == |table_write_master &&
      (!wr_valid ||
       (table_write_master[0] ? {table_bank_master[0], table_band_master[0]} :
        {table_bank_master[MASTERS-1], table_band_master[MASTERS-1]}) == {wr_bank, wr_band}))
  else $error("table write selects of the masters differ from the table write");

  a_table_entry_masters :
  assert property (@(posedge clk) disable iff (!rst_n)
      wr_valid |-> wr_entry == wr_entry_master[table_write_master[0] ? 0 : MASTERS-1])
  else $error("merged table entry of the writing master differs from the port's");

  // ---------------------------------------------------------------------------
  // Refused writes
  // ---------------------------------------------------------------------------
  a_refused_no_table :
  assert property (@(posedge clk) disable iff (!rst_n) acc_error |-> !wr_valid && clamp_clear == '0)
  else $error("refused access reached the trim unit");

  a_refused_no_setting :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q && acc_error |=> $stable(
      {enable, hyst, dwell, stale_limit}
  ))
  else $error("refused access changed a trim setting");

  a_refused_no_enable :
  assert property (@(posedge clk) disable iff (!rst_n) acc_error |-> enable_next == enable)
  else $error("refused access changed the trim enable");

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  a_enable_next :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |-> enable == $past(enable_next))
  else $error("trim enable differs from the next value published a cycle before");

  // The trim unit merges the TRIM_CTRL write of each master itself and must
  // see the value the register takes.
  logic enable_seen;

  always_comb begin
    enable_seen = enable;
    for (int master = 0; master < MASTERS; master++) begin
      if (enable_write[master] && wstrb[master][0]) enable_seen = wdata[master][0];
    end
  end

  a_enable_write :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      enable_write
  ) && enable_next == enable_seen)
  else $error("TRIM_CTRL write selects and data differ from the next trim enable");

  // ---------------------------------------------------------------------------
  // Stores and selects
  // ---------------------------------------------------------------------------
  // The code register stores are decoded again here, beside the write terms
  // of the configuration block, and must match them.
  a_write_select :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(write_select))
  else $error("both masters selected for a write");

  a_store_terms :
  assert property (@(posedge clk) disable iff (!rst_n)
      enable_write == (write_select & enable_store) &&
      table_write_master == (write_select & table_store) &&
      nominal_write == (write_select & nominal_store) &&
      pv_offset_write == (write_select & pv_offset_store) &&
      ev_offset_write == (write_select & ev_offset_store))
  else $error("trim store and select differ from the write terms of the registers");

  a_minimums :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n_q |->
                   dwell >= TRIM_DWELL_MIN && stale_limit >= TRIM_STALE_MIN)
  else $error("TRIM_DWELL or TRIM_STALE below its minimum");

endmodule

bind cbr_reg_trim cbr_reg_trim_chk #(
    .MASTERS(MASTERS)
) u_reg_trim_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .acc_valid         (acc_valid),
    .acc_write         (acc_write),
    .acc_error         (acc_error),
    .test_mode         (test_mode),
    .enable            (enable),
    .enable_next       (enable_next),
    .enable_write      (trim.enable_write),
    .wdata             (trim.wdata),
    .wstrb             (trim.wstrb),
    .hyst              (hyst),
    .dwell             (dwell),
    .stale_limit       (stale_limit),
    .wr_valid          (table_write),
    .wr_bank           (table_bank),
    .wr_band           (table_band),
    .table_write_master(trim.table_write),
    .table_bank_master (trim.table_bank),
    .table_band_master (trim.table_band),
    .wr_entry          (entry_next),
    .wr_entry_master   (trim.wr_entry),
    .clamp_clear       (trim.clamp_clear),
    .write_select      (trim.write_select),
    .enable_store      (trim.enable_store),
    .nominal_store     (trim.nominal_store),
    .pv_offset_store   (trim.pv_offset_store),
    .ev_offset_store   (trim.ev_offset_store),
    .table_store       (trim.table_store),
    .nominal_write     (trim.nominal_write),
    .pv_offset_write   (trim.pv_offset_write),
    .ev_offset_write   (trim.ev_offset_write)
);
