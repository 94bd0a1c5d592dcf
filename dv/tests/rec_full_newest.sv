// =============================================================================
// rec_full_newest.sv : full log with a drifted or torn newest record
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int STEADY = 100;
  localparam int TIMEOUT = 600_000;
  localparam int OLD_SECTOR = 8;
  localparam int NEW_SECTOR = 9;
  localparam int RELOCATED = 30;
  localparam int DRIFT_CELL = 41;

  typedef enum int {
    DRIFTED,
    TORN
  } fault_e;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void spare_entries(input int lsect, output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[0] = {2'd1, 8'(lsect)};
  endfunction

  function automatic void erase_info();
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_1);
  endfunction

  // Boot state, mapping and trim table against the models
  task automatic check_boot(input string tag);
    cbr_tb.rec_check_boot_state(BANK, tag);
    cbr_tb.refresh_check_table(BANK, cbr_tb.ref_model.spare_table[BANK], tag);
    cbr_tb.trim_check_table(BANK, tag);
    cbr_tb.note($sformatf("%s: active %0d, chosen slot %0d, rewrite %0d, compaction %0d, refused %0d",
                          tag, cbr_tb.ref_model.active_sector[BANK], cbr_tb.ref_model.boot_slot[BANK],
                          cbr_tb.ref_model.boot_rewrite[BANK], cbr_tb.ref_model.boot_compact[BANK],
                          cbr_tb.ref_model.boot_compact_refused[BANK]));
  endtask

  // Sector 264 holds slots 0 to 62 with the old table and its trim area.
  // The newest record, with the new table, goes into slot 63 either by the
  // backdoor with one cell of one copy flipped, or by a record write cut by
  // reset in that copy.
  task automatic build_case(input fault_e fault, input int copy, input string tag);
    logic [9:0] old_entries[SPARES];
    logic [9:0] new_entries[SPARES];
    bit         reached;
    spare_entries(OLD_SECTOR, old_entries);
    spare_entries(NEW_SECTOR, new_entries);
    erase_info();
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 1, uniform_table(20, 30, 1, 1, 0));
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, LOG_SLOTS - 1, 1, old_entries);
    if (fault == DRIFTED) begin
      cbr_tb.preload_log(BANK, INFO_SECTOR_0, LOG_SLOTS - 1, 1, LOG_SLOTS, new_entries);
      cbr_tb.rec_flip_cell(BANK, INFO_SECTOR_0, LOG_SLOTS * copy + LOG_SLOTS - 1, DRIFT_CELL);
      return;
    end
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(BANK), LOG_SLOTS - 1, {
                    tag, " model: slot 63 next"});
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(BANK, new_entries);
    cbr_tb.rec_wait_info_pulse(BANK, LOG_SLOTS * copy + LOG_SLOTS - 1,
                               LOG_SLOTS * copy + LOG_SLOTS - 1, TIMEOUT, reached);
    cbr_tb.note($sformatf("%s: reset in copy %0d of slot 63", tag, copy));
  endtask

  // A relocation after the boot, with its outcome from the model. A bank
  // whose boot was refused its compaction holds the record error, and the
  // start gets PSLVERR.
  task automatic relocate(input string tag);
    logic           [ 9:0] entries        [SPARES];
    logic           [31:0] status;
    repair_status_e        expected;
    logic                  slverr;
    int                    spare;
    int                    next_slot;
    int                    active;
    bit                    record_written;
    bit                    refused;
    refused = cbr_tb.ref_model.boot_compact_refused[BANK];
    cbr_tb.ref_model.boot_load(BANK);
    expected = cbr_tb.ref_model.repair_predict(BANK, RELOCATED, REPAIR_NO_COPY, '0, 1'b0, entries,
                                               spare, record_written);
    next_slot = cbr_tb.ref_model.next_record_slot(BANK);
    next_slot = next_slot + 1 < LOG_SLOTS ? next_slot + 1 : -1;
    active    = cbr_tb.ref_model.active_sector[BANK];
    cbr_tb.disturb_repair_start(BANK, RELOCATED, int'(REPAIR_NO_COPY), tag, refused, slverr);
    if (refused) begin
      entries = cbr_tb.ref_model.spare_table[BANK];
    end else begin
      cbr_tb.disturb_repair_wait(status, tag);
      cbr_tb.check_eq((status & cbr_regs_pkg::REPAIR_STATUS_STATUS_MASK)
                      >> cbr_regs_pkg::REPAIR_STATUS_STATUS_LSB, int'(expected), $sformatf(
                      "%s REPAIR_STATUS.STATUS (expected %s)", tag, expected.name()));
    end
    cbr_tb.ref_model.boot_load(BANK);
    cbr_tb.ref_model.buffer_invalidate(BANK);
    cbr_tb.refresh_check_table(BANK, entries, tag);
    if (!refused && expected == REPAIR_OK) begin
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[BANK], active, {tag, " same active sector"});
      cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(BANK), next_slot, {
                      tag, " one record appended"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    string tag;

    cbr_tb.begin_test("rec_full_newest");
    for (int fault = DRIFTED; fault <= TORN; fault++) begin
      for (int copy = 0; copy < RECORD_COPIES; copy++) begin
        tag = $sformatf("%s copy %0d", fault_e'(fault) == DRIFTED ? "drifted" : "torn", copy);
        build_case(fault_e'(fault), copy, tag);
        cbr_tb.trim_power_on(STEADY);
        check_boot({tag, " boot"});

        // A corrected bit in one copy leaves the record whole, so the boot
        // rewrite compacts. A torn copy can leave the record error.
        if (fault_e'(fault) == DRIFTED) begin
          cbr_tb.check(cbr_tb.ref_model.boot_compact[BANK]
                       && !cbr_tb.ref_model.boot_compact_refused[BANK],
                       {tag, " model: the boot rewrite compacts"});
        end
        relocate({tag, " relocation"});
        cbr_tb.trim_power_on(STEADY);
        check_boot({tag, " next boot"});
        if (fault_e'(fault) == DRIFTED) begin
          cbr_tb.check(!cbr_tb.ref_model.boot_compact_refused[BANK], {
                       tag, " log writable after the relocation and a boot"});
        end
      end
    end
    cbr_tb.finish();
  end

endmodule
