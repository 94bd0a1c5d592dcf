// =============================================================================
// rec_full_unstable.sv : cut compaction into a sector filled by cut rewrites
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int STEADY = 100;
  localparam int TIMEOUT = 600_000;
  localparam int TOP = LOG_SLOTS - 1;
  localparam int OLD_SECTOR = 8;
  localparam int NEW_SECTOR = 9;
  localparam int TABLE_SECTOR = 12;
  localparam int USER_SECTOR = 20;
  localparam int USER_LINE = 5;
  localparam int HOST_LINE = 17;

  // Number of the newest record of sector 264. A boot that refuses the
  // compaction shows the cut record, 0x9D9, in REC_STATE.
  localparam int NEWEST = 12'h9D8;

  // Threshold of a cell that a cut pulse left between nominal (128) and the
  // program-verify code (144). It reads programmed at nominal and erased at
  // the verify code.
  localparam real FAINT_LEVEL = 136.0;

  // Copy 1 of slot 0 of 265: complete, or torn so that the vote still
  // accepts it
  typedef enum int {
    COMPLETE,
    TORN_COPY1
  } slot0_e;

  // What the rule gives after the boot. The boot ends with active sector
  // active, next slot next_slot and number seq_number, and the record write
  // after it commits record_seq into slot record_slot of record_sector.
  typedef struct {
    int         active;
    int         next_slot;
    int         seq_number;
    bit         rewrite;
    int         erased;
    logic [9:0] entries[SPARES];
    int         record_sector;
    int         record_slot;
    int         record_seq;
  } outcome_t;

  logic [9:0] old_entries[SPARES];
  logic [9:0] new_entries[SPARES];
  logic [9:0] next_entries[SPARES];

  // ---------------------------------------------------------------------------
  // Cell state
  // ---------------------------------------------------------------------------
  // Every second cell that must be 0 is left erased, as by a program cut
  // halfway through its pulses
  function automatic logic [CODE_W-1:0] half_torn(input logic [CODE_W-1:0] codeword);
    bit leave;
    leave = 1'b0;
    for (int index = 0; index < CODE_W; index++) begin
      if (codeword[index]) continue;
      if (leave) codeword[index] = 1'b1;
      leave = !leave;
    end
    return codeword;
  endfunction

  function automatic void put_copy(input int bank, input int slot, input int copy,
                                   input logic [CODE_W-1:0] codeword);
    cbr_tb.u_flash.preload_line(bank, INFO_SECTOR_1, LOG_SLOTS * copy + slot, codeword);
  endfunction

  // Every second programmed cell of a copy left at the faint level
  function automatic void faint_copy(input int bank, input int slot, input int copy,
                                     input logic [CODE_W-1:0] codeword);
    bit leave;
    put_copy(bank, slot, copy, codeword);
    leave = 1'b0;
    for (int index = 0; index < CODE_W; index++) begin
      if (codeword[index]) continue;
      if (leave) begin
        cbr_tb.u_flash.force_threshold(bank, INFO_SECTOR_1, LOG_SLOTS * copy + slot, index,
                                       FAINT_LEVEL);
      end
      leave = !leave;
    end
  endfunction

  // Sector 264 full of whole records, slot 63 holding N. Slot 0 of 265
  // holds copies 0 and 1 of N + 1 from the cut compaction, and slots 1 to
  // 63 the rewrites of N + 2, each cut in copy 1. No trim area is written.
  function automatic void build_bank(input int bank, input slot0_e kind);
    logic [CODE_W-1:0] codeword;
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
    cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);

    codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
    put_copy(bank, 0, 0, codeword);
    if (kind == TORN_COPY1) faint_copy(bank, 0, 1, codeword);
    else put_copy(bank, 0, 1, codeword);

    codeword = cbr_tb.ref_model.record_codeword(NEWEST + 2, new_entries);
    for (int slot = 1; slot < LOG_SLOTS; slot++) begin
      put_copy(bank, slot, 0, codeword);
      put_copy(bank, slot, 1, half_torn(codeword));
    end

    cbr_tb.preload_sector_random(bank, OLD_SECTOR, 32'h0800);
    cbr_tb.preload_sector_random(bank, NEW_SECTOR, 32'h0900);
    cbr_tb.preload_sector_random(bank, TABLE_SECTOR, 32'h0C00);
    cbr_tb.preload_sector_random(bank, spare_psect(0), 32'h5000);
    cbr_tb.preload_sector_random(bank, spare_psect(1), 32'h5100);
  endfunction

  // The built cells as the model reads them
  function automatic void check_cells(input int bank, input slot0_e kind, input string tag);
    cbr_ref_pkg::slot_result_t slot_result;
    cbr_ref_pkg::decode_t      copy_one;
    int                        rejected;
    int                        copy2_written;
    slot_result = cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1);
    cbr_tb.check(slot_result.accepted && !slot_result.clean && !slot_result.copy2_written, {
                 tag, " model: slot 0 of 265 accepted, not clean, copy 2 blank"});
    cbr_tb.check_eq(slot_result.stable, kind == COMPLETE, {tag, " model: slot 0 of 265 stable"});
    cbr_tb.check_eq(slot_result.voted, cbr_tb.ref_model.make_record(NEWEST + 1, new_entries), {
                    tag, " model: slot 0 of 265 votes N + 1"});
    if (kind == TORN_COPY1) begin
      copy_one = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
          bank, INFO_SECTOR_1, LOG_SLOTS, cbr_tb.ref_model.nominal_code(bank)));
      cbr_tb.check(!copy_one.single && !copy_one.double_error
                   && copy_one.data == slot_result.voted, {
                   tag, " model: torn copy 1 reads right at nominal"});
    end

    rejected      = 0;
    copy2_written = 0;
    for (int slot = 1; slot < LOG_SLOTS; slot++) begin
      slot_result = cbr_tb.ref_model.read_slot(bank, slot, INFO_SECTOR_1);
      if (!slot_result.blank && !slot_result.accepted) rejected++;
      if (slot_result.copy2_written) copy2_written++;
    end
    cbr_tb.check_eq(rejected, TOP, {tag, " model: slots 1 to 63 of 265 written and rejected"});
    cbr_tb.check_eq(copy2_written, 0, {tag, " model: no copy 2 written in 265"});
    slot_result = cbr_tb.ref_model.read_slot(bank, TOP, INFO_SECTOR_0);
    cbr_tb.check(slot_result.clean && slot_result.voted == cbr_tb.ref_model.make_record(
                 NEWEST, old_entries), {tag, " model: slot 63 of 264 clean with N"});
  endfunction

  // ---------------------------------------------------------------------------
  // Outcomes
  // ---------------------------------------------------------------------------
  // The complete slot 0 is stable, so the boot compacts N + 1 into 264 with
  // N + 3. The torn one is not, so 265 is passed over and cleared, and the
  // record write then compacts into it.
  function automatic outcome_t rule_outcome(input slot0_e kind);
    outcome_t expected;
    if (kind == COMPLETE) begin
      expected.active        = INFO_SECTOR_0;
      expected.next_slot     = 1;
      expected.seq_number    = NEWEST + 3;
      expected.rewrite       = 1'b1;
      expected.erased        = INFO_SECTOR_0;
      expected.entries       = new_entries;
      expected.record_sector = INFO_SECTOR_0;
      expected.record_slot   = 1;
      expected.record_seq    = NEWEST + 4;
    end else begin
      expected.active        = INFO_SECTOR_0;
      expected.next_slot     = LOG_SLOTS;
      expected.seq_number    = NEWEST;
      expected.rewrite       = 1'b0;
      expected.erased        = INFO_SECTOR_1;
      expected.entries       = old_entries;
      expected.record_sector = INFO_SECTOR_1;
      expected.record_slot   = 0;
      expected.record_seq    = NEWEST + 1;
    end
    return expected;
  endfunction

  // The model's decision for the built cells against the rule
  function automatic void check_decision(input int bank, input slot0_e kind,
                                         input outcome_t expected, input string tag);
    if (kind == COMPLETE) begin
      cbr_tb.check_eq(cbr_tb.ref_model.passed_over[bank], -1, {tag, " model: nothing passed over"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_clear[bank], -1, {tag, " model: no clear"});
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], INFO_SECTOR_1, {
                      tag, " model: 265 newer"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], 0, {tag, " model: slot 0 chosen"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], NEWEST + 1, {tag, " model: N + 1 chosen"});
      cbr_tb.check(cbr_tb.ref_model.boot_compact[bank]
                   && !cbr_tb.ref_model.boot_compact_refused[bank], {
                   tag, " model: compacting rewrite allowed"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_rewrite_seq[bank], expected.seq_number, {
                      tag, " model: compaction numbered N + 3"});
    end else begin
      cbr_tb.check_eq(cbr_tb.ref_model.passed_over[bank], INFO_SECTOR_1, {
                      tag, " model: 265 passed over"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_clear[bank], INFO_SECTOR_1, {
                      tag, " model: 265 cleared"});
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], INFO_SECTOR_0, {
                      tag, " model: 264 active"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], TOP, {tag, " model: slot 63 chosen"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], NEWEST, {tag, " model: N chosen"});
      cbr_tb.check(!cbr_tb.ref_model.boot_rewrite[bank]
                   && !cbr_tb.ref_model.boot_compact_refused[bank], {
                   tag, " model: no rewrite, no record error"});
    end
    cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == expected.entries, {tag, " model: mapping"});
  endfunction

  // REC_STATE as the rule gives it, against the register
  task automatic check_state(input int bank, input outcome_t expected, input string tag);
    logic [31:0] value;
    cbr_tb.trim_read(cbr_tb.rec_register(cbr_regs_pkg::REC_STATE_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value, cbr_regs_pkg::REC_STATE_READY_MASK
                    | (expected.rewrite ? cbr_regs_pkg::REC_STATE_BOOT_REWRITE_MASK : 32'd0)
                    | (32'(expected.active - INFO_SECTOR_0) << REC_STATE_ACTIVE_LSB)
                    | (32'(expected.next_slot) << cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB)
                    | 32'(expected.seq_number & 12'hFFF), {tag, " REC_STATE by the rule"});
  endtask

  // 264 after the compacting boot: N + 1's table in slot 0 with N + 3,
  // nothing above it and a blank trim area
  function automatic void check_compacted(input int bank, input outcome_t expected,
                                          input string tag);
    cbr_ref_pkg::slot_result_t slot_result;
    int                        written;
    slot_result = cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_0);
    cbr_tb.check(slot_result.clean, {tag, " slot 0 of 264 clean"});
    cbr_tb.check_eq(slot_result.voted, cbr_tb.ref_model.make_record(expected.seq_number,
                                                                    new_entries), {
                    tag, " slot 0 of 264 holds N + 1's table with N + 3"});
    written = 0;
    for (int slot = 1; slot < LOG_SLOTS; slot++) begin
      if (!cbr_tb.ref_model.read_slot(bank, slot, INFO_SECTOR_0).blank) written++;
    end
    cbr_tb.check_eq(written, 0, {tag, " slots 1 to 63 of 264 blank"});
    for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.read_cells(bank, INFO_SECTOR_0, line,
                                                  cbr_tb.ref_model.blank_code(bank)),
                      {CODE_W{1'b1}}, $sformatf("%s trim line %0d of 264 blank", tag, line));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] pe_register(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 4'd0};
  endfunction

  task automatic user_command(input int bank, input bit erase, input logic [DATA_W-1:0] data,
                              input string tag);
    logic [31:0] status;
    logic        slverr;
    cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_ADDR_OFFSET, bank),
                      (32'(USER_SECTOR) << cbr_regs_pkg::PE_ADDR_SECT_LSB) | 32'(USER_LINE), 1'b0,
                      {tag, " PE_ADDR"});
    for (int word = 0; word < 4; word++) begin
      cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word),
                        data[32*word+:32], 1'b0, {tag, " PE_DATA"});
    end
    cbr_tb.u_apb.write(pe_register(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
                       cbr_regs_pkg::PE_CTRL_START_MASK
                       | (erase ? cbr_regs_pkg::PE_CTRL_OP_MASK : 32'd0), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " start taken"});
    if (slverr !== 1'b0) return;
    cbr_tb.disturb_pe_wait(bank, status, tag);
    cbr_tb.check_eq(status[cbr_regs_pkg::PE_STATUS_STATUS_LSB+:3], PE_OK, {tag, " status OK"});
  endtask

  // Host reads of a line of the sectors that the two tables map apart
  task automatic check_mapping(input int bank, input string tag);
    int sectors[3] = '{OLD_SECTOR, NEW_SECTOR, TABLE_SECTOR};
    int cycles;
    foreach (sectors[index]) begin
      for (int word = 0; word < 4; word++) begin
        cbr_tb.host_read_check(host_addr(bank, sectors[index], HOST_LINE) | 32'(4 * word), tag,
                               1'b0, 3'd2, cycles);
      end
    end
  endtask

  task automatic check_boot(input int bank, input string tag);
    cbr_tb.rec_check_boot_state(bank, tag);
    cbr_tb.refresh_check_table(bank, cbr_tb.ref_model.spare_table[bank], tag);
    cbr_tb.trim_check_table(bank, tag);
  endtask

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------
  task automatic run_case(input slot0_e kind, input bit [1:0] banks);
    outcome_t          expected;
    logic [DATA_W-1:0] data;
    logic [      31:0] status;
    string             tag;
    int                erases[2][2];
    expected = rule_outcome(kind);
    tag = $sformatf("%s banks %b", kind == COMPLETE ? "complete copy 1" : "torn copy 1", banks);

    // A bank outside the case holds one clean record
    for (int bank = 0; bank < 2; bank++) begin
      if (banks[bank]) begin
        build_bank(bank, kind);
        check_cells(bank, kind, $sformatf("%s bank %0d", tag, bank));
      end else begin
        cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
        cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, 1, 1, old_entries);
      end
      for (int index = 0; index < 2; index++) begin
        erases[bank][index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
      end
    end

    // Boot on the built cells
    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < 2; bank++) begin
      string bank_tag;
      int    kept;
      bank_tag = $sformatf("%s bank %0d", tag, bank);
      check_boot(bank, {bank_tag, " boot"});
      if (!banks[bank]) continue;
      check_decision(bank, kind, expected, bank_tag);
      check_state(bank, expected, {bank_tag, " boot"});
      check_mapping(bank, {bank_tag, " boot"});
      kept = expected.erased == INFO_SECTOR_0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
      cbr_tb.check(cbr_tb.rf_erase_rises[bank][expected.erased]
                   > erases[bank][expected.erased-INFO_SECTOR_0], $sformatf(
                   "%s: erase pulse on %0d", bank_tag, expected.erased));
      cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][kept], erases[bank][kept-INFO_SECTOR_0],
                      $sformatf("%s: no erase pulse on %0d", bank_tag, kept));
      if (kind == COMPLETE) begin
        check_compacted(bank, expected, bank_tag);
        cbr_tb.check(cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1).stable, {
                     bank_tag, " slot 0 of 265 kept"});
      end else begin
        cbr_tb.check(cbr_tb.ref_model.erase_verified(bank, INFO_SECTOR_1), {
                     bank_tag, ": sector 265 erased by the boot"});
        cbr_tb.check(cbr_tb.ref_model.read_slot(bank, TOP, INFO_SECTOR_0).clean, {
                     bank_tag, ": slot 63 of 264 kept"});
      end
    end

    // User erase and program, then a record write
    for (int bank = 0; bank < 2; bank++) begin
      string bank_tag;
      if (!banks[bank]) continue;
      bank_tag = $sformatf("%s bank %0d", tag, bank);
      for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
      user_command(bank, 1'b1, data, {bank_tag, " user erase"});
      user_command(bank, 1'b0, data, {bank_tag, " user program"});
      cbr_tb.check_eq(cbr_tb.ref_model.host_line(host_addr(bank, USER_SECTOR, USER_LINE)).data,
                      data, {bank_tag, " model: line programmed"});
      for (int word = 0; word < 4; word++) begin
        int cycles;
        cbr_tb.host_read_check(host_addr(bank, USER_SECTOR, USER_LINE) | 32'(4 * word), {
                               bank_tag, " programmed line"}, 1'b0, 3'd2, cycles);
      end

      cbr_tb.ref_model.boot_load(bank);
      cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(bank),
                      expected.record_sector == expected.active ? expected.record_slot : -1, {
                      bank_tag, " model: slot of the record write"});
      cbr_tb.check(cbr_tb.ref_model.compaction_allowed(bank), {
                   bank_tag, " model: compaction erase allowed"});
      for (int index = 0; index < 2; index++) begin
        erases[bank][index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
      end
      cbr_tb.test_mode_on();
      cbr_tb.rec_write_start(bank, next_entries);
      cbr_tb.rec_wait_done(bank, status, TIMEOUT);
      cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                      | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {bank_tag, " record write committed"});
      if (expected.record_sector != expected.active) begin
        cbr_tb.check(cbr_tb.rf_erase_rises[bank][expected.record_sector]
                     > erases[bank][expected.record_sector-INFO_SECTOR_0], {
                     bank_tag, " record write erased its target"});
      end else begin
        cbr_tb.check(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0] == erases[bank][0]
                     && cbr_tb.rf_erase_rises[bank][INFO_SECTOR_1] == erases[bank][1], {
                     bank_tag, " record write erased nothing"});
      end

      cbr_tb.ref_model.boot_load(bank);
      cbr_tb.ref_model.buffer_invalidate(bank);
      cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == expected.record_sector
                   && cbr_tb.ref_model.boot_slot[bank] == expected.record_slot
                   && cbr_tb.ref_model.boot_seq[bank] == expected.record_seq, {
                   bank_tag, " model: record where the rule puts it"});
      cbr_tb.check(cbr_tb.ref_model.read_slot(bank, expected.record_slot,
                                              expected.record_sector).clean, {
                   bank_tag, " model: record slot clean"});
      cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == next_entries, {
                   bank_tag, " model: record table"});
      cbr_tb.check_log_state(bank, expected.record_sector, expected.record_seq,
                             expected.record_slot + 1, expected.rewrite, next_entries, {
                             bank_tag, " record write"});
      check_mapping(bank, {bank_tag, " record write"});
    end

    // The next boot keeps the record
    for (int bank = 0; bank < 2; bank++) begin
      for (int index = 0; index < 2; index++) begin
        erases[bank][index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
      end
    end
    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < 2; bank++) begin
      string bank_tag;
      bank_tag = $sformatf("%s bank %0d next boot", tag, bank);
      check_boot(bank, bank_tag);
      if (!banks[bank]) continue;
      cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == expected.record_sector
                   && cbr_tb.ref_model.boot_slot[bank] == expected.record_slot
                   && cbr_tb.ref_model.boot_seq[bank] == expected.record_seq
                   && !cbr_tb.ref_model.boot_rewrite[bank]
                   && cbr_tb.ref_model.passed_over[bank] < 0, {
                   bank_tag, " model: record kept without a rewrite"});
      cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == next_entries, {
                   bank_tag, " model: written table"});
      check_mapping(bank, bank_tag);
      for (int index = 0; index < 2; index++) begin
        cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index], erases[bank][index],
                        $sformatf("%s: no erase of %0d", bank_tag, INFO_SECTOR_0 + index));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_tb.begin_test("rec_full_unstable");

    // Erased cells without the weak tail, which can reach the blank-check
    // code and make a blank copy 2 read written
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) begin
      old_entries[spare] = '0;
      new_entries[spare] = '0;
    end
    old_entries[0]  = {2'd1, 8'(OLD_SECTOR)};
    new_entries[0]  = {2'd1, 8'(NEW_SECTOR)};
    next_entries    = old_entries;
    next_entries[1] = {2'd1, 8'(TABLE_SECTOR)};

    for (int kind = COMPLETE; kind <= TORN_COPY1; kind++) begin
      run_case(slot0_e'(kind), 2'b01);
      run_case(slot0_e'(kind), 2'b10);
      run_case(slot0_e'(kind), 2'b11);
    end
    cbr_tb.finish();
  end

endmodule
