// =============================================================================
// trim_blank_part.sv : trial trims on a blank part, store and boot
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int SECTOR = 18;
  localparam int STEADY = 100;
  localparam int BANK = 0;

  task automatic reads(input string tag);
    int corrected;
    int uncorrectable;
    cbr_tb.wait_trim_idle(BANK, 5000);
    cbr_tb.host_sweep(BANK, SECTOR, 0, 8, corrected, uncorrectable, tag);
    cbr_tb.check_eq(int'(cbr_tb.fm_ref_code[BANK]), cbr_tb.ref_model.nominal_code(BANK), {
                    tag, " nominal at the pins"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    logic [31:0] status;
    table_t      table_value;
    area_t       area;

    cbr_tb.begin_test("trim_blank_part");
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h1800);
    cbr_tb.host_sector[BANK] = SECTOR;

    // Blank part: no table, untrimmed
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.sensor_stop();
    cbr_tb.check(!cbr_tb.trim_model.in_use[BANK], "model: no table on a blank part");
    cbr_tb.trim_check_status("blank part");
    cbr_tb.trim_check_table(BANK, "blank part");
    reads("blank part");

    // Trial trims
    cbr_tb.test_mode_on();
    table_value = uniform_table(30, 25, 0, 0, 0);
    // Keep the erase-verify code above the erased cap, so the store's erase
    // of the blank sector 265 can pass.
    table_value[3] = '{105, -5, 3, 2};
    cbr_tb.trim_write_table(BANK, table_value);
    cbr_tb.sensor_sample(STEADY);
    cbr_tb.wait_cycles(LATENCY + 2);
    cbr_tb.check_eq(cbr_tb.trim_model.band[BANK], 3, "model: band 3");
    cbr_tb.check_eq(cbr_tb.ref_model.nominal_code(BANK), 123, "model: trial nominal");
    cbr_tb.trim_check_status("trial trims");
    cbr_tb.trim_check_eff("trial trims");
    reads("trial trims");

    // Store: the trim area and record go to sector 265
    cbr_tb.rec_store_start(BANK);
    cbr_tb.rec_wait_done(BANK, status, 400_000);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, "store committed");
    area = cbr_tb.trim_model.read_area(cbr_tb.ref_model, BANK, INFO_SECTOR_1);
    cbr_tb.check(area.accepted, "stored trim area accepted");
    cbr_tb.check_eq(area.word, cbr_tb.trim_model.make_word(1, table_value), "stored trim area word");
    cbr_tb.check_eq(cbr_tb.ref_model.read_slot(BANK, 0, INFO_SECTOR_1).voted,
                    cbr_tb.ref_model.make_record(1, entries), "stored record in slot 0 of 265");
    cbr_tb.check_log_state(BANK, INFO_SECTOR_1, 1, 1, 1'b0, entries, "after the store");

    // Boot with the stored table
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.sensor_stop();
    cbr_tb.check(cbr_tb.trim_model.boot_table[BANK] && cbr_tb.trim_model.boot_sector[BANK]
                 == INFO_SECTOR_1 && cbr_tb.trim_model.boot_sequence[BANK] == 1,
                 "model: table of sector 265 loaded");
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[BANK], INFO_SECTOR_1, "model: 265 active");
    cbr_tb.check_eq(cbr_tb.ref_model.nominal_code(BANK), 123, "model: stored nominal");
    cbr_tb.trim_check_status("boot");
    cbr_tb.trim_check_table(BANK, "boot");
    cbr_tb.trim_check_eff("boot");
    cbr_tb.check_log_state(BANK, INFO_SECTOR_1, 1, 1, 1'b0, entries, "boot");
    reads("boot");

    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal");
    cbr_tb.finish();
  end

endmodule
