// =============================================================================
// rec_pass_over.sv : passed-over sectors and the compaction erase conditions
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
  localparam int LOCKED_BOOTS = 3;
  localparam int DRIFT_SLOT = 14;
  localparam int DRIFT_CELL = 43;

  // Threshold of a drifted erased cell, between the blank-check code (120)
  // and nominal (128), so that its copy reads written at the blank check
  // and blank at nominal
  localparam real DRIFT_LEVEL = 125.0;

  // Newest record of the full sector 264 in the cases that have one
  localparam int NEWEST = 100;

  typedef enum int {
    TRIM_CUT,
    BLANK_PART,
    STABLE_LOWER,
    RESIDUAL,
    DRIFTED_COPY2
  } case_e;

  // What the rule gives for a case. The compaction goes into target with
  // the number final_seq, and table_value is the trim table in use.
  typedef struct {
    int         passed_over;
    int         active;
    int         chosen;
    int         chosen_seq;
    bit         compacts;
    bit         refused;
    int         target;
    int         final_seq;
    bit         trim;
    table_t     table_value;
    logic [9:0] entries[SPARES];
  } outcome_t;

  logic [9:0] old_entries[SPARES];
  logic [9:0] new_entries[SPARES];
  logic [9:0] empty_entries[SPARES];
  table_t     old_table;
  table_t     stored_table;

  // ---------------------------------------------------------------------------
  // Cells
  // ---------------------------------------------------------------------------
  // Every second cell that must be 0 is left erased, as by a program cut
  // halfway through its pulses. The vote rejects such a slot.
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

  // The first count cells from bit first on that must be 0 are left erased
  function automatic logic [CODE_W-1:0] torn_cells(input logic [CODE_W-1:0] codeword,
                                                   input int first, input int count);
    int left;
    left = 0;
    for (int index = first; index < CODE_W && left < count; index++) begin
      if (!codeword[index]) begin
        codeword[index] = 1'b1;
        left++;
      end
    end
    return codeword;
  endfunction

  // Two cells of a copy flipped, as by retention and disturb, which no
  // copy can correct
  function automatic logic [CODE_W-1:0] broken(input logic [CODE_W-1:0] codeword);
    codeword[17] = ~codeword[17];
    codeword[18] = ~codeword[18];
    return codeword;
  endfunction

  function automatic void put_copy(input int bank, input int psect, input int slot,
                                   input int copy, input logic [CODE_W-1:0] codeword);
    cbr_tb.u_flash.preload_line(bank, psect, LOG_SLOTS * copy + slot, codeword);
  endfunction

  // Slots first to 63 hold a boot rewrite each, cut in copy 1
  function automatic void cut_rewrites(input int bank, input int psect, input int first,
                                       input int seq_number, input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.ref_model.record_codeword(seq_number, entries);
    for (int slot = first; slot < LOG_SLOTS; slot++) begin
      put_copy(bank, psect, slot, 0, codeword);
      put_copy(bank, psect, slot, 1, half_torn(codeword));
    end
  endfunction

  // Slot 0 of a compaction or store cut in copy 1 with one cell of that
  // copy still erased, so the vote accepts it
  function automatic void cut_first(input int bank, input int psect, input int seq_number,
                                    input logic [9:0] entries[SPARES]);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.ref_model.record_codeword(seq_number, entries);
    put_copy(bank, psect, 0, 0, codeword);
    put_copy(bank, psect, 0, 1, torn_cells(codeword, 0, 1));
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  function automatic string case_text(input case_e kind);
    case (kind)
      TRIM_CUT:     return "store cut after its trim area";
      BLANK_PART:   return "blank part, both sectors filled by cut rewrites";
      STABLE_LOWER: return "stable slot 0 under an unstable chosen record";
      RESIDUAL:     return "copy 2 written over uncorrectable copies";
      default:      return "drifted cell in a blank copy 2";
    endcase
  endfunction

  function automatic void build_case(input case_e kind, input int bank, output outcome_t expected);
    logic [CODE_W-1:0] codeword;
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
    expected.passed_over = -1;
    expected.refused     = 1'b0;
    expected.compacts    = 1'b1;
    expected.trim        = 1'b0;
    expected.table_value = old_table;
    case (kind)
      // A store of 264 cut in copy 1 of its record, after the trim area of
      // 265 was written, and the rewrites of that record into 265
      TRIM_CUT: begin
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 20, old_table);
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, 3, 20, old_entries);
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_1, 23, stored_table);
        cut_first(bank, INFO_SECTOR_1, 23, old_entries);
        cut_rewrites(bank, INFO_SECTOR_1, 1, 24, old_entries);
        expected.passed_over = INFO_SECTOR_1;
        expected.active      = INFO_SECTOR_0;
        expected.chosen      = 2;
        expected.chosen_seq  = 22;
        expected.target      = INFO_SECTOR_1;
        expected.final_seq   = 24;
        expected.trim        = 1'b1;
        expected.table_value = stored_table;
        expected.entries     = old_entries;
      end

      // The store into 265 and the boot compaction into 264 were each cut
      // in copy 1, and the rewrites after each filled the sector
      BLANK_PART: begin
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_1, 1, stored_table);
        cut_first(bank, INFO_SECTOR_1, 1, empty_entries);
        cut_rewrites(bank, INFO_SECTOR_1, 1, 2, empty_entries);
        cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 3, stored_table);
        cut_first(bank, INFO_SECTOR_0, 3, empty_entries);
        cut_rewrites(bank, INFO_SECTOR_0, 1, 4, empty_entries);
        expected.passed_over = INFO_SECTOR_0;
        expected.active      = INFO_SECTOR_1;
        expected.chosen      = 0;
        expected.chosen_seq  = 1;
        expected.target      = INFO_SECTOR_0;
        expected.final_seq   = 3;
        expected.trim        = 1'b1;
        expected.table_value = stored_table;
        expected.entries     = empty_entries;
      end

      // Slot 0 of 265 has copy 2 torn and is stable, the rewrites above it
      // were cut in copy 1, and the last one keeps a correctable copy 1
      STABLE_LOWER: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
        put_copy(bank, INFO_SECTOR_1, 0, 0, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 1, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 2, torn_cells(codeword, 0, 4));
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 2, new_entries);
        put_copy(bank, INFO_SECTOR_1, TOP, 1, torn_cells(codeword, 0, 1));
        expected.active     = INFO_SECTOR_1;
        expected.chosen     = TOP;
        expected.chosen_seq = NEWEST + 2;
        expected.target     = INFO_SECTOR_0;
        expected.final_seq  = NEWEST + 4;
        expected.entries    = new_entries;
      end

      // Slots 0 and 63 of 265 have copy 2 written and copy 1 or copy 0
      // uncorrectable, and no slot of 265 is whole or stable
      RESIDUAL: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
        put_copy(bank, INFO_SECTOR_1, 0, 0, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 1, broken(codeword));
        put_copy(bank, INFO_SECTOR_1, 0, 2, codeword);
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 2, new_entries);
        put_copy(bank, INFO_SECTOR_1, TOP, 0, broken(codeword));
        put_copy(bank, INFO_SECTOR_1, TOP, 1, codeword);
        put_copy(bank, INFO_SECTOR_1, TOP, 2, codeword);
        expected.active     = INFO_SECTOR_1;
        expected.chosen     = TOP;
        expected.chosen_seq = NEWEST + 2;
        expected.compacts   = 1'b1;
        expected.refused    = 1'b1;
        expected.target     = INFO_SECTOR_1;
        expected.final_seq  = NEWEST + 2;
        expected.entries    = new_entries;
      end

      // The cut compaction and cut rewrites of rec_full_unstable, where one
      // erased cell of copy 2 of a cut rewrite has drifted above the
      // blank-check code. 265 then counts as holding a written copy 2, so it
      // is not passed over and its compaction is refused on every boot.
      default: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);
        codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
        put_copy(bank, INFO_SECTOR_1, 0, 0, codeword);
        put_copy(bank, INFO_SECTOR_1, 0, 1, codeword);
        cut_rewrites(bank, INFO_SECTOR_1, 1, NEWEST + 2, new_entries);
        cbr_tb.u_flash.force_threshold(bank, INFO_SECTOR_1, 2 * LOG_SLOTS + DRIFT_SLOT, DRIFT_CELL,
                                       DRIFT_LEVEL);
        expected.active     = INFO_SECTOR_1;
        expected.chosen     = 0;
        expected.chosen_seq = NEWEST + 1;
        expected.refused    = 1'b1;
        expected.target     = INFO_SECTOR_1;
        expected.final_seq  = NEWEST + 1;
        expected.entries    = new_entries;
      end
    endcase

    cbr_tb.preload_sector_random(bank, OLD_SECTOR, 32'h0800);
    cbr_tb.preload_sector_random(bank, NEW_SECTOR, 32'h0900);
    cbr_tb.preload_sector_random(bank, TABLE_SECTOR, 32'h0C00);
    cbr_tb.preload_sector_random(bank, spare_psect(0), 32'h5000);
    cbr_tb.preload_sector_random(bank, spare_psect(1), 32'h5100);
  endfunction

  // The slots of a built sector as the model reads them
  function automatic void check_cells(input case_e kind, input int bank, input string tag);
    cbr_ref_pkg::slot_result_t slot_result;
    int                        psect;
    int                        rejected;
    int                        copy2_written;
    int                        first_cut;
    int                        last_cut;
    psect     = kind == BLANK_PART ? INFO_SECTOR_0 : INFO_SECTOR_1;
    first_cut = 1;
    last_cut  = kind inside {STABLE_LOWER, RESIDUAL} ? TOP - 1 : TOP;
    rejected      = 0;
    copy2_written = 0;
    for (int slot = first_cut; slot <= last_cut; slot++) begin
      slot_result = cbr_tb.ref_model.read_slot(bank, slot, psect);
      if (!slot_result.blank && !slot_result.accepted) rejected++;
      if (slot_result.copy2_written) copy2_written++;
    end
    cbr_tb.check_eq(rejected, last_cut, {tag, " model: cut rewrites written and rejected"});
    cbr_tb.check_eq(copy2_written, kind == DRIFTED_COPY2, {
                    tag, " model: copies 2 of the cut rewrites written"});

    slot_result = cbr_tb.ref_model.read_slot(bank, 0, psect);
    case (kind)
      TRIM_CUT, BLANK_PART, DRIFTED_COPY2: begin
        cbr_tb.check(slot_result.accepted && !slot_result.clean && !slot_result.stable
                     && !slot_result.copy2_written, {
                     tag, " model: slot 0 accepted, neither clean nor stable"});
      end
      STABLE_LOWER: begin
        cbr_tb.check(slot_result.accepted && slot_result.stable && !slot_result.whole, {
                     tag, " model: slot 0 stable, not whole"});
      end
      RESIDUAL: begin
        cbr_tb.check(slot_result.accepted && !slot_result.stable && !slot_result.whole
                     && slot_result.copy2_written, {
                     tag, " model: slot 0 accepted with copy 2 written, neither whole nor stable"});
      end
      default: ;
    endcase
    if (kind inside {STABLE_LOWER, RESIDUAL}) begin
      slot_result = cbr_tb.ref_model.read_slot(bank, TOP, psect);
      cbr_tb.check(slot_result.accepted && !slot_result.stable && !slot_result.whole, {
                   tag, " model: slot 63 accepted, neither whole nor stable"});
      cbr_tb.check_eq(slot_result.copy2_written, kind == RESIDUAL, {
                      tag, " model: copy 2 of slot 63 written"});
    end
    if (kind == BLANK_PART) begin
      cbr_tb.check(cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1).accepted, {
                   tag, " model: slot 0 of 265 accepted"});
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
                              input bit expect_refused, input string tag);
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
    cbr_tb.check_eq(slverr, expect_refused, {tag, expect_refused ? " start refused" : " start"});
    if (slverr !== 1'b0) return;
    cbr_tb.disturb_pe_wait(bank, status, tag);
    cbr_tb.check_eq(status[cbr_regs_pkg::PE_STATUS_STATUS_LSB+:3], PE_OK, {tag, " status OK"});
  endtask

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

  // ---------------------------------------------------------------------------
  // Checks after a boot
  // ---------------------------------------------------------------------------
  task automatic check_boot(input int bank, input string tag);
    cbr_tb.rec_check_boot_state(bank, tag);
    cbr_tb.refresh_check_table(bank, cbr_tb.ref_model.spare_table[bank], tag);
    cbr_tb.trim_check_table(bank, tag);
  endtask

  // The model's decision for the built cells against the rule
  function automatic void check_decision(input int bank, input outcome_t expected,
                                         input string tag);
    cbr_tb.check_eq(cbr_tb.ref_model.passed_over[bank], expected.passed_over, {
                    tag, " model: passed-over sector"});
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], expected.active, {
                    tag, " model: active sector"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], expected.chosen, {tag, " model: chosen slot"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], expected.chosen_seq, {
                    tag, " model: chosen number"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_compact[bank], expected.compacts, {
                    tag, " model: the boot compacts"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_compact_refused[bank], expected.refused, {
                    tag, " model: compaction refused"});
    cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == expected.entries, {tag, " model: mapping"});
    cbr_tb.check_eq(cbr_tb.trim_model.in_use[bank], expected.trim, {tag, " model: trim table"});
    if (expected.trim) begin
      cbr_tb.check_eq(cbr_tb.trim_model.boot_sector[bank], expected.target, {
                      tag, " model: table from the target's trim area"});
    end
    if (!expected.refused) begin
      cbr_tb.check_eq(cbr_tb.ref_model.boot_rewrite_seq[bank], expected.final_seq, {
                      tag, " model: compaction number"});
    end
  endfunction

  // The target of the compaction holds its trim area and the record in
  // slot 0 and nothing above it
  function automatic void check_compacted(input int bank, input outcome_t expected,
                                          input string tag);
    cbr_ref_pkg::slot_result_t slot_result;
    area_t                     area;
    int                        written;
    slot_result = cbr_tb.ref_model.read_slot(bank, 0, expected.target);
    cbr_tb.check(slot_result.clean, {tag, " compacted slot 0 clean"});
    cbr_tb.check_eq(slot_result.voted, cbr_tb.ref_model.make_record(expected.final_seq,
                                                                    expected.entries), {
                    tag, " compacted slot 0"});
    written = 0;
    for (int slot = 1; slot < LOG_SLOTS; slot++) begin
      if (!cbr_tb.ref_model.read_slot(bank, slot, expected.target).blank) written++;
    end
    cbr_tb.check_eq(written, 0, {tag, " slots 1 to 63 of the target blank"});
    area = cbr_tb.trim_model.read_area(cbr_tb.ref_model, bank, expected.target);
    if (expected.trim) begin
      cbr_tb.check(area.accepted, {tag, " trim area of the target accepted"});
      cbr_tb.check_eq(area.word, cbr_tb.trim_model.make_word(expected.final_seq,
                                                             expected.table_value), {
                      tag, " trim area of the target"});
    end else begin
      for (int line = AREA_LINE; line < AREA_LINE + 6; line++) begin
        cbr_tb.check_eq(cbr_tb.ref_model.read_cells(bank, expected.target, line,
                                                    cbr_tb.ref_model.blank_code(bank)),
                        {CODE_W{1'b1}}, $sformatf("%s trim line %0d of the target blank", tag,
                                                 line));
      end
    end
  endfunction

  // ---------------------------------------------------------------------------
  // After the boot
  // ---------------------------------------------------------------------------
  // User erase and program, a record write into slot 1 of the target, and
  // a boot that keeps it
  task automatic bank_works(input int bank, input outcome_t expected, input string tag);
    logic [DATA_W-1:0] data;
    logic [      31:0] status;
    logic [       9:0] entries[SPARES];
    int                cycles;
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    user_command(bank, 1'b1, data, 1'b0, {tag, " user erase"});
    user_command(bank, 1'b0, data, 1'b0, {tag, " user program"});
    cbr_tb.check_eq(cbr_tb.ref_model.host_line(host_addr(bank, USER_SECTOR, USER_LINE)).data,
                    data, {tag, " model: line programmed"});
    for (int word = 0; word < 4; word++) begin
      cbr_tb.host_read_check(host_addr(bank, USER_SECTOR, USER_LINE) | 32'(4 * word), {
                             tag, " programmed line"}, 1'b0, 3'd2, cycles);
    end

    entries    = expected.entries;
    entries[1] = {2'd1, 8'(TABLE_SECTOR)};
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(bank), 1, {tag, " model: slot 1 next"});
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(bank, entries);
    cbr_tb.rec_wait_done(bank, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " record write committed"});
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
    cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == expected.target
                 && cbr_tb.ref_model.boot_slot[bank] == 1
                 && cbr_tb.ref_model.boot_seq[bank] == ((expected.final_seq + 1) & 12'hFFF)
                 && cbr_tb.ref_model.spare_table[bank] == entries, {
                 tag, " model: record in slot 1 of the target"});
    cbr_tb.check_log_state(bank, expected.target, expected.final_seq + 1, 2, 1'b1, entries, {
                           tag, " record write"});
    check_mapping(bank, {tag, " record write"});

    cbr_tb.trim_power_on(STEADY);
    check_boot(bank, {tag, " next boot"});
    cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == expected.target
                 && cbr_tb.ref_model.boot_slot[bank] == 1 && !cbr_tb.ref_model.boot_rewrite[bank]
                 && cbr_tb.ref_model.passed_over[bank] < 0, {
                 tag, " next boot model: record kept without a rewrite"});
    check_mapping(bank, {tag, " next boot"});
  endtask

  // The record error on every boot, with both sectors left as they are
  task automatic bank_locked(input int bank, input outcome_t expected, input string tag);
    logic [31:0] status;
    int          erases[2];
    for (int boot = 0; boot < LOCKED_BOOTS; boot++) begin
      string boot_tag;
      boot_tag = $sformatf("%s locked boot %0d", tag, boot);
      if (boot > 0) begin
        for (int index = 0; index < 2; index++) begin
          erases[index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
        end
        cbr_tb.trim_power_on(STEADY);
        check_boot(bank, boot_tag);
        check_decision(bank, expected, boot_tag);
        for (int index = 0; index < 2; index++) begin
          cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index], erases[index],
                          $sformatf("%s: no erase of %0d", boot_tag, INFO_SECTOR_0 + index));
        end
      end
      check_mapping(bank, boot_tag);
      user_command(bank, 1'b1, '1, 1'b1, {boot_tag, " user erase"});
      cbr_tb.test_mode_on();
      cbr_tb.rec_write_start(bank, old_entries);
      cbr_tb.rec_wait_done(bank, status, TIMEOUT);
      cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                      | cbr_regs_pkg::REC_STATUS_ERROR_MASK, {boot_tag, " record write fails"});
      cbr_tb.rec_check_boot_state(bank, {boot_tag, " after the record write"});
    end
    cbr_tb.check(cbr_tb.ref_model.read_slot(bank, TOP, INFO_SECTOR_0).clean, {
                 tag, " slot 63 of 264 kept"});
    cbr_tb.check(cbr_tb.ref_model.read_slot(bank, expected.chosen, INFO_SECTOR_1).accepted, {
                 tag, " chosen slot of 265 kept"});
  endtask

  // ---------------------------------------------------------------------------
  // One case on one bank
  // ---------------------------------------------------------------------------
  task automatic run_case(input case_e kind, input int bank);
    outcome_t expected;
    string    tag;
    int       erases[2];
    tag = $sformatf("%s bank %0d", case_text(kind), bank);
    cbr_tb.u_flash.preload_sector_erased(1 - bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(1 - bank, INFO_SECTOR_1);
    cbr_tb.preload_log(1 - bank, INFO_SECTOR_0, 0, 1, 1, old_entries);
    build_case(kind, bank, expected);
    check_cells(kind, bank, tag);
    for (int index = 0; index < 2; index++) begin
      erases[index] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0+index];
    end

    cbr_tb.trim_power_on(STEADY);
    check_boot(1 - bank, {tag, " other bank"});
    check_boot(bank, {tag, " boot"});
    check_decision(bank, expected, tag);
    cbr_tb.note($sformatf("%s: active %0d, chosen slot %0d, passed over %0d, compacts %0d, refused %0d",
                          tag, cbr_tb.ref_model.active_sector[bank],
                          cbr_tb.ref_model.boot_slot[bank], cbr_tb.ref_model.passed_over[bank],
                          cbr_tb.ref_model.boot_compact[bank],
                          cbr_tb.ref_model.boot_compact_refused[bank]));
    if (expected.refused) begin
      bank_locked(bank, expected, tag);
      return;
    end
    check_compacted(bank, expected, tag);
    cbr_tb.check(cbr_tb.rf_erase_rises[bank][expected.target] > erases[expected.target-INFO_SECTOR_0],
                 {tag, " target erased by the boot"});
    check_mapping(bank, {tag, " boot"});
    bank_works(bank, expected, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_tb.begin_test("rec_pass_over");

    // Erased cells without the weak tail, which can reach the blank-check
    // code and make a blank copy 2 read written. That cell is planted by
    // its own case.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) begin
      old_entries[spare]   = '0;
      new_entries[spare]   = '0;
      empty_entries[spare] = '0;
    end
    old_entries[0] = {2'd1, 8'(OLD_SECTOR)};
    new_entries[0] = {2'd1, 8'(NEW_SECTOR)};
    old_table      = uniform_table(20, 30, 1, 1, 0);
    stored_table   = uniform_table(25, 28, 2, 1, 0);

    for (int bank = 0; bank < 2; bank++) begin
      for (int kind = TRIM_CUT; kind <= DRIFTED_COPY2; kind++) run_case(case_e'(kind), bank);
    end
    cbr_tb.finish();
  end

endmodule
