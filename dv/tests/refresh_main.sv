// =============================================================================
// refresh_main.sv : manual refreshes of sectors on their main sector
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 20;
  localparam int SECOND_SECTOR = 21;
  localparam int MAPPED_SECTOR = 40;
  localparam int RETIRED_SPARE = 1;
  localparam int MAPPED_SPARE = 5;

  function automatic logic [31:0] host_addr(input int sector, input int line);
    return {10'd0, 1'(BANK), 8'(sector), 9'(line), 4'd0};
  endfunction

  task automatic check_spare_erases(input int expected_spare, input int erases_before[SPARES],
                                    input string tag);
    for (int spare = 0; spare < SPARES; spare++) begin
      if (spare == expected_spare) begin
        cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)] > erases_before[spare],
                     $sformatf("%s spare %0d erased", tag, spare));
      end else begin
        cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)], erases_before[spare],
                        $sformatf("%s spare %0d not erased", tag, spare));
      end
    end
  endtask

  task automatic run_refresh(input int sector, input int expected_spare, input int unsigned seed,
                             output line_t lines[LINES], input string tag);
    cbr_ref_pkg::refresh_predict_t expected;
    logic                   [31:0] status;
    int                            spare_before [SPARES];
    int                            main_before;
    int                            first_slot;
    int                            reads_before;
    int                            count_before;
    bit                            pending;
    cbr_tb.refresh_snapshot(BANK, sector, lines);
    cbr_tb.refresh_check_sector(BANK, sector, lines, 1'b1, {tag, " before"});
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, sector, cbr_tb.refresh_strobes[BANK][sector], 1'b0,
                         {tag, " before"});

    expected = cbr_tb.ref_model.refresh_predict(BANK, sector, 1'b0,
                                                cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_OK, {tag, " model status"});
    cbr_tb.check_eq(expected.spare, expected_spare, {tag, " model spare in turn"});
    cbr_tb.check_eq(expected.records, 2, {tag, " model records"});
    cbr_tb.check_eq(expected.record_table[0][expected_spare], {cbr_ref_pkg::SPARE_HOME, 8'(sector)},
                    {tag, " model first record"});
    first_slot = cbr_tb.ref_model.next_record_slot(BANK);
    foreach (spare_before[spare]) begin
      spare_before[spare] = cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)];
    end
    main_before = cbr_tb.refresh_erase_starts[BANK][sector];

    cbr_tb.refresh_start(BANK, sector);
    cbr_tb.refresh_run_with_reads(BANK, sector, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(1'b1, 1'b0, tag);
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, sector, 1'b0, expected, tag);
    cbr_tb.refresh_check_table(BANK, expected.final_table, tag);
    cbr_tb.refresh_check_records(BANK, first_slot, expected, tag);
    check_spare_erases(expected_spare, spare_before, tag);
    cbr_tb.check(cbr_tb.refresh_erase_starts[BANK][sector] > main_before, {
                 tag, " main sector erased"});
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, sector), sector, {tag, " sector home"});

    // counter cleared at the end, counting again after it
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check_cleared(BANK, sector, tag);
    cbr_tb.disturb_read(BANK, sector, count_before, pending, tag);
    reads_before = cbr_tb.refresh_strobes[BANK][sector];
    cbr_tb.refresh_check_sector(BANK, sector, lines, 1'b1, {tag, " after"});
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, sector,
                         count_before + cbr_tb.refresh_strobes[BANK][sector] - reads_before, 1'b0,
                         {tag, " after"});
  endtask

  initial begin
    logic [9:0] table_value[SPARES];
    line_t      mapped     [LINES];
    line_t      first      [LINES];
    line_t      second     [LINES];

    cbr_tb.begin_test("refresh_main");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h2001);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, SECOND_SECTOR, 32'h2101);
    cbr_tb.ci_erase_tail(BANK, SECOND_SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, spare_psect(MAPPED_SPARE), 32'h4001);
    cbr_tb.ci_erase_tail(BANK, spare_psect(MAPPED_SPARE), 64);
    foreach (table_value[spare]) table_value[spare] = '0;
    table_value[RETIRED_SPARE] = {cbr_ref_pkg::SPARE_RETIRED, 8'd0};
    table_value[MAPPED_SPARE]  = {cbr_ref_pkg::SPARE_MAPPED, 8'(MAPPED_SECTOR)};
    cbr_tb.preload_record(BANK, 0, 1, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_check_table(BANK, table_value, "after boot");
    cbr_tb.refresh_snapshot(BANK, MAPPED_SECTOR, mapped);

    // spare 0 after the reset turn of 7, then spare 2 past the retired one
    run_refresh(SECTOR, 0, 32'h11, first, "first refresh");
    run_refresh(SECOND_SECTOR, 2, 32'h12, second, "second refresh");
    cbr_tb.refresh_check_sector(BANK, MAPPED_SECTOR, mapped, 1'b1, "mapped sector");

    // both sectors home after a reboot
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_table(BANK, table_value, "after the reboot");
    cbr_tb.refresh_check_sector(BANK, SECTOR, first, 1'b1, "first sector after the reboot");
    cbr_tb.refresh_check_sector(BANK, SECOND_SECTOR, second, 1'b1,
                                "second sector after the reboot");
    cbr_tb.finish();
  end

endmodule
