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

  // Sector 264 full of whole records, slot 63 holding N. Slot 0 of 265
  // holds copies 0 and 1 of N + 1 from the cut compaction, and slots 1 to
  // 63 the rewrites of N + 2, each cut in copy 1. No trim area is written.
  function automatic void build_bank(input int bank);
    logic [CODE_W-1:0] codeword;
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
    cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, LOG_SLOTS, NEWEST - TOP, old_entries);

    codeword = cbr_tb.ref_model.record_codeword(NEWEST + 1, new_entries);
    put_copy(bank, 0, 0, codeword);
    put_copy(bank, 0, 1, codeword);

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
  function automatic void check_cells(input int bank, input string tag);
    cbr_ref_pkg::slot_result_t slot_result;
    int                        rejected;
    int                        copy2_written;
    slot_result = cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1);
    cbr_tb.check(slot_result.accepted && !slot_result.clean && !slot_result.stable
                 && !slot_result.copy2_written, {
                 tag, " model: slot 0 of 265 accepted, neither clean nor stable"});
    cbr_tb.check_eq(slot_result.voted, cbr_tb.ref_model.make_record(NEWEST + 1, new_entries), {
                    tag, " model: slot 0 of 265 votes N + 1"});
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

  // ---------------------------------------------------------------------------
  // Checks after a boot
  // ---------------------------------------------------------------------------
  task automatic check_boot(input int bank, input string tag);
    cbr_tb.rec_check_boot_state(bank, tag);
    cbr_tb.refresh_check_table(bank, cbr_tb.ref_model.spare_table[bank], tag);
    cbr_tb.trim_check_table(bank, tag);
  endtask

  // The model's decision for the built cells against the rule: 265 is
  // passed over and cleared, 264 is active with N and needs no rewrite
  function automatic void check_decision(input int bank, input string tag);
    cbr_tb.check_eq(cbr_tb.ref_model.passed_over[bank], INFO_SECTOR_1, {
                    tag, " model: 265 passed over"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_clear[bank], INFO_SECTOR_1, {
                    tag, " model: 265 cleared"});
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], INFO_SECTOR_0, {
                    tag, " model: 264 active"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], TOP, {tag, " model: slot 63 chosen"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], NEWEST, {tag, " model: N chosen"});
    cbr_tb.check(!cbr_tb.ref_model.boot_rewrite[bank] && !cbr_tb.ref_model.boot_compact_refused[bank],
                 {tag, " model: no rewrite, no record error"});
    cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == old_entries, {tag, " model: old mapping"});
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(bank, OLD_SECTOR), spare_psect(0), {
                    tag, " model: old sector on spare 0"});
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(bank, NEW_SECTOR), NEW_SECTOR, {
                    tag, " model: new sector on its main sector"});
  endfunction

  // ---------------------------------------------------------------------------
  // One case
  // ---------------------------------------------------------------------------
  task automatic run_case(input bit [1:0] banks);
    logic [DATA_W-1:0] data;
    logic [      31:0] status;
    string             tag;
    int                erases_old[2];
    int                erases_new[2];
    tag = $sformatf("banks %b", banks);

    // A bank outside the case holds one clean record
    for (int bank = 0; bank < 2; bank++) begin
      if (banks[bank]) begin
        build_bank(bank);
        check_cells(bank, $sformatf("%s bank %0d", tag, bank));
      end else begin
        cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
        cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
        cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, 1, 1, old_entries);
      end
      erases_old[bank] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0];
      erases_new[bank] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_1];
    end

    // Boot on the built cells
    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < 2; bank++) begin
      check_boot(bank, $sformatf("%s bank %0d boot", tag, bank));
      if (!banks[bank]) continue;
      check_decision(bank, $sformatf("%s bank %0d", tag, bank));
      check_mapping(bank, $sformatf("%s bank %0d boot", tag, bank));
      cbr_tb.check(cbr_tb.ref_model.erase_verified(bank, INFO_SECTOR_1), $sformatf(
                   "%s bank %0d: sector 265 erased by the boot", tag, bank));
      cbr_tb.check(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_1] > erases_new[bank], $sformatf(
                   "%s bank %0d: erase pulse on 265", tag, bank));
      cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0], erases_old[bank], $sformatf(
                      "%s bank %0d: no erase pulse on 264", tag, bank));
    end

    // User erase and program, then a record write that compacts into 265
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
      cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(bank), -1, {
                      bank_tag, " model: the record write compacts"});
      cbr_tb.check(cbr_tb.ref_model.compaction_allowed(bank), {
                   bank_tag, " model: compaction erase allowed"});
      erases_new[bank] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_1];
      cbr_tb.test_mode_on();
      cbr_tb.rec_write_start(bank, next_entries);
      cbr_tb.rec_wait_done(bank, status, TIMEOUT);
      cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                      | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {bank_tag, " record write committed"});
      cbr_tb.check(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_1] > erases_new[bank], {
                   bank_tag, " record write erased 265"});

      cbr_tb.ref_model.boot_load(bank);
      cbr_tb.ref_model.buffer_invalidate(bank);
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], INFO_SECTOR_1, {
                      bank_tag, " model: 265 active after the write"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[bank], 0, {bank_tag, " model: record in slot 0"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], NEWEST + 1, {
                      bank_tag, " model: record numbered N + 1"});
      cbr_tb.check(cbr_tb.ref_model.read_slot(bank, 0, INFO_SECTOR_1).clean, {
                   bank_tag, " model: slot 0 of 265 clean"});
      cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == next_entries, {
                   bank_tag, " model: record table"});
      cbr_tb.check_log_state(bank, INFO_SECTOR_1, NEWEST + 1, 1, 1'b0, next_entries, {
                             bank_tag, " record write"});
      check_mapping(bank, {bank_tag, " record write"});
    end

    // The next boot keeps the record
    for (int bank = 0; bank < 2; bank++) begin
      erases_old[bank] = cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0];
    end
    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < 2; bank++) begin
      string bank_tag;
      bank_tag = $sformatf("%s bank %0d next boot", tag, bank);
      check_boot(bank, bank_tag);
      if (!banks[bank]) continue;
      cbr_tb.check(cbr_tb.ref_model.active_sector[bank] == INFO_SECTOR_1
                   && cbr_tb.ref_model.boot_slot[bank] == 0
                   && cbr_tb.ref_model.boot_seq[bank] == NEWEST + 1
                   && !cbr_tb.ref_model.boot_rewrite[bank]
                   && cbr_tb.ref_model.passed_over[bank] < 0, {
                   bank_tag, " model: slot 0 of 265 kept without a rewrite"});
      cbr_tb.check(cbr_tb.ref_model.spare_table[bank] == next_entries, {
                   bank_tag, " model: written table"});
      check_mapping(bank, bank_tag);
      cbr_tb.check_eq(cbr_tb.rf_erase_rises[bank][INFO_SECTOR_0], erases_old[bank], {
                      bank_tag, ": 264 kept"});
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

    run_case(2'b01);
    run_case(2'b10);
    run_case(2'b11);
    cbr_tb.finish();
  end

endmodule
