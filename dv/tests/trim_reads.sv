// =============================================================================
// trim_reads.sv : host reads hot and cold, untrimmed and trimmed
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int HOT = 200;
  localparam int COLD = 0;
  localparam int SECTOR = 10;
  localparam int LINES_READ = 512;

  // Bands by the sensor code: 0 up to 20, 7 above 190. The read trims
  // follow the temperature term of the macro model set below.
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
  // Model counts of erroneous lines at a code
  // ---------------------------------------------------------------------------
  function automatic int lines_in_error(input int bank, input int code);
    cbr_ref_pkg::decode_t line;
    int                   count;
    count = 0;
    for (int index = 0; index < LINES_READ; index++) begin
      line = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(bank, SECTOR, index, code));
      if (line.single || line.double_error) count++;
    end
    return count;
  endfunction

  task automatic sweep_banks(input string tag, output int events);
    int corrected;
    int uncorrectable;
    events = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.host_sweep(bank, SECTOR, 0, LINES_READ, corrected, uncorrectable, tag);
      cbr_tb.note($sformatf("%s bank %0d: %0d corrected, %0d uncorrectable lines", tag, bank,
                            corrected, uncorrectable));
      events += corrected + uncorrectable;
    end
    cbr_tb.check_ecc_log(tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    table_t     table_value;
    codes_t     codes;
    int         temperatures[2] = '{HOT, COLD};
    int         events;
    int         band;

    cbr_tb.begin_test("trim_reads");
    cbr_tb.temperature_model(-0.25, -0.2, 100.0);

    // Weak tails off: a tail cell reads wrong at any code and would hide
    // whether the trimmed reads are clean.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    table_value = stored_table();
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, SECTOR, 32'h7000 + bank);
      cbr_tb.preload_log_record(bank, INFO_SECTOR_0, 0, 1, entries);
      cbr_tb.host_sector[bank] = SECTOR;
    end

    foreach (temperatures[step]) begin
      // Untrimmed: no trim area
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
          cbr_tb.u_flash.preload_line(bank, INFO_SECTOR_0, line, {CODE_W{1'b1}});
        end
      end
      cbr_tb.trim_power_on(temperatures[step]);
      cbr_tb.check(cbr_tb.trim_model.seen && !cbr_tb.trim_model.applied(0),
                   "model: sample seen, no table");
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cbr_tb.check(lines_in_error(bank, 128) > 0, $sformatf(
                     "model: code %0d moves cells of bank %0d past nominal", temperatures[step],
                     bank));
      end
      cbr_tb.trim_check_status($sformatf("untrimmed at %0d", temperatures[step]));
      cbr_tb.trim_check_eff($sformatf("untrimmed at %0d", temperatures[step]));
      sweep_banks($sformatf("untrimmed at %0d", temperatures[step]), events);
      cbr_tb.check(events > 0, $sformatf("ECC events on untrimmed reads at %0d",
                                         temperatures[step]));

      // Trimmed: the stored table in the trim area of sector 264
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 1, table_value);
      end
      cbr_tb.trim_power_on(temperatures[step]);
      band = temperatures[step] == HOT ? 7 : 0;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        cbr_tb.check(cbr_tb.trim_model.applied(bank) && cbr_tb.trim_model.band[bank] == band,
                     $sformatf("model: bank %0d trimmed in band %0d", bank, band));
        codes = cbr_tb.trim_model.effective(bank);
        cbr_tb.check_eq(codes.nominal, 128 + table_value[band].read, "model: trimmed nominal");
        cbr_tb.check_eq(lines_in_error(bank, codes.nominal), 0, $sformatf(
                        "model: bank %0d clean at the trimmed nominal %0d", bank, codes.nominal));
      end
      cbr_tb.trim_check_status($sformatf("trimmed at %0d", temperatures[step]));
      cbr_tb.trim_check_eff($sformatf("trimmed at %0d", temperatures[step]));
      cbr_tb.trim_check_table(0, "stored table");
      sweep_banks($sformatf("trimmed at %0d", temperatures[step]), events);
      cbr_tb.check_eq(events, 0, $sformatf("no ECC event on trimmed reads at %0d",
                                           temperatures[step]));
    end

    cbr_tb.check(cbr_tb.host_strobes[0] > 0 && cbr_tb.host_strobes[1] > 0, "host strobes seen");
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal");
    cbr_tb.finish();
  end

endmodule
