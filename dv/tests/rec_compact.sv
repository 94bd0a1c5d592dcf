// =============================================================================
// rec_compact.sv : log compaction between the information sectors
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int STEADY = 100;
  localparam int TIMEOUT = 600_000;

  typedef enum int {
    CUT_ERASE,
    CUT_TRIM,
    CUT_COPY_0,
    CUT_COPY_1,
    CUT_COPY_2,
    CUT_COMMITTED
  } cut_e;

  // ---------------------------------------------------------------------------
  // Pulses of bank 0 on one information sector
  // ---------------------------------------------------------------------------
  int target_sector = -1;
  int erase_cycles;
  int trim_pulses;
  int copy_pulses   [3];
  bit prog_on;

  always @(posedge cbr_tb.clk) begin
    int psect;
    int line;
    psect = int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]);
    line  = int'(cbr_tb.fm_addr[BANK][LINE_W-1:0]);
    if (psect == target_sector) begin
      if (cbr_tb.fm_erase_en[BANK] === 1'b1) erase_cycles++;
      if (cbr_tb.fm_prog_en[BANK] === 1'b1 && !prog_on) begin
        if (line >= AREA_LINE && line < AREA_LINE + 6) trim_pulses++;
        else if (line % LOG_SLOTS == 0 && line / LOG_SLOTS < 3) copy_pulses[line/LOG_SLOTS]++;
      end
    end
    prog_on = cbr_tb.fm_prog_en[BANK] === 1'b1;
  end

  function automatic void clear_pulses(input int psect);
    target_sector  = psect;
    erase_cycles   = 0;
    trim_pulses    = 0;
    copy_pulses    = '{0, 0, 0};
  endfunction

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void spare_entries(input int lsect, output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    if (lsect >= 0) entries[lsect%SPARES] = {2'd1, 8'(lsect)};
  endfunction

  function automatic table_t table_of(input int shift);
    return uniform_table(20 + shift, 30, shift % 5, shift % 5, 0);
  endfunction

  // Record write through REC_CTRL, committed
  task automatic record_write(input logic [9:0] entries[SPARES], input string tag);
    logic [31:0] status;
    cbr_tb.rec_write_start(BANK, entries);
    cbr_tb.rec_wait_done(BANK, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " committed"});
  endtask

  // After a boot: REC_STATE and the mapping as the model reads the cells,
  // and the test's own expectation of the active sector and table. A boot
  // that compacts ends with the other sector active.
  task automatic check_boot(input int psect, input logic [9:0] entries[SPARES], input string tag);
    bit rewrite;
    bit compact;
    int active;
    rewrite = cbr_tb.ref_model.boot_rewrite[BANK];
    compact = cbr_tb.ref_model.boot_compact[BANK] && !cbr_tb.ref_model.boot_compact_refused[BANK];
    active  = cbr_tb.ref_model.active_sector[BANK];
    if (compact) active = active == INFO_SECTOR_0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
    cbr_tb.check_eq(active, psect, {tag, " model: active sector"});
    for (int spare = 0; spare < SPARES; spare++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.spare_table[BANK][spare], entries[spare], $sformatf(
                      "%s model: spare %0d", tag, spare));
    end
    cbr_tb.check_log_state(BANK, active,
                           compact ? cbr_tb.ref_model.boot_rewrite_seq[BANK] :
                                     cbr_tb.ref_model.boot_seq[BANK] + (rewrite ? 1 : 0),
                           compact ? 1 :
                                     cbr_tb.ref_model.highest_nonblank[BANK] + 1 + (rewrite ? 1 : 0),
                           rewrite, cbr_tb.ref_model.spare_table[BANK], tag);
    cbr_tb.trim_check_status(tag);
    cbr_tb.trim_check_table(BANK, tag);
  endtask

  // Every slot of a log still holds the record preloaded there
  function automatic void check_log_whole(input int psect, input int count, input int first_seq,
                                          input logic [9:0] entries[SPARES], input string tag);
    cbr_ref_pkg::slot_result_t result;
    int                        bad;
    bad = 0;
    for (int slot = 0; slot < count; slot++) begin
      result = cbr_tb.ref_model.read_slot(BANK, slot, psect);
      if (!result.accepted || result.voted != cbr_tb.ref_model.make_record(first_seq + slot, entries))
        bad++;
    end
    cbr_tb.check_eq(bad, 0, {tag, " old log whole"});
  endfunction

  // The trim area of a sector holds the table with the sequence number
  function automatic void check_area(input int psect, input int seq_number,
                                     input table_t table_value, input string tag);
    area_t area;
    area = cbr_tb.trim_model.read_area(cbr_tb.ref_model, BANK, psect);
    cbr_tb.check(area.accepted, {tag, " trim area accepted"});
    cbr_tb.check_eq(area.word, cbr_tb.trim_model.make_word(seq_number, table_value), {
                    tag, " trim area word"});
  endfunction

  // One cell of a line flipped as programmed or erased
  function automatic void flip_cell(input int psect, input int line, input int index);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.u_flash.read_ideal(BANK, psect, line, 128);
    codeword[index] = ~codeword[index];
    cbr_tb.u_flash.preload_line(BANK, psect, line, codeword);
  endfunction

  function automatic void erase_info();
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_1);
  endfunction

  task automatic blank_copies(input int psect, input bit [2:0] copies);
    for (int copy = 0; copy < 3; copy++) begin
      if (copies[copy]) begin
        cbr_tb.u_flash.preload_line(BANK, psect, AREA_LINE + 2 * copy, {CODE_W{1'b1}});
        cbr_tb.u_flash.preload_line(BANK, psect, AREA_LINE + 2 * copy + 1, {CODE_W{1'b1}});
      end
    end
  endtask

  // Cuts power, or resets the design alone, at a phase of a compaction into
  // sector 265, with the full log of sector 264 and an older log in sector
  // 265.
  task automatic cut_case(input cut_e cut, input bit by_reset = 1'b0);
    logic [ 9:0] old_entries  [SPARES];
    logic [ 9:0] new_entries  [SPARES];
    logic [ 9:0] final_entries[SPARES];
    logic [31:0] status;
    string       tag;
    int          waited;
    int          final_sector;
    bit          reached;
    tag = by_reset ? {cut.name(), " by reset"} : cut.name();
    spare_entries(3, old_entries);
    spare_entries(12, new_entries);
    erase_info();
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 100, table_of(2));
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, LOG_SLOTS, 100, old_entries);
    cbr_tb.preload_log(BANK, INFO_SECTOR_1, 0, 10, 30, new_entries);
    cbr_tb.trim_power_on(STEADY);
    check_boot(INFO_SECTOR_0, old_entries, {tag, " before"});

    clear_pulses(INFO_SECTOR_1);
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(BANK, new_entries);
    waited  = 0;
    reached = 1'b0;
    while (!reached && waited < TIMEOUT) begin
      cbr_tb.wait_cycles(1);
      waited++;
      case (cut)
        CUT_ERASE:  reached = erase_cycles >= 1000;
        CUT_TRIM:   reached = trim_pulses >= 2;
        CUT_COPY_0: reached = copy_pulses[0] >= 1;
        CUT_COPY_1: reached = copy_pulses[1] >= 1;
        CUT_COPY_2: reached = copy_pulses[2] >= 1;
        default:    reached = 1'b1;
      endcase
    end
    cbr_tb.check(reached, {tag, " phase reached"});
    if (cut == CUT_COMMITTED) begin
      cbr_tb.rec_wait_done(BANK, status, TIMEOUT);
      cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                      | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " committed"});
    end else begin
      cbr_tb.wait_cycles(20);
    end
    if (!by_reset) cbr_tb.u_flash.power_loss();
    cbr_tb.trim_power_on(STEADY);

    // A cut before the trim area of the new sector is whole keeps the old
    // sector, and one in copy 2 of the record finds two whole copies. Once
    // the trim area is whole, its word is taken, so the boot finishes the
    // compaction with the old table unless the new record is accepted. A cut
    // in copy 1 may resolve to either table, and stays.
    final_sector = INFO_SECTOR_1;
    final_entries = old_entries;
    if (cut inside {CUT_ERASE, CUT_TRIM}) begin
      final_sector = INFO_SECTOR_0;
      check_boot(INFO_SECTOR_0, old_entries, {tag, " after the cut"});
    end else if (cut == CUT_COPY_0) begin
      check_boot(INFO_SECTOR_1, old_entries, {tag, " after the cut"});
      cbr_tb.check_eq(cbr_tb.ref_model.read_slot(BANK, 0, INFO_SECTOR_1).voted,
                      cbr_tb.ref_model.make_record(100 + LOG_SLOTS + 1, old_entries), {
                      tag, " old table in slot 0 of the other sector"});
      check_area(INFO_SECTOR_1, 100 + LOG_SLOTS + 1, table_of(2), tag);
    end else if (cut == CUT_COPY_2 || cut == CUT_COMMITTED) begin
      final_entries = new_entries;
      check_boot(INFO_SECTOR_1, new_entries, {tag, " after the cut"});
      check_area(INFO_SECTOR_1, 100 + LOG_SLOTS, table_of(2), tag);
    end else begin
      if (cbr_tb.ref_model.active_sector[BANK] == INFO_SECTOR_1) final_entries = new_entries;
      cbr_tb.note($sformatf("%s resolved to the %s table", tag,
                            cbr_tb.ref_model.active_sector[BANK] == INFO_SECTOR_1 ? "new" : "old"));
      check_boot(INFO_SECTOR_1, final_entries, {tag, " after the cut"});
    end
    check_log_whole(INFO_SECTOR_0, LOG_SLOTS, 100, old_entries, tag);
    cbr_tb.trim_power_on(STEADY);
    check_boot(final_sector, final_entries, {tag, " next boot"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] status;
    int          seq_number;
    int          waited;

    cbr_tb.begin_test("rec_compact");

    // Three compactions, 264 to 265 to 264 to 265, each followed by a boot
    erase_info();
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 1, table_of(0));
    spare_entries(-1, entries);
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, 62, 1, entries);
    cbr_tb.trim_power_on(STEADY);
    check_boot(INFO_SECTOR_0, entries, "first boot");
    cbr_tb.test_mode_on();
    spare_entries(1, entries);
    record_write(entries, "slot 62");
    spare_entries(2, entries);
    record_write(entries, "slot 63");
    seq_number = 64;
    for (int round = 0; round < 3; round++) begin
      int from;
      int to;
      from = round % 2 == 0 ? INFO_SECTOR_0 : INFO_SECTOR_1;
      to   = round % 2 == 0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
      clear_pulses(to);
      spare_entries(4 + round, entries);
      begin
        int psect;
        int slot;
        int next_seq;
        bit compacts;
        cbr_tb.trim_model.next_write(cbr_tb.ref_model, BANK, psect, slot, next_seq, compacts);
        cbr_tb.check(compacts && psect == to && slot == 0 && next_seq == seq_number + 1, $sformatf(
                     "model: write %0d compacts into slot 0 of sector %0d", round, to));
      end
      record_write(entries, $sformatf("compaction %0d", round));
      seq_number++;
      cbr_tb.check(erase_cycles > 0 && trim_pulses > 0 && copy_pulses[0] > 0, $sformatf(
                   "compaction %0d erased, wrote the trim area and the record", round));
      check_area(to, seq_number, table_of(0), $sformatf("compaction %0d", round));
      cbr_tb.check_eq(cbr_tb.ref_model.read_slot(BANK, 0, to).voted,
                      cbr_tb.ref_model.make_record(seq_number, entries), $sformatf(
                      "compaction %0d record in slot 0", round));
      cbr_tb.trim_power_on(STEADY);
      check_boot(to, entries, $sformatf("boot after compaction %0d", round));
      cbr_tb.check_eq(cbr_tb.trim_model.boot_sector[BANK], to, "model: table of the new sector");

      // Fill the new sector by the backdoor for the next round
      cbr_tb.preload_log(BANK, to, 1, LOG_SLOTS - 1, seq_number + 1, entries);
      seq_number += LOG_SLOTS - 1;
      cbr_tb.trim_power_on(STEADY);
      check_boot(to, entries, $sformatf("boot with sector %0d full", to));
      cbr_tb.test_mode_on();
    end

    // Compaction with no table in use leaves the new trim area blank
    erase_info();
    spare_entries(5, entries);
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, LOG_SLOTS, 1, entries);
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check(!cbr_tb.trim_model.in_use[BANK], "model: no table");
    cbr_tb.test_mode_on();
    spare_entries(6, entries);
    record_write(entries, "compaction without a table");
    for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.read_cells(BANK, INFO_SECTOR_1, line,
                                                  cbr_tb.ref_model.blank_code(BANK)),
                      {CODE_W{1'b1}}, $sformatf("trim area line %0d left blank", line));
    end
    cbr_tb.trim_power_on(STEADY);
    check_boot(INFO_SECTOR_1, entries, "boot after a compaction without a table");

    // A boot rewrite with no blank slot left compacts with the number plus two
    erase_info();
    spare_entries(9, entries);
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 1, table_of(0));
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, LOG_SLOTS - 1, 1, entries);
    flip_cell(INFO_SECTOR_0, LOG_SLOTS - 1, 17);
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check(cbr_tb.ref_model.boot_rewrite[BANK] && cbr_tb.ref_model.boot_compact[BANK]
                 && !cbr_tb.ref_model.boot_compact_refused[BANK],
                 "model: torn top slot of a full log needs a compacting rewrite");
    cbr_tb.check_log_state(BANK, INFO_SECTOR_1, cbr_tb.ref_model.boot_rewrite_seq[BANK], 1, 1'b1,
                           entries, "boot rewrite into a full log");
    check_area(INFO_SECTOR_1, cbr_tb.ref_model.boot_rewrite_seq[BANK], table_of(0), "boot rewrite");
    cbr_tb.trim_power_on(STEADY);
    check_boot(INFO_SECTOR_1, entries, "boot after the rewrite");

    // With copy 1 uncorrectable in every slot no slot is whole or stable.
    // The boot may still compact while sector 265 holds no accepted record,
    // and is refused the compaction while 265 holds an older log.
    for (int trial = 0; trial < 2; trial++) begin
      string tag;
      tag = trial == 0 ? "uncorrectable copies 1, 265 erased"
                       : "uncorrectable copies 1, older log in 265";
      erase_info();
      spare_entries(9, entries);
      cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 1, table_of(0));
      cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, LOG_SLOTS, 1, entries);
      for (int slot = 0; slot < LOG_SLOTS; slot++) begin
        flip_cell(INFO_SECTOR_0, LOG_SLOTS + slot, 17);
        flip_cell(INFO_SECTOR_0, LOG_SLOTS + slot, 18);
      end
      if (trial == 1) cbr_tb.preload_log(BANK, INFO_SECTOR_1, 0, 10, 4000, entries);
      cbr_tb.trim_power_on(STEADY);
      if (trial == 0) begin
        cbr_tb.check(cbr_tb.ref_model.boot_rewrite[BANK] && cbr_tb.ref_model.boot_compact[BANK]
                     && !cbr_tb.ref_model.boot_compact_refused[BANK], {
                     tag, " model: the boot compacts"});
        cbr_tb.check_log_state(BANK, INFO_SECTOR_1, cbr_tb.ref_model.boot_rewrite_seq[BANK], 1,
                               1'b1, entries, tag);
        check_area(INFO_SECTOR_1, cbr_tb.ref_model.boot_rewrite_seq[BANK], table_of(0), tag);
        cbr_tb.trim_power_on(STEADY);
        check_boot(INFO_SECTOR_1, entries, {tag, " next boot"});
        continue;
      end
      cbr_tb.check(cbr_tb.ref_model.boot_rewrite[BANK] && cbr_tb.ref_model.boot_compact_refused[BANK]
                   && cbr_tb.ref_model.boot_slot[BANK] == LOG_SLOTS - 1, {
                   tag, " model: the boot is refused its compaction"});
      cbr_tb.trim_read(cbr_tb.rec_register(cbr_regs_pkg::REC_STATE_OFFSET, BANK), status,
                       "REC_STATE");
      cbr_tb.check_eq(status, cbr_regs_pkg::REC_STATE_READY_MASK
                      | cbr_regs_pkg::REC_STATE_BOOT_REWRITE_MASK
                      | cbr_regs_pkg::REC_STATE_REC_ERROR_MASK
                      | (32'(LOG_SLOTS) << cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB)
                      | 32'(cbr_tb.ref_model.boot_seq[BANK]), {tag, " REC_STATE"});
      for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
        cbr_tb.check_eq(cbr_tb.ref_model.read_cells(BANK, INFO_SECTOR_1, line,
                                                    cbr_tb.ref_model.blank_code(BANK)),
                        {CODE_W{1'b1}}, $sformatf("%s: trim area line %0d blank", tag, line));
      end
      check_log_whole(INFO_SECTOR_1, 10, 4000, entries, {tag, " 265"});
      check_log_whole(INFO_SECTOR_0, LOG_SLOTS, 1, entries, tag);
    end

    // A compaction whose erase fails raises the record error and keeps the
    // old sector
    erase_info();
    spare_entries(10, entries);
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, LOG_SLOTS, 1, entries);
    cbr_tb.u_flash.stick_cell(BANK, INFO_SECTOR_1, 300, 5, 200.0);
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.test_mode_on();
    begin
      logic [9:0] other[SPARES];
      spare_entries(11, other);
      cbr_tb.rec_write_start(BANK, other);
      cbr_tb.rec_wait_done(BANK, status, TIMEOUT);
    end
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_ERROR_MASK, "failed compaction erase ends with an error");
    cbr_tb.trim_read(cbr_regs_pkg::IRQ_RAW_OFFSET, status, "IRQ_RAW");
    cbr_tb.check_eq(status[cbr_regs_pkg::IRQ_RAW_RECORD_ERROR_LSB], 1'b1, "RECORD_ERROR raised");
    cbr_tb.trim_read(cbr_tb.rec_register(cbr_regs_pkg::REC_STATE_OFFSET, BANK), status, "REC_STATE");
    cbr_tb.check_eq(status[cbr_regs_pkg::REC_STATE_REC_ERROR_LSB], 1'b1, "REC_STATE.REC_ERROR");
    cbr_tb.check_eq(status[REC_STATE_ACTIVE_LSB], 1'b0, "sector 264 still active");
    cbr_tb.trim_power_on(STEADY);
    check_boot(INFO_SECTOR_0, entries, "boot after a failed compaction");
    check_log_whole(INFO_SECTOR_0, LOG_SLOTS, 1, entries, "failed compaction");

    // Resets at each phase of a compaction
    for (int cut = CUT_ERASE; cut <= CUT_COMMITTED; cut++) cut_case(cut_e'(cut));
    for (int cut = CUT_COPY_0; cut <= CUT_COPY_2; cut++) cut_case(cut_e'(cut), 1'b1);

    // Trim areas: one bad copy is outvoted, two bad copies or a torn area
    // reject the table and the other sector's table is used
    spare_entries(7, entries);
    for (int trial = 0; trial < 3; trial++) begin
      erase_info();
      cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, 4, 1, entries);
      cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 5, table_of(1));
      case (trial)
        0: cbr_tb.preload_trim_area(BANK, INFO_SECTOR_1, 6, table_of(3), 3'b010);
        1: cbr_tb.preload_trim_area(BANK, INFO_SECTOR_1, 6, table_of(3), 3'b101);
        default: begin
          cbr_tb.preload_trim_area(BANK, INFO_SECTOR_1, 6, table_of(3));
          blank_copies(INFO_SECTOR_1, 3'b110);
        end
      endcase
      cbr_tb.trim_power_on(STEADY);
      cbr_tb.check_eq(cbr_tb.trim_model.boot_sector[BANK], trial == 0 ? INFO_SECTOR_1 : INFO_SECTOR_0,
                      $sformatf("model: trim area trial %0d", trial));

      // A word taken from 265, which has no record, finishes that compaction.
      // An untaken area there is erased.
      check_boot(trial == 0 ? INFO_SECTOR_1 : INFO_SECTOR_0, entries, $sformatf(
                 "trim area trial %0d", trial));
      if (trial == 0) begin
        check_area(INFO_SECTOR_1, 6, table_of(3), "trim area trial 0");
      end else begin
        for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
          cbr_tb.check_eq(cbr_tb.ref_model.read_cells(BANK, INFO_SECTOR_1, line,
                                                      cbr_tb.ref_model.blank_code(BANK)),
                          {CODE_W{1'b1}}, $sformatf("trim area trial %0d line %0d erased", trial,
                                                   line));
        end
      end
      cbr_tb.trim_power_on(STEADY);
      check_boot(trial == 0 ? INFO_SECTOR_1 : INFO_SECTOR_0, entries, $sformatf(
                 "trim area trial %0d next boot", trial));
    end

    // Reset during a store, in its erase and after its commit
    for (int trial = 0; trial < 2; trial++) begin
      erase_info();
      spare_entries(8, entries);
      cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, 3, 20, entries);
      cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 20, table_of(4));
      cbr_tb.trim_power_on(STEADY);
      cbr_tb.test_mode_on();
      clear_pulses(INFO_SECTOR_1);
      cbr_tb.rec_store_start(BANK);
      cbr_tb.rec_store_start(BANK, 1'b1);
      if (trial == 0) begin
        waited = 0;
        while (erase_cycles < 500 && waited < TIMEOUT) begin
          cbr_tb.wait_cycles(1);
          waited++;
        end
        cbr_tb.check(erase_cycles >= 500, "store erasing");
      end else begin
        cbr_tb.rec_wait_done(BANK, status, TIMEOUT);
        cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                        | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, "store committed");
      end
      cbr_tb.u_flash.power_loss();
      cbr_tb.trim_power_on(STEADY);
      check_boot(trial == 0 ? INFO_SECTOR_0 : INFO_SECTOR_1, entries, $sformatf(
                 "store cut %0d", trial));
      if (trial == 1) check_area(INFO_SECTOR_1, 23, table_of(4), "store");
    end

    cbr_tb.finish();
  end

endmodule
