// =============================================================================
// trim_boot_extreme.sv : power-on hot and cold with a full log
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int SPARE_SECTOR = 9;

  function automatic table_t stored_table();
    table_t      table_value;
    int          bounds[7] = '{20, 50, 80, 120, 150, 170, 190};
    int          reads [8] = '{12, 8, 4, 0, -4, -7, -10, -12};
    for (int index = 0; index < BAND_COUNT; index++) begin
      table_value[index].bound = index < 7 ? bounds[index] : 0;
      table_value[index].read  = reads[index];
      table_value[index].pv    = reads[index];
      table_value[index].ev    = index == 0 ? 15 : reads[index];
    end
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // Bank 0 has all 64 slots written and bank 1 all but the last. Both map
  // logical sector 9 to spare 1 in the newest record.
  initial begin
    logic [       9:0] entries    [SPARES];
    logic [      31:0] value;
    logic [DATA_W-1:0] spare_data [NUM_BANKS];
    int                temperatures[2] = '{0, 200};
    int                filled      [NUM_BANKS] = '{64, 63};
    int                corrected;
    int                uncorrectable;

    cbr_tb.begin_test("trim_boot_extreme");
    cbr_tb.temperature_model(-0.25, -0.2, 100.0);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[1] = {2'd1, 8'(SPARE_SECTOR)};
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 3, stored_table());
      cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, filled[bank], 1, entries);
      cbr_tb.preload_sector_random(bank, PSECT_SPARE_BASE + 1, 32'h5100 + bank);
      cbr_tb.host_sector[bank] = PSECT_SPARE_BASE + 1;
    end

    foreach (temperatures[step]) begin
      cbr_tb.trim_power_on(temperatures[step]);
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cbr_tb.check(cbr_tb.trim_model.applied(bank), $sformatf(
                     "model: bank %0d trimmed at %0d", bank, temperatures[step]));
        cbr_tb.check(cbr_tb.ref_model.boot_slot[bank] == filled[bank] - 1
                     && !cbr_tb.ref_model.boot_rewrite[bank], $sformatf(
                     "model: bank %0d chooses slot %0d without a rewrite", bank, filled[bank] - 1));
        cbr_tb.check_eq(cbr_tb.ref_model.spare_table[bank][1], entries[1], "model: spare 1 mapped");
        cbr_tb.check_log_state(bank, INFO_SECTOR_0, filled[bank], filled[bank], 1'b0, entries,
                               $sformatf("boot at %0d", temperatures[step]));
        cbr_tb.host_sweep(bank, SPARE_SECTOR, 0, 64, corrected, uncorrectable, $sformatf(
                          "remapped reads at %0d", temperatures[step]));
        cbr_tb.check_eq(corrected + uncorrectable, 0, "model: remapped reads clean");
      end
      cbr_tb.trim_read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, "IRQ_RAW");
      cbr_tb.check_eq(value[cbr_regs_pkg::IRQ_RAW_RECORD_ERROR_LSB], 1'b0, "no record error");
      cbr_tb.trim_check_status($sformatf("boot at %0d", temperatures[step]));
      cbr_tb.trim_check_eff($sformatf("boot at %0d", temperatures[step]));
    end

    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal");
    cbr_tb.finish();
  end

endmodule
