// =============================================================================
// trim_area_fail.sv : store whose trim-area write fails
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int STEADY = 100;
  localparam int FIRST_SEQ = 5;
  localparam int FIRST_SLOTS = 3;
  localparam int HOST_SECTOR = 20;
  localparam int USER_SECTOR = 30;
  localparam int TIMEOUT = 600_000;
  localparam real STUCK_ERASED = 80.0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void spare_entries(input int lsect, output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    if (lsect >= 0) entries[lsect%SPARES] = {2'd1, 8'(lsect)};
  endfunction

  function automatic table_t stored_table();
    return uniform_table(20, 30, 2, 3, 1);
  endfunction

  function automatic logic [11:0] pe_register(input logic [11:0] offset);
    return offset + 12'(BANK) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic read_rec_state(output logic [31:0] value, input string tag);
    cbr_tb.trim_read(cbr_tb.rec_register(cbr_regs_pkg::REC_STATE_OFFSET, BANK), value, tag);
  endtask

  // User program and erase starts of a logical sector, refused or taken
  task automatic user_command(input bit erase, input bit expect_refused, input string tag);
    logic [31:0] command;
    cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_ADDR_OFFSET), 32'(USER_SECTOR) << 16, 1'b0,
                      {tag, " PE_ADDR"});
    for (int word = 0; word < 4; word++) begin
      cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_DATA_OFFSET) + 12'(4 * word),
                        32'h5A5A_0000 | 32'(word), 1'b0, {tag, " PE_DATA"});
    end
    command = cbr_regs_pkg::PE_CTRL_START_MASK
            | (32'(erase ? cbr_regs_pkg::PE_CTRL_OP_ERASE : cbr_regs_pkg::PE_CTRL_OP_PROGRAM)
               << cbr_regs_pkg::PE_CTRL_OP_LSB);
    cbr_tb.trim_write(pe_register(cbr_regs_pkg::PE_CTRL_OFFSET), command, expect_refused, {
                      tag, erase ? " erase start" : " program start"});
  endtask

  task automatic refused_commands(input string tag);
    logic [31:0] value;
    int          prog_pulses;
    int          erase_pulses;
    prog_pulses  = cbr_tb.u_flash.prog_pulses[BANK];
    erase_pulses = cbr_tb.u_flash.erase_pulses[BANK];
    user_command(1'b0, 1'b1, tag);
    user_command(1'b1, 1'b1, tag);
    cbr_tb.wait_cycles(2000);
    cbr_tb.trim_read(pe_register(cbr_regs_pkg::PE_STATUS_OFFSET), value, {tag, " PE_STATUS"});
    cbr_tb.check_eq(value[cbr_regs_pkg::PE_STATUS_BUSY_LSB], 1'b0, {tag, ": no command issued"});
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[BANK], prog_pulses, {tag, ": no program pulse"});
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[BANK], erase_pulses, {tag, ": no erase pulse"});
  endtask

  // REC_STATE with the record error, and the spare table in the registers
  task automatic check_error_state(input int seq_number, input int next_slot,
                                   input logic [9:0] entries[SPARES], input string tag);
    logic [31:0] value;
    read_rec_state(value, tag);
    cbr_tb.check_eq(value, cbr_regs_pkg::REC_STATE_READY_MASK
                    | cbr_regs_pkg::REC_STATE_REC_ERROR_MASK
                    | (32'(next_slot) << cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB)
                    | 32'(seq_number), {tag, " REC_STATE: sector 264 active, record error"});
    for (int spare = 0; spare < SPARES; spare++) begin
      cbr_tb.trim_read(cbr_tb.rec_register(cbr_regs_pkg::REC_SPARE_OFFSET, BANK)
                       + 12'(4 * spare), value, tag);
      cbr_tb.check_eq(value, 32'(entries[spare]), $sformatf("%s REC_SPARE %0d", tag, spare));
    end
  endtask

  // Log as the reference model reads it, with sector 264 active
  function automatic void check_model_log(input int seq_number, input logic [9:0] entries[SPARES],
                                          input string tag);
    cbr_tb.ref_model.boot_load(BANK);
    cbr_tb.ref_model.buffer_invalidate(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[BANK], INFO_SECTOR_0, {
                    tag, " model: sector 264 active"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[BANK], seq_number, {tag, " model: sequence number"});
    for (int spare = 0; spare < SPARES; spare++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.spare_table[BANK][spare], entries[spare], $sformatf(
                      "%s model: spare %0d", tag, spare));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [       9:0] entries     [SPARES];
    logic [       9:0] new_entries [SPARES];
    logic [     255:0] word;
    logic [CODE_W-1:0] codeword;
    logic [      31:0] status;
    int                stuck_bit;
    int                seq_number;
    int                corrected;
    int                uncorrectable;
    int                psect;
    int                slot;
    int                next_seq;
    bit                compacts;

    cbr_tb.begin_test("trim_area_fail");
    spare_entries(4, entries);
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_1);
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, FIRST_SEQ, stored_table());
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, FIRST_SLOTS, FIRST_SEQ, entries);
    cbr_tb.preload_sector_random(BANK, HOST_SECTOR, 32'h2A00);
    cbr_tb.host_sector[BANK] = HOST_SECTOR;
    seq_number = FIRST_SEQ + FIRST_SLOTS - 1;

    // One cell of the first line of trim copy 0 in sector 265 stays erased.
    // It is a cell that the stored word programs, so the erase of the store
    // passes and its program of line 192 runs out of pulses.
    word     = cbr_tb.trim_model.make_word(seq_number + 1, stored_table());
    codeword = cbr_tb.ref_model.encode(word[255:128]);
    stuck_bit = -1;
    for (int index = 0; index < CODE_W && stuck_bit < 0; index++) begin
      if (codeword[index] == 1'b0) stuck_bit = index;
    end
    cbr_tb.check(stuck_bit >= 0, "a programmed cell in the first trim line");
    cbr_tb.u_flash.stick_cell(BANK, INFO_SECTOR_1, AREA_LINE, stuck_bit, STUCK_ERASED);

    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check_log_state(BANK, INFO_SECTOR_0, seq_number, FIRST_SLOTS, 1'b0, entries,
                           "first boot");
    cbr_tb.trim_check_table(BANK, "first boot");
    cbr_tb.trim_model.next_write(cbr_tb.ref_model, BANK, psect, slot, next_seq, compacts);
    cbr_tb.check(psect == INFO_SECTOR_0 && slot == FIRST_SLOTS && next_seq == seq_number + 1,
                 "model: next record in slot 3 of sector 264");
    cbr_tb.test_mode_on();

    // Store that fails in the trim area
    cbr_tb.rec_store_start(BANK);
    cbr_tb.rec_wait_done(BANK, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_ERROR_MASK, "store ends with an error");
    cbr_tb.trim_read(cbr_regs_pkg::IRQ_RAW_OFFSET, status, "IRQ_RAW");
    cbr_tb.check_eq(status[cbr_regs_pkg::IRQ_RAW_RECORD_ERROR_LSB], 1'b1, "RECORD_ERROR raised");
    cbr_tb.check_eq(status[cbr_regs_pkg::IRQ_RAW_RECORD_DONE_LSB], 1'b1, "RECORD_DONE raised");
    check_error_state(seq_number, FIRST_SLOTS, entries, "failed store");
    cbr_tb.trim_check_table(BANK, "failed store");
    cbr_tb.trim_check_status("failed store");

    // Rest of the trim area and slot 0 left blank
    codeword = cbr_tb.ref_model.read_cells(BANK, INFO_SECTOR_1, AREA_LINE,
                                           cbr_tb.trim_model.effective(BANK).pv);
    cbr_tb.check_eq(codeword[stuck_bit], 1'b1, "model: stuck cell fails program verify");
    for (int line = AREA_LINE + 1; line < AREA_LINE + 6; line++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.read_cells(BANK, INFO_SECTOR_1, line,
                                                  cbr_tb.ref_model.blank_code(BANK)),
                      {CODE_W{1'b1}}, $sformatf("trim line %0d left blank", line));
    end
    cbr_tb.check(cbr_tb.ref_model.read_slot(BANK, 0, INFO_SECTOR_1).blank,
                 "slot 0 of sector 265 left blank");
    check_model_log(seq_number, entries, "failed store");

    // User program and erase refused, host reads served
    refused_commands("after the failed store");
    cbr_tb.host_sweep(BANK, HOST_SECTOR, 0, 8, corrected, uncorrectable, "after the failed store");

    // Record write into the old sector, with the flag kept
    spare_entries(9, new_entries);
    cbr_tb.rec_write_start(BANK, new_entries);
    cbr_tb.rec_wait_done(BANK, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, "record write after the failure");
    seq_number++;
    check_error_state(seq_number, FIRST_SLOTS + 1, new_entries, "record write after the failure");
    check_model_log(seq_number, new_entries, "record write after the failure");
    refused_commands("after the record write");

    // Boot with sector 264 and its table, and commands taken again
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check(cbr_tb.trim_model.boot_table[BANK] && cbr_tb.trim_model.boot_sector[BANK]
                 == INFO_SECTOR_0 && cbr_tb.trim_model.boot_sequence[BANK] == FIRST_SEQ,
                 "model: table of sector 264 loaded");
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[BANK], INFO_SECTOR_0, "model: 264 active");
    cbr_tb.check_log_state(BANK, INFO_SECTOR_0, seq_number, FIRST_SLOTS + 1, 1'b0, new_entries,
                           "boot after the failure");
    cbr_tb.trim_check_table(BANK, "boot after the failure");
    cbr_tb.trim_check_status("boot after the failure");
    cbr_tb.trim_check_eff("boot after the failure");
    cbr_tb.host_sweep(BANK, HOST_SECTOR, 8, 8, corrected, uncorrectable, "boot after the failure");
    user_command(1'b0, 1'b0, "boot after the failure");
    begin
      int waited;
      waited = 0;
      do begin
        cbr_tb.trim_read(pe_register(cbr_regs_pkg::PE_STATUS_OFFSET), status, "PE_STATUS");
        if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
        waited += 67;
      end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < TIMEOUT);
      cbr_tb.check_eq((status & cbr_regs_pkg::PE_STATUS_STATUS_MASK)
                      >> cbr_regs_pkg::PE_STATUS_STATUS_LSB, cbr_regs_pkg::PE_STATUS_STATUS_OK,
                      "program after the boot ends OK");
    end

    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal");
    cbr_tb.finish();
  end

endmodule
