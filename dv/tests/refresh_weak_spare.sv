// =============================================================================
// refresh_weak_spare.sv : spares that fail a refresh are retired in turn
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 90;
  localparam int SPARE_SECTOR = 91;
  localparam int DRIFT_SPARE = 0;
  localparam int MAPPED_SPARE = 5;
  localparam int UNERASABLE_SPARE = 2;
  localparam int DRIFT_LINE = 17;

  task automatic run_refresh(input int sector, input cbr_ref_pkg::refresh_faults_t faults,
                             input line_t lines[LINES], input int unsigned seed,
                             output cbr_ref_pkg::refresh_predict_t expected, input string tag);
    logic [31:0] status;
    int          first_slot;
    expected   = cbr_tb.ref_model.refresh_predict(BANK, sector, 1'b0, faults);
    first_slot = cbr_tb.ref_model.next_record_slot(BANK);
    cbr_tb.refresh_start(BANK, sector);
    cbr_tb.refresh_run_with_reads(BANK, sector, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(expected.status == cbr_ref_pkg::REFRESH_OK,
                             expected.status != cbr_ref_pkg::REFRESH_OK, tag);
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, sector, 1'b0, expected, tag);
    cbr_tb.refresh_check_table(BANK, expected.final_table, tag);
    cbr_tb.refresh_check_records(BANK, first_slot, expected, tag);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.refresh_check_sector(BANK, sector, lines, 1'b1, {tag, " after"});
  endtask

  initial begin
    cbr_ref_pkg::refresh_predict_t              expected;
    cbr_ref_pkg::refresh_faults_t               faults;
    logic                          [       9:0] table_value[SPARES];
    line_t                                      lines      [ LINES];
    line_t                                      spare_lines[ LINES];
    logic                          [CODE_W-1:0] target;
    logic                          [CODE_W-1:0] cells;
    int                                         found;
    int                                         erases_before;

    cbr_tb.begin_test("refresh_weak_spare");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h9000);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, spare_psect(MAPPED_SPARE), 32'h9105);
    cbr_tb.ci_erase_tail(BANK, spare_psect(MAPPED_SPARE), 64);
    foreach (table_value[spare]) table_value[spare] = '0;
    table_value[MAPPED_SPARE] = {cbr_ref_pkg::SPARE_MAPPED, 8'(SPARE_SECTOR)};
    cbr_tb.preload_record(BANK, 0, 1, table_value);
    cbr_tb.u_flash.stick_cell(BANK, spare_psect(UNERASABLE_SPARE), 3, 5, 130.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_snapshot(BANK, SECTOR, lines);
    cbr_tb.refresh_snapshot(BANK, SPARE_SECTOR, spare_lines);

    // Two target-0 cells of one line of spare 0 lose charge after their
    // program, so the program verifies and the read-back sees a double error
    target = cbr_tb.ref_model.encode(lines[DRIFT_LINE]);
    cells  = '0;
    found  = 0;
    for (int index = 0; index < CODE_W && found < 2; index++) begin
      if (!target[index]) begin
        cells[index] = 1'b1;
        found++;
      end
    end
    cbr_tb.u_flash.set_drift(BANK, spare_psect(DRIFT_SPARE), DRIFT_LINE, cells, 100.0,
                             cbr_tb.ref_model.nominal_code(BANK));

    faults                = cbr_tb.ref_model.no_faults();
    faults.failing_spares = 8'(1 << DRIFT_SPARE);
    erases_before         = cbr_tb.refresh_erase_starts[BANK][spare_psect(1)];
    run_refresh(SECTOR, faults, lines, 32'h91, expected, "drifting spare");
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_OK, "model: drifting spare status");
    cbr_tb.check_eq(expected.spare, 1, "model: next spare in turn");
    cbr_tb.check_eq(expected.retired, 1, "model: one spare retired");
    cbr_tb.check_eq(expected.record_table[0][DRIFT_SPARE][9:8], cbr_ref_pkg::SPARE_RETIRED,
                    "model: retirement in the first record");
    cbr_tb.check_eq(cbr_tb.u_flash.drift_fired[BANK], 1, "drift seen by a read-back");
    cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][spare_psect(1)] > erases_before,
                 "next spare erased");

    // A sector on spare 5 moves on; spare 2, next in turn, cannot be erased
    faults                = cbr_tb.ref_model.no_faults();
    faults.failing_spares = 8'(1 << UNERASABLE_SPARE);
    erases_before         = cbr_tb.refresh_erase_cycles[BANK][spare_psect(UNERASABLE_SPARE)];
    run_refresh(SPARE_SECTOR, faults, spare_lines, 32'h92, expected, "unerasable spare");
    cbr_tb.check_eq(expected.spare, 3, "model: spare after the unerasable one");
    cbr_tb.check_eq(cbr_tb.refresh_erase_cycles[BANK][spare_psect(UNERASABLE_SPARE)]
                    - erases_before, cbr_tb.REFRESH_ERASE_LIMIT * int'(cbr_regs_pkg::CFG_ERASE_PULSE_RESET),
                    "unerasable spare got the erase limit in whole pulses");

    // retirements stay after a reboot
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_table(BANK, expected.final_table, "after the reboot");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "first sector after the reboot");
    cbr_tb.refresh_check_sector(BANK, SPARE_SECTOR, spare_lines, 1'b1,
                                "second sector after the reboot");
    cbr_tb.finish();
  end

endmodule
