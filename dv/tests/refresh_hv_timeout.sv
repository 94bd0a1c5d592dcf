// =============================================================================
// refresh_hv_timeout.sv : refresh ended by an erase HV time-out
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 70;
  localparam int MAPPED_SECTOR = 120;
  localparam int MAPPED_SPARE = 3;
  localparam int SHORT_SECTOR = 71;
  localparam int SHORT_LINES = 32;

  // ---------------------------------------------------------------------------
  // Erase HV requests of the bank
  // ---------------------------------------------------------------------------
  int hv_cycles;
  int hv_longest;

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.fm_hv_req[BANK] === 1'b1 && cbr_tb.fm_hv_mode[BANK] === 1'b1) begin
      hv_cycles++;
      if (hv_cycles > hv_longest) hv_longest = hv_cycles;
    end else begin
      hv_cycles = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_ref_pkg::refresh_faults_t         faults;
    cbr_ref_pkg::refresh_predict_t        expected;
    cbr_ref_pkg::refresh_predict_t        home;
    line_t                                short_lines [ LINES];
    int                                   copy2_writes;
    logic                          [ 9:0] table_value [SPARES];
    line_t                                lines       [ LINES];
    logic                          [31:0] status;
    int                                   first_slot;
    int                                   timeout;
    int                                   main_erases;
    int                                   erase_requests;

    cbr_tb.begin_test("refresh_hv_timeout");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'hD070);
    cbr_tb.preload_sector_random(BANK, spare_psect(MAPPED_SPARE), 32'hD0F0);
    cbr_tb.preload_sector_random(BANK, SHORT_SECTOR, 32'hD071);
    cbr_tb.preload_sector_random(BANK, spare_psect(2), 32'hD0F2);
    for (int line = SHORT_LINES; line < LINES; line++) begin
      cbr_tb.u_flash.preload_line(BANK, SHORT_SECTOR, line, {CODE_W{1'b1}});
    end
    foreach (table_value[spare]) table_value[spare] = '0;
    table_value[MAPPED_SPARE] = {cbr_ref_pkg::SPARE_MAPPED, 8'(MAPPED_SECTOR)};
    cbr_tb.preload_record(BANK, 0, 1, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_check_table(BANK, table_value, "after boot");
    cbr_tb.refresh_snapshot(BANK, SECTOR, lines);
    timeout = int'(CFG_HV_TIMEOUT_RESET);

    // The spare erase waits for an HV ready that comes long after the
    // time-out. The ramp is global to the macro, so it is restored as soon
    // as the refresh has ended.
    faults            = cbr_tb.ref_model.no_faults();
    faults.hv_timeout = cbr_ref_pkg::TIMEOUT_SPARE_ERASE;
    expected          = cbr_tb.ref_model.refresh_predict(BANK, SECTOR, 1'b0, faults);
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_FAILED_READ, "model: time-out status");
    cbr_tb.check_eq(expected.last_spare, 0, "model: spare 0 in turn");
    cbr_tb.check_eq(expected.records, 0, "model: no record before the time-out");
    first_slot     = cbr_tb.ref_model.next_record_slot(BANK);
    main_erases    = cbr_tb.refresh_erase_starts[BANK][SECTOR];
    erase_requests = cbr_tb.rf_hv_erase[BANK];
    hv_longest     = 0;
    cbr_tb.u_flash.set_hv_ramp(40us);
    cbr_tb.refresh_start(BANK, SECTOR);
    cbr_tb.refresh_run_with_reads(BANK, SECTOR, lines, status, "time-out", 32'hD1);
    cbr_tb.u_flash.set_hv_ramp(1000ns);

    cbr_tb.check_eq(cbr_tb.rf_hv_erase[BANK], erase_requests + 1, "time-out: one erase HV request");
    cbr_tb.check(hv_longest >= timeout && hv_longest <= timeout + 8, $sformatf(
                 "time-out: HV request held %0d cycles, time-out %0d", hv_longest, timeout));
    cbr_tb.check_eq(cbr_tb.fm_hv_req[BANK], 1'b0, "time-out: HV request dropped");
    cbr_tb.refresh_check_status(expected, "time-out");
    cbr_tb.refresh_check_irq(1'b0, 1'b1, "time-out");
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SECTOR, 1'b0, expected, "time-out");
    cbr_tb.refresh_check_table(BANK, expected.final_table, "time-out");
    cbr_tb.refresh_check_records(BANK, first_slot, expected, "time-out");
    cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][SECTOR], main_erases,
                    "time-out: main sector not erased");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), SECTOR,
                    "time-out: model keeps the sector home");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check_cleared(BANK, SECTOR, "time-out");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "after the time-out");

    // HV ready restored: the same sector refreshes in full on the next spare
    expected = cbr_tb.ref_model.refresh_predict(BANK, SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_OK, "model: second refresh status");
    cbr_tb.check_eq(expected.spare, 1, "model: spare 1 after the one the time-out took");
    cbr_tb.check_eq(expected.records, 2, "model: second refresh records");
    first_slot  = cbr_tb.ref_model.next_record_slot(BANK);
    main_erases = cbr_tb.refresh_erase_starts[BANK][SECTOR];
    cbr_tb.refresh_start(BANK, SECTOR);
    cbr_tb.refresh_run_with_reads(BANK, SECTOR, lines, status, "second refresh", 32'hD2);
    cbr_tb.refresh_check_status(expected, "second refresh");
    cbr_tb.refresh_check_irq(1'b1, 1'b0, "second refresh");
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SECTOR, 1'b0, expected, "second refresh");
    cbr_tb.refresh_check_table(BANK, expected.final_table, "second refresh");
    cbr_tb.refresh_check_records(BANK, first_slot, expected, "second refresh");
    cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][SECTOR] > main_erases,
                 "second refresh: main sector erased");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), SECTOR,
                    "second refresh: model keeps the sector home");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check_cleared(BANK, SECTOR, "second refresh");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "after the second refresh");

    // Time-out of the main-sector erase after the first record: the sector
    // stays on spare 2 in state 3
    faults            = cbr_tb.ref_model.no_faults();
    faults.hv_timeout = cbr_ref_pkg::TIMEOUT_MAIN_ERASE;
    expected          = cbr_tb.ref_model.refresh_predict(BANK, SHORT_SECTOR, 1'b0, faults);
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_FAILED_READ, "model: main time-out status");
    cbr_tb.check_eq(expected.records, 1, "model: first record before the main time-out");
    cbr_tb.check_eq(expected.final_table[2], {cbr_ref_pkg::SPARE_HOME, 8'(SHORT_SECTOR)},
                    "model: spare 2 in state 3 after the main time-out");
    cbr_tb.refresh_snapshot(BANK, SHORT_SECTOR, short_lines);
    first_slot     = cbr_tb.ref_model.next_record_slot(BANK);
    main_erases    = cbr_tb.refresh_erase_starts[BANK][SHORT_SECTOR];
    erase_requests = cbr_tb.rf_hv_erase[BANK];
    copy2_writes   = cbr_tb.rf_copy2_writes[BANK];
    cbr_tb.refresh_start(BANK, SHORT_SECTOR);
    fork
      begin
        wait (cbr_tb.rf_copy2_writes[BANK] > copy2_writes);
        cbr_tb.u_flash.set_hv_ramp(40us);
        hv_longest = 0;
      end
      cbr_tb.refresh_run_with_reads(BANK, SHORT_SECTOR, short_lines, status, "main time-out",
                                    32'hD3);
    join
    cbr_tb.u_flash.set_hv_ramp(1000ns);

    cbr_tb.check_eq(cbr_tb.rf_hv_erase[BANK], erase_requests + 2,
                    "main time-out: spare and main erase HV requests");
    cbr_tb.check(hv_longest >= timeout && hv_longest <= timeout + 8, $sformatf(
                 "main time-out: HV request held %0d cycles, time-out %0d", hv_longest, timeout));
    cbr_tb.refresh_check_status(expected, "main time-out");
    cbr_tb.refresh_check_irq(1'b0, 1'b1, "main time-out");
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SHORT_SECTOR, 1'b0, expected, "main time-out");
    cbr_tb.refresh_check_table(BANK, expected.final_table, "main time-out");
    cbr_tb.refresh_check_records(BANK, first_slot, expected, "main time-out");
    cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][SHORT_SECTOR], main_erases,
                    "main time-out: no erase pulse on the main sector");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SHORT_SECTOR), spare_psect(2),
                    "main time-out: model reads the sector from spare 2");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.refresh_check_sector(BANK, SHORT_SECTOR, short_lines, 1'b1, "after the main time-out");

    // Next refresh goes home from spare 2 without a free spare
    home = cbr_tb.ref_model.refresh_predict(BANK, SHORT_SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(home.status, cbr_ref_pkg::REFRESH_OK, "model: home status");
    cbr_tb.check_eq(home.spare, 2, "model: home frees spare 2");
    cbr_tb.check_eq(home.records, 1, "model: home writes one record");
    first_slot     = cbr_tb.ref_model.next_record_slot(BANK);
    erase_requests = cbr_tb.rf_hv_erase[BANK];
    cbr_tb.refresh_start(BANK, SHORT_SECTOR);
    cbr_tb.refresh_run_with_reads(BANK, SHORT_SECTOR, short_lines, status, "home", 32'hD4);
    cbr_tb.refresh_check_status(home, "home");
    cbr_tb.refresh_check_irq(1'b1, 1'b0, "home");
    cbr_tb.refresh_model_commit(BANK, home);
    cbr_tb.refresh_check_last(BANK, SHORT_SECTOR, 1'b0, home, "home");
    cbr_tb.refresh_check_table(BANK, home.final_table, "home");
    cbr_tb.refresh_check_records(BANK, first_slot, home, "home");
    cbr_tb.check_eq(cbr_tb.rf_hv_erase[BANK], erase_requests + 1, "home: only the main sector erased");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SHORT_SECTOR), SHORT_SECTOR,
                    "home: model keeps the sector home");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.refresh_check_sector(BANK, SHORT_SECTOR, short_lines, 1'b1, "after going home");

    // All survive a reboot
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_table(BANK, home.final_table, "after the reboot");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "sector after the reboot");
    cbr_tb.refresh_check_sector(BANK, SHORT_SECTOR, short_lines, 1'b1,
                                "short sector after the reboot");
    cbr_tb.finish();
  end

endmodule
