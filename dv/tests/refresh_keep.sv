// =============================================================================
// refresh_keep.sv : a main sector that fails the copy back keeps L on the spare
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 1;
  localparam int ERASE_SECTOR = 110;
  localparam int PROGRAM_SECTOR = 111;
  localparam int DRIFT_SECTOR = 112;
  localparam int WEAK_LINE = 40;

  // First cell of a line that the given codeword holds at the given value
  function automatic int cell_at(input logic [CODE_W-1:0] codeword, input bit value,
                                 input int skip = -1);
    for (int index = 0; index < CODE_W; index++) begin
      if (codeword[index] == value && index != skip) return index;
    end
    return -1;
  endfunction

  task automatic run_kept(input int sector, input int expected_spare, input line_t lines[LINES],
                          input int unsigned seed, input string tag);
    cbr_ref_pkg::refresh_predict_t        expected;
    cbr_ref_pkg::refresh_faults_t         faults;
    logic                          [31:0] status;
    int                                   first_slot;
    int                                   main_erases;
    faults            = cbr_tb.ref_model.no_faults();
    faults.main_fails = 1'b1;
    expected          = cbr_tb.ref_model.refresh_predict(BANK, sector, 1'b0, faults);
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_KEPT_ON_SPARE, {tag, " model status"});
    cbr_tb.check_eq(expected.records, 2, {tag, " model: two records"});
    cbr_tb.check_eq(expected.final_table[expected_spare], {cbr_ref_pkg::SPARE_MAPPED, 8'(sector)},
                    {tag, " model: kept on the spare in state 1"});
    first_slot  = cbr_tb.ref_model.next_record_slot(BANK);
    main_erases = cbr_tb.refresh_erase_starts[BANK][sector];
    cbr_tb.refresh_start(BANK, sector);
    cbr_tb.refresh_run_with_reads(BANK, sector, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(1'b0, 1'b1, tag);
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, sector, 1'b0, expected, tag);
    cbr_tb.refresh_check_table(BANK, expected.final_table, tag);
    cbr_tb.refresh_check_records(BANK, first_slot, expected, tag);
    cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][sector] > main_erases, {
                 tag, " main sector erase tried"});
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, sector), spare_psect(expected_spare), {
                    tag, " model: sector on the spare"});

    // the main sector's counter was cleared at the end and is read no more
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, sector, 0, 1'b0, {tag, " main sector"});
    cbr_tb.refresh_check_sector(BANK, sector, lines, 1'b1, {tag, " after"});
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, sector, 0, 1'b0, {tag, " main sector after reads"});
  endtask

  initial begin
    logic  [       9:0] table_value[SPARES];
    line_t              erase_lines  [LINES];
    line_t              program_lines[LINES];
    line_t              drift_lines  [LINES];
    logic  [CODE_W-1:0] codeword;
    logic  [CODE_W-1:0] cells;
    int                 first_cell;

    cbr_tb.begin_test("refresh_keep");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, ERASE_SECTOR, 32'hA000);
    cbr_tb.ci_erase_tail(BANK, ERASE_SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, PROGRAM_SECTOR, 32'hA100);
    cbr_tb.ci_erase_tail(BANK, PROGRAM_SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, DRIFT_SECTOR, 32'hA200);
    cbr_tb.ci_erase_tail(BANK, DRIFT_SECTOR, 64);

    // A programmed cell of the first sector that no erase moves. It still
    // reads 0 at the nominal code, so the data is whole.
    codeword = cbr_tb.u_flash.read_ideal(BANK, ERASE_SECTOR, WEAK_LINE,
                                        cbr_tb.ref_model.nominal_ref);
    cbr_tb.u_flash.stick_cell(BANK, ERASE_SECTOR, WEAK_LINE, cell_at(codeword, 1'b0), 130.0);

    // A target-0 cell of the second sector that no program moves. It reads
    // 1, a single error that the copy corrects.
    codeword = cbr_tb.u_flash.read_ideal(BANK, PROGRAM_SECTOR, WEAK_LINE,
                                        cbr_tb.ref_model.nominal_ref);
    cbr_tb.u_flash.stick_cell(BANK, PROGRAM_SECTOR, WEAK_LINE, cell_at(codeword, 1'b0), 100.0);

    foreach (table_value[spare]) table_value[spare] = '0;
    cbr_tb.preload_record(BANK, 0, 1, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_snapshot(BANK, ERASE_SECTOR, erase_lines);
    cbr_tb.refresh_snapshot(BANK, PROGRAM_SECTOR, program_lines);
    cbr_tb.refresh_snapshot(BANK, DRIFT_SECTOR, drift_lines);

    // The third sector's line drifts after the copy back programs it
    codeword   = cbr_tb.ref_model.encode(drift_lines[WEAK_LINE]);
    first_cell = cell_at(codeword, 1'b0);
    cells      = '0;
    cells[first_cell] = 1'b1;
    cells[cell_at(codeword, 1'b0, first_cell)] = 1'b1;
    cbr_tb.u_flash.set_drift(BANK, DRIFT_SECTOR, WEAK_LINE, cells, 100.0,
                             cbr_tb.ref_model.nominal_code(BANK));

    run_kept(ERASE_SECTOR, 0, erase_lines, 32'hA1, "main erase fails");
    run_kept(PROGRAM_SECTOR, 1, program_lines, 32'hA2, "main program fails");
    run_kept(DRIFT_SECTOR, 2, drift_lines, 32'hA3, "main read-back fails");
    cbr_tb.check_eq(cbr_tb.u_flash.drift_fired[BANK], 1, "drift seen by the read-back");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_sector(BANK, ERASE_SECTOR, erase_lines, 1'b1, "first after the reboot");
    cbr_tb.refresh_check_sector(BANK, PROGRAM_SECTOR, program_lines, 1'b1,
                                "second after the reboot");
    cbr_tb.refresh_check_sector(BANK, DRIFT_SECTOR, drift_lines, 1'b1, "third after the reboot");
    cbr_tb.finish();
  end

endmodule
