// =============================================================================
// refresh_no_spare.sv : a main-sector refresh without a free spare
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 150;
  localparam int THRESHOLD = 32;

  initial begin
    cbr_ref_pkg::refresh_predict_t        expected;
    logic                          [ 9:0] table_value[SPARES];
    line_t                                lines      [ LINES];
    logic                          [31:0] status;
    int                                   queue      [$];
    int                                   spare_erases[SPARES];
    int                                   first_slot;
    int                                   count;
    bit                                   pending;

    cbr_tb.begin_test("refresh_no_spare");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'hB000);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    foreach (table_value[spare]) begin
      table_value[spare] = spare < 4 ? {cbr_ref_pkg::SPARE_MAPPED, 8'(160 + spare)}
                                     : {cbr_ref_pkg::SPARE_RETIRED, 8'd0};
    end
    table_value[6] = {cbr_ref_pkg::SPARE_HOME, 8'd170};
    cbr_tb.preload_record(BANK, 0, 1, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_snapshot(BANK, SECTOR, lines);
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "before");
    foreach (spare_erases[spare]) begin
      spare_erases[spare] = cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)];
    end

    // manual refresh: nothing to borrow
    expected = cbr_tb.ref_model.refresh_predict(BANK, SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_NO_SPARE, "model status");
    cbr_tb.check_eq(expected.records, 0, "model: no record");
    first_slot = cbr_tb.ref_model.next_record_slot(BANK);
    cbr_tb.refresh_start(BANK, SECTOR);
    cbr_tb.refresh_run_with_reads(BANK, SECTOR, lines, status, "manual refresh", 32'hB1);
    cbr_tb.refresh_check_status(expected, "manual refresh");
    cbr_tb.refresh_check_irq(1'b0, 1'b1, "manual refresh");
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SECTOR, 1'b0, expected, "manual refresh");
    cbr_tb.refresh_check_table(BANK, table_value, "manual refresh");
    cbr_tb.refresh_check_records(BANK, first_slot, expected, "manual refresh");
    foreach (spare_erases[spare]) begin
      cbr_tb.check_eq(cbr_tb.refresh_erase_starts[BANK][spare_psect(spare)], spare_erases[spare],
                      $sformatf("spare %0d not erased", spare));
    end
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check_cleared(BANK, SECTOR, "manual refresh");

    // from the queue: the failed refresh clears the count, so the sector is
    // queued again only after another THRESHOLD reads
    cbr_tb.disturb_read(BANK, SECTOR, count, pending, "start of the queued part");
    cbr_tb.check(count < THRESHOLD, "count below the threshold after the manual refresh");
    cbr_tb.refresh_reg_write(cbr_regs_pkg::DISTURB_THRESHOLD_OFFSET, THRESHOLD, 1'b0,
                             "DISTURB_THRESHOLD");
    cbr_tb.refresh_set_auto(1'b1);
    expected = cbr_tb.ref_model.refresh_predict(BANK, SECTOR, 1'b1, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_NO_SPARE, "model: queued status");
    cbr_tb.refresh_flush_buffers(BANK);
    cbr_tb.refresh_host_lines(BANK, SECTOR, 0, THRESHOLD - count, lines, "crossing reads");
    cbr_tb.refresh_wait_queued_issue("queued refresh");
    cbr_tb.refresh_wait(status, "queued refresh");
    cbr_tb.refresh_set_auto(1'b0);
    cbr_tb.refresh_check_status(expected, "queued refresh");
    cbr_tb.refresh_check_irq(1'b0, 1'b1, "queued refresh");
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, SECTOR, 1'b1, expected, "queued refresh");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, SECTOR, 0, 1'b0, "after the queued refresh");
    cbr_tb.refresh_check_queue(BANK, queue, "after the queued refresh");

    cbr_tb.refresh_host_lines(BANK, SECTOR, 100, THRESHOLD - 1, lines, "reads below");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, SECTOR, THRESHOLD - 1, 1'b0, "one below the threshold");
    cbr_tb.refresh_check_queue(BANK, queue, "one below the threshold");
    cbr_tb.refresh_host_lines(BANK, SECTOR, 100 + THRESHOLD - 1, 1, lines, "crossing read");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, SECTOR, THRESHOLD, 1'b1, "queued again");
    queue.push_back(SECTOR);
    cbr_tb.refresh_check_queue(BANK, queue, "queued again");
    cbr_tb.refresh_check_table(BANK, table_value, "end");
    cbr_tb.refresh_check_sector(BANK, SECTOR, lines, 1'b1, "end");
    cbr_tb.finish();
  end

endmodule
