// =============================================================================
// refresh_spare.sv : a sector on a spare in state 1 moves to the next spare
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 60;
  localparam int FIRST_SPARE = 0;
  localparam int RETIRED_SPARE = 1;

  task automatic run_refresh(input int expected_spare, input int old_spare, input line_t lines[LINES],
                             input int unsigned seed, input string tag);
    cbr_ref_pkg::refresh_predict_t        expected;
    logic                          [31:0] status;
    int                                   spare_erases[SPARES];
    int                                   main_erases;
    int                                   first_slot;
    expected = cbr_tb.ref_model.refresh_predict(BANK, SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_OK, {tag, " model status"});
    cbr_tb.check_eq(expected.spare, expected_spare, {tag, " model: spare in turn"});
    cbr_tb.check_eq(expected.final_table[old_spare][9:8], cbr_ref_pkg::SPARE_FREE, {
                    tag, " model: old spare freed"});
    cbr_tb.check_eq(expected.records, 1, {tag, " model: one record"});
    first_slot  = cbr_tb.ref_model.next_record_slot(BANK);
    main_erases = cbr_tb.refresh_erase_starts[BANK][SECTOR];
    foreach (spare_erases[spare]) begin
      spare_erases[spare] = cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)];
    end

    cbr_tb.refresh_start(BANK, SECTOR);
    cbr_tb.refresh_run_with_reads(BANK, SECTOR, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(1'b1, 1'b0, tag);
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SECTOR, 1'b0, expected, tag);
    cbr_tb.check_eq(expected.source, spare_psect(old_spare), {tag, " model: source"});
    cbr_tb.refresh_check_table(BANK, expected.final_table, tag);
    cbr_tb.refresh_check_records(BANK, first_slot, expected, tag);
    cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][SECTOR], main_erases, {
                    tag, " main sector not erased"});
    foreach (spare_erases[spare]) begin
      if (spare == expected_spare) begin
        cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)] > spare_erases[spare],
                     $sformatf("%s spare %0d erased", tag, spare));
      end else begin
        cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)], spare_erases[spare],
                        $sformatf("%s spare %0d not erased", tag, spare));
      end
    end
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(expected_spare), {
                    tag, " model: sector on the new spare"});

    // the old spare is no longer read and its counter was cleared at the end
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, spare_psect(old_spare), 0, 1'b0, {tag, " old spare"});
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, {tag, " after"});
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, spare_psect(old_spare), 0, 1'b0, {tag, " old spare after reads"});
  endtask

  initial begin
    logic  [9:0] table_value[SPARES];
    line_t       lines      [LINES];

    cbr_tb.begin_test("refresh_spare");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, spare_psect(FIRST_SPARE), 32'h6001);
    cbr_tb.ci_erase_tail(BANK, spare_psect(FIRST_SPARE), 64);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h6000);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    foreach (table_value[spare]) table_value[spare] = '0;
    table_value[FIRST_SPARE]   = {cbr_ref_pkg::SPARE_MAPPED, 8'(SECTOR)};
    table_value[RETIRED_SPARE] = {cbr_ref_pkg::SPARE_RETIRED, 8'd0};
    cbr_tb.preload_record(BANK, 0, 3, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_check_table(BANK, table_value, "after boot");
    cbr_tb.refresh_snapshot(BANK, SECTOR, lines);
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "on spare 0");

    // past the mapped spare 0 and the retired spare 1, then on in turn
    run_refresh(2, FIRST_SPARE, lines, 32'h61, "first refresh");
    run_refresh(3, 2, lines, 32'h62, "second refresh");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(3),
                    "model: on spare 3 after the reboot");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "after the reboot");

    // the turn starts again at 7, so spare 0 and not spare 4 comes next
    run_refresh(0, 3, lines, 32'h63, "refresh after the reboot");
    cbr_tb.finish();
  end

endmodule
