// =============================================================================
// refresh_home.sv : a sector on a spare in state 3 goes home
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 30;
  localparam int HOME_SPARE = 3;

  initial begin
    cbr_ref_pkg::refresh_predict_t        expected;
    logic                          [ 9:0] table_value [SPARES];
    line_t                                lines       [ LINES];
    line_t                                other_lines [ LINES];
    logic                          [31:0] status;
    int                                   spare_erases[SPARES];
    int                                   main_erases;
    int                                   first_slot;

    cbr_tb.begin_test("refresh_home");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);

    // every other spare mapped or retired, and stale data on the main sector
    cbr_tb.preload_sector_random(BANK, spare_psect(HOME_SPARE), 32'h3003);
    cbr_tb.ci_erase_tail(BANK, spare_psect(HOME_SPARE), 64);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h3000);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, spare_psect(0), 32'h3010);
    cbr_tb.ci_erase_tail(BANK, spare_psect(0), 64);
    foreach (table_value[spare]) table_value[spare] = {cbr_ref_pkg::SPARE_RETIRED, 8'd0};
    table_value[0]          = {cbr_ref_pkg::SPARE_MAPPED, 8'd100};
    table_value[1]          = {cbr_ref_pkg::SPARE_MAPPED, 8'd101};
    table_value[6]          = {cbr_ref_pkg::SPARE_MAPPED, 8'd106};
    table_value[HOME_SPARE] = {cbr_ref_pkg::SPARE_HOME, 8'(SECTOR)};
    cbr_tb.preload_record(BANK, 0, 7, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);

    // state 3 is accepted and mapped
    cbr_tb.check(cbr_tb.ref_model.record_accepted(cbr_tb.ref_model.make_record(7, table_value)),
                 "model: record with state 3 accepted");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(HOME_SPARE),
                    "model: sector on its spare");
    cbr_tb.refresh_check_table(BANK, table_value, "after boot");
    cbr_tb.refresh_snapshot(BANK, SECTOR, lines);
    cbr_tb.refresh_snapshot(BANK, 100, other_lines);
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "on the spare");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, spare_psect(HOME_SPARE),
                         cbr_tb.refresh_strobes[BANK][spare_psect(HOME_SPARE)], 1'b0, "on the spare");

    // home without a free spare
    expected = cbr_tb.ref_model.refresh_predict(BANK, SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_OK, "model status");
    cbr_tb.check_eq(expected.spare, HOME_SPARE, "model: spare freed");
    cbr_tb.check_eq(expected.records, 1, "model: one record");
    first_slot  = cbr_tb.ref_model.next_record_slot(BANK);
    main_erases = cbr_tb.refresh_erase_starts[BANK][SECTOR];
    foreach (spare_erases[spare]) begin
      spare_erases[spare] = cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)];
    end
    cbr_tb.refresh_start(BANK, SECTOR);
    cbr_tb.refresh_run_with_reads(BANK, SECTOR, lines, status, "refresh", 32'h31);
    cbr_tb.refresh_check_status(expected, "refresh");
    cbr_tb.refresh_check_irq(1'b1, 1'b0, "refresh");
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SECTOR, 1'b0, expected, "refresh");
    cbr_tb.check_eq(expected.source, spare_psect(HOME_SPARE), "model: source is the spare");
    cbr_tb.refresh_check_table(BANK, expected.final_table, "refresh");
    cbr_tb.refresh_check_records(BANK, first_slot, expected, "refresh");
    cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][SECTOR] > main_erases, "main sector erased");
    foreach (spare_erases[spare]) begin
      cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)], spare_erases[spare],
                      $sformatf("spare %0d not erased", spare));
    end
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), SECTOR, "model: sector home");

    // the spare's counter is cleared and no read reaches it after the end
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, spare_psect(HOME_SPARE), 0, 1'b0, "freed spare");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "home");
    cbr_tb.refresh_check_sector(BANK, 100, other_lines, 1'b1, "sector on spare 0");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, spare_psect(HOME_SPARE), 0, 1'b0, "freed spare after reads");

    // home after a reboot as well
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_table(BANK, expected.final_table, "after the reboot");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "after the reboot");
    cbr_tb.finish();
  end

endmodule
