// =============================================================================
// refresh_auto.sv : queue heads taken with AUTO_REFRESH set
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 70;
  localparam int SPARE_SECTOR = 71;
  localparam int MAPPED_SPARE = 4;
  localparam int THRESHOLD = 40;

  // Reads up to one below the threshold, then the crossing read
  task automatic cross_threshold(input int lsect, input int psect, input line_t lines[LINES],
                       input string tag);
    int queue[$];
    cbr_tb.refresh_host_lines(BANK, lsect, 0, THRESHOLD - 1, lines, tag);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, psect, THRESHOLD - 1, 1'b0, {tag, " below"});
    cbr_tb.refresh_check_queue(BANK, queue, {tag, " below"});
    cbr_tb.refresh_host_lines(BANK, lsect, THRESHOLD - 1, 1, lines, tag);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, psect, THRESHOLD, 1'b1, {tag, " at the threshold"});
    queue.push_back(psect);
    cbr_tb.refresh_check_queue(BANK, queue, {tag, " at the threshold"});
    cbr_tb.refresh_host_lines(BANK, lsect, THRESHOLD, 1, lines, tag);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.disturb_check(BANK, psect, THRESHOLD + 1, 1'b1, {tag, " above"});
    cbr_tb.refresh_check_queue(BANK, queue, {tag, " above, no second entry"});
  endtask

  task automatic run_queued(input int lsect, input int psect, input line_t lines[LINES],
                            input int expected_spare, input int unsigned seed, input string tag);
    cbr_ref_pkg::refresh_predict_t        expected;
    logic                          [31:0] status;
    int                                   first_slot;
    int                                   queue     [$];
    int                                   count;
    bit                                   pending;
    bit                                   in_use;
    expected = cbr_tb.ref_model.refresh_predict(BANK, psect, 1'b1, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_OK, {tag, " model status"});
    cbr_tb.check_eq(expected.lsect, lsect, {tag, " model: resolved sector"});
    cbr_tb.check_eq(expected.spare, expected_spare, {tag, " model: spare"});
    first_slot = cbr_tb.ref_model.next_record_slot(BANK);

    // AUTO_REFRESH only until the head is taken, so no later crossing starts another
    cbr_tb.refresh_set_auto(1'b1);
    cbr_tb.refresh_wait_busy(tag);
    cbr_tb.refresh_set_auto(1'b0);
    cbr_tb.refresh_run_with_reads(BANK, lsect, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(1'b1, 1'b0, tag);
    cbr_tb.refresh_model_commit(BANK, expected);
    cbr_tb.refresh_check_last(BANK, psect, 1'b1, expected, tag);
    cbr_tb.refresh_check_table(BANK, expected.final_table, tag);
    cbr_tb.refresh_check_records(BANK, first_slot, expected, tag);
    // The copy and its read-back read the new spare more than THRESHOLD times,
    // but a spare that keeps the sector is cleared at the end of the refresh
    // and one that the second record frees leaves the queue, so the queue is
    // empty. Only host reads after the end count on a kept spare.
    in_use = cbr_tb.ref_model.state_in_use(expected.final_table[expected_spare][9:8]);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.refresh_check_queue(BANK, queue, {tag, " queue after"});
    cbr_tb.disturb_check_cleared(BANK, psect, tag);
    cbr_tb.disturb_read(BANK, spare_psect(expected_spare), count, pending, tag);
    cbr_tb.check_eq(pending, 1'b0, {tag, " spare written by the refresh not pending"});
    cbr_tb.check(!in_use || count < THRESHOLD, $sformatf(
                 "%s kept spare cleared at the end, count %0d", tag, count));

    // a whole-sector check crosses the threshold again, so it queues nothing
    cbr_tb.refresh_reg_write(cbr_regs_pkg::DISTURB_THRESHOLD_OFFSET, 0, 1'b0, "DISTURB_THRESHOLD");
    cbr_tb.refresh_check_sector(BANK, lsect, lines, 1'b1, {tag, " after"});
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.refresh_check_queue(BANK, queue, {tag, " threshold 0 queues nothing new"});
    cbr_tb.refresh_reg_write(cbr_regs_pkg::DISTURB_THRESHOLD_OFFSET, THRESHOLD, 1'b0,
                             "DISTURB_THRESHOLD");
  endtask

  initial begin
    logic  [9:0] table_value[SPARES];
    line_t       lines      [LINES];
    line_t       spare_lines[LINES];

    cbr_tb.begin_test("refresh_auto");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h7000);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, spare_psect(MAPPED_SPARE), 32'h7104);
    cbr_tb.ci_erase_tail(BANK, spare_psect(MAPPED_SPARE), 64);
    foreach (table_value[spare]) table_value[spare] = '0;
    table_value[MAPPED_SPARE] = {cbr_ref_pkg::SPARE_MAPPED, 8'(SPARE_SECTOR)};
    cbr_tb.preload_record(BANK, 0, 1, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(THRESHOLD, 1'b0);
    cbr_tb.refresh_snapshot(BANK, SECTOR, lines);
    cbr_tb.refresh_snapshot(BANK, SPARE_SECTOR, spare_lines);
    cbr_tb.wait_banks_idle();

    // a main sector crosses the threshold and is refreshed from the queue
    cross_threshold(SECTOR, SECTOR, lines, "main sector");
    run_queued(SECTOR, SECTOR, lines, 0, 32'h71, "main sector refresh");

    // a spare in state 1 crosses it, and the queued spare resolves to its sector
    cross_threshold(SPARE_SECTOR, spare_psect(MAPPED_SPARE), spare_lines, "spare");
    run_queued(SPARE_SECTOR, spare_psect(MAPPED_SPARE), spare_lines, 1, 32'h72, "spare refresh");
    cbr_tb.disturb_check(BANK, spare_psect(MAPPED_SPARE), 0, 1'b0, "old spare cleared");

    cbr_tb.finish();
  end

endmodule
