// =============================================================================
// rec_full_newest.sv : full log with a drifted or torn newest record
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
  localparam int RELOCATED = 30;
  localparam int DRIFT_CELL = 41;
  localparam int TORN_CELLS = 4;
  localparam int OLDER_FIRST = 4086;
  localparam int FAINT_CELLS = 2;

  // Threshold of a cell that a cut pulse left between nominal (129 with the
  // trim table) and the program-verify code (145). It reads programmed at
  // nominal and erased at the verify code.
  localparam real FAINT_LEVEL = 136.0;

  // Faults of slot 63, the newest record. The weak logs hold no whole slot,
  // because copy 2 of every older slot is torn too, or copy 1 of every
  // older slot is uncorrectable while sector 265 holds an older log. Their
  // slot 63 has copy 1 short of the program-verify code, so it is not
  // stable.
  typedef enum int {
    DRIFTED,
    TORN,
    COPY2_TORN,
    COPY1_BROKEN,
    COPY1_KEPT,
    COPY1_LOST,
    WEAK_STABLE,
    WEAK_UNSTABLE,
    WEAK_REFUSED
  } fault_e;

  // Mapping that the boot must take for each fault
  typedef enum int {
    TAKES_NEW,
    TAKES_OLD,
    TAKES_EITHER
  } choice_e;

  logic [9:0] old_entries[SPARES];
  logic [9:0] new_entries[SPARES];
  table_t     trim_table;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void spare_entries(input int lsect, output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[0] = {2'd1, 8'(lsect)};
  endfunction

  function automatic string fault_text(input fault_e fault, input int copy);
    case (fault)
      DRIFTED:      return $sformatf("drifted copy %0d", copy);
      TORN:         return $sformatf("torn copy %0d", copy);
      COPY2_TORN:   return "copy 2 uncorrectable";
      COPY1_BROKEN: return "copy 1 uncorrectable, copy 2 complete";
      COPY1_KEPT:   return "copy 1 corrected, copy 2 blank";
      COPY1_LOST:   return "copy 1 rejected, copy 2 blank";
      WEAK_STABLE:   return "no whole slot, copy 2 uncorrectable";
      WEAK_UNSTABLE: return "no whole slot, copy 1 below verify, copy 2 blank";
      default:       return "no whole or stable slot, older log in 265";
    endcase
  endfunction

  function automatic choice_e fault_choice(input fault_e fault);
    case (fault)
      TORN:       return TAKES_EITHER;
      COPY1_LOST: return TAKES_OLD;
      default:    return TAKES_NEW;
    endcase
  endfunction

  // The first count cells between bits first and last that must be 0 are
  // left erased, as by a program cut before its pulses reached them
  function automatic logic [CODE_W-1:0] torn_line(input logic [CODE_W-1:0] codeword,
                                                  input int first, input int last,
                                                  input int count);
    int left;
    left = 0;
    for (int index = first; index <= last && left < count; index++) begin
      if (!codeword[index]) begin
        codeword[index] = 1'b1;
        left++;
      end
    end
    return codeword;
  endfunction

  function automatic void put_copy(input int bank, input int slot, input int copy,
                                   input logic [CODE_W-1:0] codeword);
    cbr_tb.u_flash.preload_line(bank, INFO_SECTOR_0, LOG_SLOTS * copy + slot, codeword);
  endfunction

  // A copy whose first count programmed cells stopped at the faint level
  function automatic void faint_copy(input int bank, input int slot, input int copy,
                                     input logic [CODE_W-1:0] codeword, input int count);
    int left;
    put_copy(bank, slot, copy, codeword);
    left = count;
    for (int index = 0; index < CODE_W && left > 0; index++) begin
      if (codeword[index]) continue;
      cbr_tb.u_flash.force_threshold(bank, INFO_SECTOR_0, LOG_SLOTS * copy + slot, index,
                                     FAINT_LEVEL);
      left--;
    end
  endfunction

  // Sector 264 with its trim area and slots 0 to 62 holding the old table,
  // sector 265 erased or, for the refused case, holding ten older records
  function automatic void build_log(input int bank, input fault_e fault);
    logic [CODE_W-1:0] codeword;
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
    cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 1, trim_table);
    cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, TOP, 1, old_entries);
    if (fault == WEAK_REFUSED) begin
      cbr_tb.preload_log(bank, INFO_SECTOR_1, 0, 10, OLDER_FIRST, old_entries);
      for (int slot = 0; slot < TOP; slot++) begin
        cbr_tb.rec_flip_cell(bank, INFO_SECTOR_0, LOG_SLOTS + slot, DRIFT_CELL);
        cbr_tb.rec_flip_cell(bank, INFO_SECTOR_0, LOG_SLOTS + slot, DRIFT_CELL + 1);
      end
    end
    if (!(fault inside {WEAK_STABLE, WEAK_UNSTABLE})) return;
    for (int slot = 0; slot < TOP; slot++) begin
      codeword = cbr_tb.ref_model.record_codeword(1 + slot, old_entries);
      put_copy(bank, slot, 2, torn_line(codeword, 0, CODE_W - 1, TORN_CELLS));
    end
  endfunction

  // Slot 63 with the new table by the backdoor
  function automatic void plant_top(input int bank, input fault_e fault, input int copy);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.ref_model.record_codeword(LOG_SLOTS, new_entries);
    case (fault)
      DRIFTED: begin
        cbr_tb.preload_log(bank, INFO_SECTOR_0, TOP, 1, LOG_SLOTS, new_entries);
        cbr_tb.rec_flip_cell(bank, INFO_SECTOR_0, LOG_SLOTS * copy + TOP, DRIFT_CELL);
      end
      COPY2_TORN, WEAK_STABLE: begin
        put_copy(bank, TOP, 0, codeword);
        put_copy(bank, TOP, 1, codeword);
        put_copy(bank, TOP, 2, torn_line(codeword, 0, CODE_W - 1, TORN_CELLS));
      end
      COPY1_BROKEN: begin
        put_copy(bank, TOP, 0, codeword);
        put_copy(bank, TOP, 1, torn_line(codeword, 0, CODE_W - 1, 2));
        put_copy(bank, TOP, 2, codeword);
      end
      COPY1_KEPT: begin
        put_copy(bank, TOP, 0, codeword);
        put_copy(bank, TOP, 1, torn_line(codeword, 0, DATA_W - 1, 1));
      end
      WEAK_UNSTABLE, WEAK_REFUSED: begin
        put_copy(bank, TOP, 0, codeword);
        faint_copy(bank, TOP, 1, codeword, FAINT_CELLS);
      end
      COPY1_LOST: begin
        put_copy(bank, TOP, 0, codeword);
        put_copy(bank, TOP, 1, torn_line(codeword, DATA_W - 32, DATA_W - 1, DATA_W));
      end
      default: ;
    endcase
  endfunction

  // The planted slot as the model reads it, against what the fault means
  function automatic void check_plant(input int bank, input fault_e fault, input string tag);
    cbr_ref_pkg::slot_result_t top;
    cbr_ref_pkg::slot_result_t below;
    cbr_ref_pkg::decode_t      copy_one;
    cbr_ref_pkg::decode_t      copy_two;
    cbr_ref_pkg::decode_t      verified;
    top   = cbr_tb.ref_model.read_slot(bank, TOP, INFO_SECTOR_0);
    below = cbr_tb.ref_model.read_slot(bank, TOP - 1, INFO_SECTOR_0);
    case (fault)
      DRIFTED: begin
        cbr_tb.check(top.accepted && top.whole && !top.clean, {
                     tag, " model: slot 63 whole, not clean"});
      end
      COPY2_TORN, WEAK_STABLE: begin
        copy_two = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
            bank, INFO_SECTOR_0, 2 * LOG_SLOTS + TOP, cbr_tb.ref_model.nominal_code(bank)));
        cbr_tb.check(copy_two.double_error, {tag, " model: copy 2 of slot 63 uncorrectable"});
        cbr_tb.check(top.accepted && !top.whole && top.stable, {
                     tag, " model: slot 63 accepted and stable, not whole"});
      end
      COPY1_BROKEN: begin
        copy_one = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
            bank, INFO_SECTOR_0, LOG_SLOTS + TOP, cbr_tb.ref_model.nominal_code(bank)));
        cbr_tb.check(copy_one.double_error, {tag, " model: copy 1 of slot 63 uncorrectable"});
        cbr_tb.check(top.accepted && !top.whole && !top.stable, {
                     tag, " model: slot 63 accepted, neither whole nor stable"});
      end
      // One cell short of the program-verify code is corrected there
      COPY1_KEPT: begin
        cbr_tb.check(top.accepted && !top.whole && top.stable, {
                     tag, " model: slot 63 accepted and stable, not whole"});
      end
      WEAK_UNSTABLE, WEAK_REFUSED: begin
        copy_one = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
            bank, INFO_SECTOR_0, LOG_SLOTS + TOP, cbr_tb.ref_model.nominal_code(bank)));
        verified = cbr_tb.ref_model.decode(cbr_tb.ref_model.read_cells(
            bank, INFO_SECTOR_0, LOG_SLOTS + TOP, cbr_tb.ref_model.pv_code(bank)));
        cbr_tb.check(!copy_one.single && !copy_one.double_error && verified.double_error, {
                     tag, " model: copy 1 of slot 63 right at nominal, uncorrectable at verify"});
        cbr_tb.check(top.accepted && !top.whole && !top.stable, {
                     tag, " model: slot 63 accepted, neither whole nor stable"});
      end
      COPY1_LOST: cbr_tb.check(!top.blank && !top.accepted, {tag, " model: slot 63 rejected"});
      default: ;
    endcase
    if (fault inside {WEAK_STABLE, WEAK_UNSTABLE}) begin
      cbr_tb.check(below.accepted && !below.whole && below.stable, {
                   tag, " model: slot 62 accepted and stable, not whole"});
    end else if (fault == WEAK_REFUSED) begin
      cbr_tb.check(below.accepted && !below.whole && !below.stable && below.copy2_written, {
                   tag, " model: slot 62 accepted with copy 2 written, neither whole nor stable"});
      cbr_tb.check(cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1).whole, {
                   tag, " model: slot 0 of 265 whole"});
    end else begin
      cbr_tb.check(below.accepted && below.whole, {tag, " model: slot 62 whole"});
    end
  endfunction

  // Slot 63 by a record write cut by reset in one copy
  task automatic cut_top(input int copy, input string tag);
    bit reached;
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(0), TOP, {tag, " model: slot 63 next"});
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(0, new_entries);
    cbr_tb.rec_wait_info_pulse(0, LOG_SLOTS * copy + TOP, LOG_SLOTS * copy + TOP, TIMEOUT,
                               reached);
    cbr_tb.note($sformatf("%s: reset in copy %0d of slot 63", tag, copy));
  endtask

  // ---------------------------------------------------------------------------
  // Checks after a boot
  // ---------------------------------------------------------------------------
  task automatic check_boot(input int bank, input string tag);
    cbr_tb.rec_check_boot_state(bank, tag);
    cbr_tb.refresh_check_table(bank, cbr_tb.ref_model.spare_table[bank], tag);
    cbr_tb.trim_check_table(bank, tag);
    cbr_tb.note($sformatf(
                "%s: bank %0d active %0d, chosen slot %0d, rewrite %0d, compacts %0d, refused %0d",
                tag, bank, cbr_tb.ref_model.active_sector[bank], cbr_tb.ref_model.boot_slot[bank],
                cbr_tb.ref_model.boot_rewrite[bank], cbr_tb.ref_model.boot_compact[bank],
                cbr_tb.ref_model.boot_compact_refused[bank]));
  endtask

  // Active sector, next slot and sequence number that the last boot left,
  // by the model's decision
  function automatic void boot_outcome(input int bank, output int psect, output int next_slot,
                                       output int seq_number, output bit rewrite);
    rewrite    = cbr_tb.ref_model.boot_rewrite[bank];
    psect      = cbr_tb.ref_model.active_sector[bank];
    next_slot  = cbr_tb.ref_model.highest_nonblank[bank] + 1 + (rewrite ? 1 : 0);
    seq_number = rewrite ? cbr_tb.ref_model.boot_rewrite_seq[bank]
                         : cbr_tb.ref_model.boot_seq[bank];
    if (cbr_tb.ref_model.boot_compact[bank]) begin
      psect     = psect == INFO_SECTOR_0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
      next_slot = 1;
    end
  endfunction

  // The model's boot decision against the rule for the fault. A cut write
  // leaves slot 63 blank, rejected or accepted, so only the record error is
  // fixed for it.
  function automatic void check_choice(input int bank, input fault_e fault, input string tag);
    choice_e choice;
    bit      same;
    choice = fault_choice(fault);
    if (choice != TAKES_EITHER) begin
      cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], choice == TAKES_NEW ? TOP : TOP - 1, {
                      tag, " model: chosen slot"});
      same = 1'b1;
      for (int spare = 0; spare < SPARES; spare++) begin
        if (cbr_tb.ref_model.spare_table[bank][spare]
            !== (choice == TAKES_NEW ? new_entries[spare] : old_entries[spare])) same = 1'b0;
      end
      cbr_tb.check(same, {tag, " model: ", choice == TAKES_NEW ? "new" : "old", " mapping"});
    end
    if (fault != TORN) begin
      cbr_tb.check(cbr_tb.ref_model.boot_compact[bank], {tag, " model: the boot rewrite compacts"});
    end
    cbr_tb.check_eq(cbr_tb.ref_model.boot_compact_refused[bank], fault == WEAK_REFUSED, {
                    tag, " model: compaction refused"});
  endfunction

  // Sector 265 after a boot that compacted: trim area and slot 0 hold the
  // table in use and the chosen record with the number plus two, and the
  // log of 264 is kept
  function automatic void check_compacted(input int bank, input string tag);
    cbr_ref_pkg::slot_result_t slot;
    area_t                     area;
    int                        seq_number;
    seq_number = cbr_tb.ref_model.boot_rewrite_seq[bank];
    cbr_tb.check_eq(seq_number, (cbr_tb.ref_model.boot_seq[bank] + 2) & 12'hFFF, {
                    tag, " model: number plus two"});
    slot = cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1);
    cbr_tb.check(slot.clean, {tag, " slot 0 of 265 clean"});
    cbr_tb.check_eq(slot.voted, cbr_tb.ref_model.make_record(seq_number,
                                                             cbr_tb.ref_model.spare_table[bank]),
                    {tag, " slot 0 of 265"});
    cbr_tb.check(cbr_tb.ref_model.read_slot(bank, 1, INFO_SECTOR_1).blank, {
                 tag, " slot 1 of 265 blank"});
    area = cbr_tb.trim_model.read_area(cbr_tb.ref_model, bank, INFO_SECTOR_1);
    cbr_tb.check(area.accepted, {tag, " trim area of 265 accepted"});
    cbr_tb.check_eq(area.word, cbr_tb.trim_model.make_word(seq_number, trim_table), {
                    tag, " trim area of 265"});
    for (int index = 0; index < TOP; index++) begin
      slot = cbr_tb.ref_model.read_slot(bank, index, INFO_SECTOR_0);
      cbr_tb.check(slot.accepted && slot.voted == cbr_tb.ref_model.make_record(1 + index,
                                                                               old_entries),
                   $sformatf("%s slot %0d of 264 kept", tag, index));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Commands after the boot
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] pe_register(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  // User erase or program of a line; a start the bank refuses is not waited for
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

  // A relocation with its outcome from the model. Its record compacts when
  // the log is full, and a bank that holds the record error refuses the
  // start.
  task automatic relocate(input int bank, input bit refused, input string tag);
    logic           [ 9:0] entries        [SPARES];
    logic           [31:0] status;
    repair_status_e        expected;
    logic                  slverr;
    int                    spare;
    int                    next_slot;
    int                    active;
    bit                    record_written;
    cbr_tb.ref_model.boot_load(bank);
    expected = cbr_tb.ref_model.repair_predict(bank, RELOCATED, REPAIR_NO_COPY, '0, 1'b0, entries,
                                               spare, record_written);
    next_slot = cbr_tb.ref_model.next_record_slot(bank);
    active    = cbr_tb.ref_model.active_sector[bank];
    if (next_slot < 0) begin
      active    = active == INFO_SECTOR_0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
      next_slot = 1;
    end else begin
      next_slot = next_slot + 1 < LOG_SLOTS ? next_slot + 1 : -1;
    end
    cbr_tb.disturb_repair_start(bank, RELOCATED, int'(REPAIR_NO_COPY), tag, refused, slverr);
    if (slverr !== 1'b0) begin
      entries = cbr_tb.ref_model.spare_table[bank];
    end else begin
      cbr_tb.disturb_repair_wait(status, tag);
      cbr_tb.check_eq((status & cbr_regs_pkg::REPAIR_STATUS_STATUS_MASK)
                      >> cbr_regs_pkg::REPAIR_STATUS_STATUS_LSB, int'(expected), $sformatf(
                      "%s REPAIR_STATUS.STATUS (expected %s)", tag, expected.name()));
    end
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
    cbr_tb.refresh_check_table(bank, entries, tag);
    if (!refused && expected == REPAIR_OK) begin
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], active, {tag, " active sector"});
      cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(bank), next_slot, {
                      tag, " one record written"});
    end
  endtask

  // Erase, program, record write and relocation in a bank that compacted
  task automatic bank_works(input int bank, input string tag);
    logic [DATA_W-1:0] data;
    logic [      31:0] status;
    logic [       9:0] entries[SPARES];
    logic [      31:0] addr;
    int                psect;
    int                slot;
    int                seq_number;
    bit                rewrite;
    int                cycles;
    boot_outcome(bank, psect, slot, seq_number, rewrite);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    user_command(bank, 1'b1, data, 1'b0, {tag, " user erase"});
    user_command(bank, 1'b0, data, 1'b0, {tag, " user program"});
    addr = {10'd0, 1'(bank), 8'(USER_SECTOR), 9'(USER_LINE), 4'd0};
    cbr_tb.check_eq(cbr_tb.ref_model.host_line(addr).data, data, {tag, " model: line programmed"});
    for (int word = 0; word < 4; word++) begin
      cbr_tb.host_read_check(addr | 32'(4 * word), {tag, " programmed line"}, 1'b0, 3'd2, cycles);
    end

    // Record write of the table with one more sector mapped
    entries    = cbr_tb.ref_model.spare_table[bank];
    entries[1] = {2'd1, 8'(TABLE_SECTOR)};
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(bank, entries);
    cbr_tb.rec_wait_done(bank, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " record write committed"});
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], psect, {tag, " model: record sector"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], slot, {tag, " model: record slot"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], (seq_number + 1) & 12'hFFF, {
                    tag, " model: record number"});
    cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == entries, {tag, " model: record table"});
    cbr_tb.check_log_state(bank, psect, cbr_tb.ref_model.boot_seq[bank], slot + 1,
                           rewrite, entries, {tag, " record write"});

    relocate(bank, 1'b0, {tag, " relocation"});
  endtask

  // Start refusals and the failing record write of a bank with the record
  // error, which must leave REC_STATE as the boot left it
  task automatic bank_locked(input int bank, input string tag);
    logic [31:0] status;
    user_command(bank, 1'b1, '1, 1'b1, {tag, " user erase"});
    cbr_tb.test_mode_on();
    cbr_tb.rec_write_start(bank, new_entries);
    cbr_tb.rec_wait_done(bank, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_ERROR_MASK, {tag, " record write fails"});
    cbr_tb.rec_check_boot_state(bank, {tag, " after the record write"});
    relocate(bank, 1'b1, {tag, " relocation"});
  endtask

  // ---------------------------------------------------------------------------
  // One case: build, boot, use the bank, boot again
  // ---------------------------------------------------------------------------
  task automatic run_case(input fault_e fault, input int copy, input bit [1:0] banks);
    string      tag;
    string      bank_tag;
    int         active[2];
    logic [9:0] mapping[2][SPARES];
    tag = fault_text(fault, copy);

    // A bank outside the case holds one clean record
    for (int bank = 0; bank < 2; bank++) begin
      if (banks[bank]) continue;
      cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
      cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
      cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, 1, 1, old_entries);
    end

    for (int bank = 0; bank < 2; bank++) begin
      if (!banks[bank]) continue;
      build_log(bank, fault);
      if (fault != TORN) begin
        plant_top(bank, fault, copy);
        check_plant(bank, fault, $sformatf("%s bank %0d", tag, bank));
      end
    end
    if (fault == TORN) cut_top(copy, tag);

    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < 2; bank++) begin
      bank_tag = $sformatf("%s bank %0d", tag, bank);
      check_boot(bank, {bank_tag, " boot"});
      if (!banks[bank]) continue;
      check_choice(bank, fault, bank_tag);
      if (cbr_tb.ref_model.boot_compact[bank] && !cbr_tb.ref_model.boot_compact_refused[bank])
        check_compacted(bank, bank_tag);
    end

    for (int bank = 0; bank < 2; bank++) begin
      if (!banks[bank]) continue;
      bank_tag = $sformatf("%s bank %0d", tag, bank);
      if (cbr_tb.ref_model.boot_compact_refused[bank]) bank_locked(bank, bank_tag);
      else bank_works(bank, bank_tag);
      cbr_tb.ref_model.boot_load(bank);
      active[bank]  = cbr_tb.ref_model.active_sector[bank];
      mapping[bank] = cbr_tb.ref_model.spare_table[bank];
    end

    // The next boot keeps the sector and the mapping, and rewrites nothing
    // unless the compaction was refused again
    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < 2; bank++) begin
      bank_tag = $sformatf("%s bank %0d next boot", tag, bank);
      check_boot(bank, bank_tag);
      if (!banks[bank]) continue;
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], active[bank], {
                      bank_tag, " model: same active sector"});
      cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == mapping[bank], {
                   bank_tag, " model: same mapping"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_rewrite[bank], fault == WEAK_REFUSED, {
                      bank_tag, " model: rewrite"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_tb.begin_test("rec_full_newest");
    spare_entries(OLD_SECTOR, old_entries);
    spare_entries(NEW_SECTOR, new_entries);
    trim_table = uniform_table(20, 30, 1, 1, 0);

    run_case(COPY2_TORN, 2, 2'b11);
    run_case(COPY1_BROKEN, 1, 2'b01);
    run_case(COPY1_KEPT, 1, 2'b01);
    run_case(COPY1_LOST, 1, 2'b01);
    run_case(WEAK_STABLE, 2, 2'b01);
    run_case(WEAK_UNSTABLE, 1, 2'b01);
    run_case(WEAK_REFUSED, 1, 2'b01);
    for (int copy = 0; copy < RECORD_COPIES; copy++) run_case(DRIFTED, copy, 2'b01);
    for (int copy = 0; copy < RECORD_COPIES; copy++) run_case(TORN, copy, 2'b01);
    cbr_tb.finish();
  end

endmodule
