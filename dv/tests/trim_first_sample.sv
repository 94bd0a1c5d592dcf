// =============================================================================
// trim_first_sample.sv : first sample in the reset band, enable and table write
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int SECTOR = 12;
  localparam int STEADY = 10;

  // Reads of a host-only sector; the bench checks the code at every strobe.
  task automatic reads(input string tag);
    int corrected;
    int uncorrectable;
    int strobes;
    strobes = cbr_tb.host_strobes[0] + cbr_tb.host_strobes[1];
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.wait_trim_idle(bank, 5000);
      cbr_tb.host_sweep(bank, SECTOR, 0, 8, corrected, uncorrectable, tag);
      cbr_tb.check_eq(int'(cbr_tb.fm_ref_code[bank]), cbr_tb.ref_model.nominal_code(bank), $sformatf(
                      "%s code of bank %0d", tag, bank));
    end
    cbr_tb.check(cbr_tb.host_strobes[0] + cbr_tb.host_strobes[1] > strobes, {tag, " strobes seen"});
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, {tag, " strobes at the effective nominal"});
    cbr_tb.trim_check_status(tag);
    cbr_tb.trim_check_eff(tag);
  endtask

  // Nominal expected from the test's own table
  task automatic expect_nominal(input int bank, input int nominal, input string tag);
    cbr_tb.check_eq(cbr_tb.ref_model.nominal_code(bank), nominal, {tag, " model nominal"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    table_t     table_value;
    entry_t     entry;

    cbr_tb.begin_test("trim_first_sample");
    table_value = uniform_table(20, 30, 0, 0, 0);
    table_value[0] = '{20, 5, 5, 5};
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 1, table_value);
      cbr_tb.preload_log_record(bank, INFO_SECTOR_0, 0, 1, entries);
      cbr_tb.preload_sector_random(bank, SECTOR, 32'h4400 + bank);
      cbr_tb.host_sector[bank] = SECTOR;
    end

    // First sample in band 0, the band the trim resets to
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.sensor_stop();
    cbr_tb.check_eq(cbr_tb.trim_model.band[0], 0, "model: band 0");
    expect_nominal(0, 133, "first sample");
    reads("first sample");

    // TRIM_ENABLE off and on at a steady temperature
    cbr_tb.trim_set_enable(1'b0);
    expect_nominal(0, 128, "enable off");
    reads("enable off");
    cbr_tb.trim_set_enable(1'b1);
    expect_nominal(0, 128, "enable on before a sample");
    reads("enable on before a sample");
    cbr_tb.sensor_sample(STEADY);
    cbr_tb.wait_cycles(LATENCY + 2);
    expect_nominal(0, 133, "enable on after a sample");
    reads("enable on after a sample");

    // First test-mode table write: untrimmed until the next sample
    cbr_tb.test_mode_on();
    entry = '{20, 9, 9, 9};
    cbr_tb.trim_write_entry(0, 0, entry);
    expect_nominal(0, 128, "first table write");
    expect_nominal(1, 133, "bank 1 after a write of bank 0");
    reads("first table write");
    cbr_tb.sensor_sample(STEADY);
    cbr_tb.wait_cycles(LATENCY + 2);
    expect_nominal(0, 137, "first table write after a sample");
    reads("first table write after a sample");

    // A later write reloads the codes at once
    entry = '{20, -3, -3, -3};
    cbr_tb.trim_write_entry(0, 0, entry);
    expect_nominal(0, 125, "second table write");
    reads("second table write");
    cbr_tb.trim_check_table(0, "written table");

    cbr_tb.finish();
  end

endmodule
