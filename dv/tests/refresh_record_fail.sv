// =============================================================================
// refresh_record_fail.sv : main-sector refreshes whose record write fails
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int FIRST_BANK = 0;
  localparam int SECOND_BANK = 1;
  localparam int FIRST_SECTOR = 30;
  localparam int SECOND_SECTOR = 40;
  localparam int MAPPED_SECTOR = 90;
  localparam int MAPPED_SPARE = 4;
  localparam int STUCK_LINE = 300;
  localparam int STUCK_BIT = 5;
  localparam int THRESHOLD = 32;
  localparam int QUIET_CYCLES = 200_000;

  // ---------------------------------------------------------------------------
  // Information sector set-up
  // ---------------------------------------------------------------------------
  // A cell of sector 265 that no erase moves, outside the log and trim lines,
  // so slot 0 still reads blank at boot and only a compaction erase meets it
  task automatic stick_other_sector(input int bank);
    logic [CODE_W-1:0] cells;
    cbr_tb.u_flash.stick_cell(bank, PSECT_INFO_BASE + 1, STUCK_LINE, STUCK_BIT, 200.0);
    cells = cbr_tb.ref_model.read_cells(bank, PSECT_INFO_BASE + 1, STUCK_LINE,
                                        cbr_tb.ref_model.ev_code(bank));
    cbr_tb.check_eq(cells[STUCK_BIT], 1'b0, $sformatf(
                    "model: stuck cell of bank %0d fails the erase verify", bank));
  endtask

  task automatic check_rec_error(input int bank, input bit expected, input string tag);
    logic [31:0] value;
    cbr_tb.refresh_reg_read(cbr_tb.rec_register(REC_STATE_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], expected, $sformatf(
                    "%s REC_STATE bank %0d REC_ERROR", tag, bank));
  endtask

  task automatic check_log(input int bank, input int next_slot, input string tag);
    logic [9:0] entries[SPARES];
    int         active;
    int         sequence_number;
    int         slot;
    cbr_tb.rf_read_log(bank, active, sequence_number, slot, entries);
    cbr_tb.check_eq(active, PSECT_INFO_BASE, $sformatf("%s model: sector 264 active", tag));
    cbr_tb.check_eq(slot, next_slot, $sformatf("%s model: next slot", tag));
    cbr_tb.rf_check_state(bank, active, sequence_number, slot, tag);
  endtask

  function automatic int bank_pulses(input int bank);
    int total;
    total = 0;
    for (int psect = 0; psect <= PSECT_LAST; psect++) begin
      total += cbr_tb.refresh_erase_starts[bank][psect] + cbr_tb.refresh_prog_starts[bank][psect];
    end
    return total;
  endfunction

  // The committed records of a refresh, read from the log by the model. The
  // bench's own check wants a next slot, which a full log does not have, so
  // the next slot is left to check_log.
  function automatic void check_records(input int bank, input int first,
                                        input cbr_ref_pkg::refresh_predict_t expected,
                                        input string tag);
    cbr_ref_pkg::slot_result_t slot;
    logic [9:0]                entry;
    for (int index = 0; index < expected.records; index++) begin
      slot = cbr_tb.ref_model.read_slot(bank, first + index, cbr_tb.ref_model.active_sector[bank]);
      cbr_tb.check(slot.accepted, $sformatf("%s record %0d in slot %0d", tag, index,
                                            first + index));
      if (!slot.accepted) continue;
      for (int spare = 0; spare < SPARES; spare++) begin
        entry = slot.voted[32+10*spare+:10];
        cbr_tb.check_eq(entry[9:8], expected.record_table[index][spare][9:8], $sformatf(
                        "%s record %0d spare %0d state", tag, index, spare));
        if (cbr_tb.ref_model.state_in_use(entry[9:8])) begin
          cbr_tb.check_eq(entry[7:0], expected.record_table[index][spare][7:0], $sformatf(
                          "%s record %0d spare %0d sector", tag, index, spare));
        end
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // One manual refresh that ends RECORD_ERROR
  // ---------------------------------------------------------------------------
  task automatic run_failing(input int bank, input int sector, input int failing_record,
                             input int expected_spare, input line_t lines[LINES],
                             input int unsigned seed, input string tag,
                             output cbr_ref_pkg::refresh_predict_t expected);
    cbr_ref_pkg::refresh_faults_t        faults;
    logic                         [31:0] status;
    int                                  first_slot;
    int                                  compaction_erases;
    int                                  main_erases;
    logic                         [31:0] value;

    faults             = cbr_tb.ref_model.no_faults();
    faults.record_fail = failing_record;
    expected           = cbr_tb.ref_model.refresh_predict(bank, sector, 1'b0, faults);
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_RECORD_ERROR, {tag, " model status"});
    cbr_tb.check_eq(expected.records, failing_record, {tag, " model records"});
    cbr_tb.check_eq(expected.last_spare, expected_spare, {tag, " model spare in turn"});
    first_slot        = cbr_tb.ref_model.highest_nonblank[bank] + 1;
    compaction_erases = cbr_tb.refresh_erase_starts[bank][PSECT_INFO_BASE+1];
    main_erases       = cbr_tb.refresh_erase_starts[bank][sector];

    cbr_tb.refresh_start(bank, sector);
    cbr_tb.refresh_run_with_reads(bank, sector, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(1'b0, 1'b1, tag);
    cbr_tb.refresh_model_commit(bank, expected);
    cbr_tb.refresh_check_last(bank, sector, 1'b0, expected, tag);
    cbr_tb.refresh_check_table(bank, expected.final_table, tag);
    check_records(bank, first_slot, expected, tag);
    cbr_tb.check(cbr_tb.refresh_erase_starts[bank][PSECT_INFO_BASE+1] > compaction_erases, {
                 tag, " compaction erase of sector 265 tried"});

    // the main sector is erased only after the first record has committed
    if (failing_record == 0) begin
      cbr_tb.check_eq(cbr_tb.refresh_erase_starts[bank][sector], main_erases, {
                      tag, " main sector not erased"});
    end else begin
      cbr_tb.check(cbr_tb.refresh_erase_starts[bank][sector] > main_erases, {
                   tag, " main sector erased"});
    end
    check_rec_error(bank, 1'b1, tag);
    check_log(bank, LOG_SLOTS, tag);
    cbr_tb.refresh_reg_read(IRQ_RAW_OFFSET, value, tag);
    cbr_tb.check_eq(value[IRQ_RAW_RECORD_ERROR_LSB], 1'b1, {tag, " IRQ_RAW.RECORD_ERROR"});
    cbr_tb.refresh_reg_write(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_ERROR_MASK, 1'b0, {
                             tag, " IRQ_RAW clear"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_ref_pkg::refresh_predict_t        expected;
    logic                          [ 9:0] table_value  [SPARES];
    logic                          [ 9:0] home_table   [SPARES];
    line_t                                first_lines  [ LINES];
    line_t                                second_lines [ LINES];
    logic                          [31:0] refresh_status;
    logic                          [31:0] repair_command;
    logic                          [31:0] value;
    int                                   queue        [$];
    int                                   pulses;
    int                                   count;
    int                                   base_count;
    int                                   reads_before;
    bit                                   pending;
    int                                   home_spare;

    cbr_tb.begin_test("refresh_record_fail");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(FIRST_BANK, FIRST_SECTOR, 32'hC030);
    cbr_tb.ci_erase_tail(FIRST_BANK, FIRST_SECTOR, 64);
    cbr_tb.preload_sector_random(SECOND_BANK, SECOND_SECTOR, 32'hC140);
    cbr_tb.ci_erase_tail(SECOND_BANK, SECOND_SECTOR, 64);
    cbr_tb.preload_sector_random(SECOND_BANK, spare_psect(MAPPED_SPARE), 32'hC190);
    cbr_tb.ci_erase_tail(SECOND_BANK, spare_psect(MAPPED_SPARE), 64);

    // Bank 0: every slot holds a clean record, so the first record compacts.
    // Bank 1: one slot left, so the first record appends and the second compacts.
    foreach (table_value[spare]) table_value[spare] = '0;
    table_value[MAPPED_SPARE] = {cbr_ref_pkg::SPARE_MAPPED, 8'(MAPPED_SECTOR)};
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      cbr_tb.preload_record(FIRST_BANK, slot, slot + 1, table_value);
      if (slot < LOG_SLOTS - 1) cbr_tb.preload_record(SECOND_BANK, slot, slot + 1, table_value);
    end
    stick_other_sector(FIRST_BANK);
    stick_other_sector(SECOND_BANK);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.refresh_setup(0, 1'b0);
    check_log(FIRST_BANK, LOG_SLOTS, "first bank after boot");
    check_log(SECOND_BANK, LOG_SLOTS - 1, "second bank after boot");
    check_rec_error(FIRST_BANK, 1'b0, "after boot");
    check_rec_error(SECOND_BANK, 1'b0, "after boot");
    cbr_tb.refresh_check_table(FIRST_BANK, table_value, "first bank after boot");
    cbr_tb.refresh_check_table(SECOND_BANK, table_value, "second bank after boot");
    cbr_tb.refresh_snapshot(FIRST_BANK, FIRST_SECTOR, first_lines);
    cbr_tb.refresh_snapshot(SECOND_BANK, SECOND_SECTOR, second_lines);

    // Second record fails: the sector stays on spare 0 in state 3
    run_failing(SECOND_BANK, SECOND_SECTOR, 1, 0, second_lines, 32'hC1, "second record",
                expected);
    home_spare = expected.last_spare;
    home_table = expected.final_table;
    cbr_tb.check_eq(home_table[home_spare], {cbr_ref_pkg::SPARE_HOME, 8'(SECOND_SECTOR)},
                    "second record: model keeps the sector on the spare in state 3");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(SECOND_BANK, SECOND_SECTOR),
                    spare_psect(home_spare), "second record: model maps the spare");
    cbr_tb.wait_bank_idle(SECOND_BANK);
    cbr_tb.disturb_check_cleared(SECOND_BANK, SECOND_SECTOR, "second record main sector");
    cbr_tb.disturb_check_cleared(SECOND_BANK, spare_psect(home_spare), "second record spare");
    cbr_tb.refresh_check_sector(SECOND_BANK, SECOND_SECTOR, second_lines, 1'b1,
                                "second record after");

    // First record fails: the mapping stays as it was
    run_failing(FIRST_BANK, FIRST_SECTOR, 0, 0, first_lines, 32'hC0, "first record", expected);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(FIRST_BANK, FIRST_SECTOR), FIRST_SECTOR,
                    "first record: model keeps the sector home");
    cbr_tb.wait_bank_idle(FIRST_BANK);
    cbr_tb.disturb_check_cleared(FIRST_BANK, FIRST_SECTOR, "first record");
    cbr_tb.refresh_check_sector(FIRST_BANK, FIRST_SECTOR, first_lines, 1'b1,
                                "first record after");

    // Queued again past the threshold, but a bank with its record error
    // starts no refresh
    cbr_tb.wait_bank_idle(FIRST_BANK);
    cbr_tb.disturb_read(FIRST_BANK, FIRST_SECTOR, base_count, pending, "before the crossing");
    cbr_tb.check_eq(pending, 1'b0, "before the crossing: not pending");
    reads_before = cbr_tb.refresh_strobes[FIRST_BANK][FIRST_SECTOR];
    cbr_tb.refresh_reg_write(DISTURB_THRESHOLD_OFFSET, THRESHOLD, 1'b0, "DISTURB_THRESHOLD");
    cbr_tb.refresh_flush_buffers(FIRST_BANK);
    cbr_tb.refresh_host_lines(FIRST_BANK, FIRST_SECTOR, 0, THRESHOLD + 8, first_lines,
                              "crossing reads");
    cbr_tb.wait_bank_idle(FIRST_BANK);
    count = base_count + cbr_tb.refresh_strobes[FIRST_BANK][FIRST_SECTOR] - reads_before;
    cbr_tb.check(count >= THRESHOLD, "model: count past the threshold");
    cbr_tb.disturb_check(FIRST_BANK, FIRST_SECTOR, count, 1'b1, "queued again");
    queue = '{FIRST_SECTOR};
    cbr_tb.refresh_check_queue(FIRST_BANK, queue, "queued again");

    cbr_tb.refresh_reg_read(REFRESH_STATUS_OFFSET, refresh_status, "before AUTO_REFRESH");
    cbr_tb.refresh_reg_read(REPAIR_CMD_OFFSET, repair_command, "before AUTO_REFRESH");
    pulses = bank_pulses(FIRST_BANK);
    cbr_tb.refresh_set_auto(1'b1);
    cbr_tb.wait_cycles(QUIET_CYCLES);
    cbr_tb.refresh_reg_read(REFRESH_STATUS_OFFSET, value, "AUTO_REFRESH on");
    cbr_tb.check_eq(value, refresh_status, "AUTO_REFRESH on: REFRESH_STATUS unchanged");
    cbr_tb.refresh_reg_read(REPAIR_CMD_OFFSET, value, "AUTO_REFRESH on");
    cbr_tb.check_eq(value, repair_command, "AUTO_REFRESH on: REPAIR_CMD unchanged");
    cbr_tb.check_eq(bank_pulses(FIRST_BANK), pulses, "AUTO_REFRESH on: no pulse in the bank");
    cbr_tb.refresh_check_irq(1'b0, 1'b0, "AUTO_REFRESH on");
    cbr_tb.refresh_check_queue(FIRST_BANK, queue, "AUTO_REFRESH on");
    cbr_tb.wait_bank_idle(FIRST_BANK);
    cbr_tb.disturb_check(FIRST_BANK, FIRST_SECTOR,
                         base_count + cbr_tb.refresh_strobes[FIRST_BANK][FIRST_SECTOR]
                         - reads_before, 1'b1, "AUTO_REFRESH on");
    check_rec_error(FIRST_BANK, 1'b1, "AUTO_REFRESH on");
    cbr_tb.refresh_check_table(FIRST_BANK, table_value, "AUTO_REFRESH on");
    cbr_tb.refresh_set_auto(1'b0);

    // A manual start to that bank is refused and leaves the last result
    cbr_tb.refresh_start(FIRST_BANK, FIRST_SECTOR, 1'b1);
    cbr_tb.wait_cycles(1_000);
    cbr_tb.refresh_reg_read(REFRESH_STATUS_OFFSET, value, "refused start");
    cbr_tb.check_eq(value, refresh_status, "refused start: REFRESH_STATUS unchanged");
    cbr_tb.refresh_reg_read(REPAIR_CMD_OFFSET, value, "refused start");
    cbr_tb.check_eq(value, repair_command, "refused start: REPAIR_CMD unchanged");
    cbr_tb.check_eq(bank_pulses(FIRST_BANK), pulses, "refused start: no pulse in the bank");

    // The boot confirms both mappings and clears the record errors
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    check_rec_error(FIRST_BANK, 1'b0, "after the reboot");
    check_rec_error(SECOND_BANK, 1'b0, "after the reboot");
    check_log(FIRST_BANK, LOG_SLOTS, "first bank after the reboot");
    check_log(SECOND_BANK, LOG_SLOTS, "second bank after the reboot");
    cbr_tb.refresh_check_table(FIRST_BANK, table_value, "first bank after the reboot");
    cbr_tb.refresh_check_table(SECOND_BANK, home_table, "second bank after the reboot");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(SECOND_BANK, SECOND_SECTOR),
                    spare_psect(home_spare), "model: second sector on its spare after the reboot");
    cbr_tb.refresh_check_sector(FIRST_BANK, FIRST_SECTOR, first_lines, 1'b1,
                                "first sector after the reboot");
    cbr_tb.refresh_check_sector(SECOND_BANK, SECOND_SECTOR, second_lines, 1'b1,
                                "second sector after the reboot");
    cbr_tb.finish();
  end

endmodule
