// =============================================================================
// rec_boot.sv : boot load of the record log, votes and rewrites
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic start_program(input int bank, input int sector, input int line,
                               input logic [DATA_W-1:0] data, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
    end
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank), cbr_regs_pkg::PE_CTRL_START_MASK, tag);
  endtask

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
      waited += 34;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int status_code(input logic [31:0] status);
    return int'((status & cbr_regs_pkg::PE_STATUS_STATUS_MASK) >> cbr_regs_pkg::PE_STATUS_STATUS_LSB);
  endfunction

  function automatic int pulse_field(input logic [31:0] status);
    return int'((status & cbr_regs_pkg::PE_STATUS_PULSES_MASK) >> cbr_regs_pkg::PE_STATUS_PULSES_LSB);
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Record log checks against the reference model
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::REC_STRIDE;
  endfunction

  // REC_STATE, REC_SPARE and CAM entries after a boot, expected from the
  // cells as the model read them at the reset release.
  task automatic check_boot(input int bank, input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    int          sequence_number;
    int          next_slot;
    bit          rewrite;
    rewrite = cbr_tb.ref_model.boot_rewrite[bank];
    sequence_number = cbr_tb.ref_model.boot_seq[bank] + (rewrite ? 1 : 0);
    next_slot = cbr_tb.ref_model.highest_nonblank[bank] + 1 + (rewrite ? 1 : 0);
    expected        = cbr_regs_pkg::REC_STATE_READY_MASK | (rewrite ? cbr_regs_pkg::REC_STATE_BOOT_REWRITE_MASK : 0)
                    | (32'(next_slot) << cbr_regs_pkg::REC_STATE_NEXT_SLOT_LSB) | 32'(sequence_number);
    reg_read(rec_reg(cbr_regs_pkg::REC_STATE_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value, expected, $sformatf("%s REC_STATE bank %0d", tag, bank));
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(cbr_regs_pkg::REC_SPARE_OFFSET, bank) + 12'(4 * spare), value, tag);
      cbr_tb.check_eq(value, 32'(cbr_tb.ref_model.spare_table[bank][spare]), $sformatf(
                      "%s REC_SPARE bank %0d spare %0d", tag, bank, spare));
      reg_read(cbr_regs_pkg::CAM_ENTRY_OFFSET + 12'(4 * (8 * bank + spare)), value, tag);
      expected = cbr_tb.ref_model.spare_table[bank][spare][9:8] == 2'd1
               ? (cbr_regs_pkg::CAM_ENTRY_VALID_MASK | 32'(cbr_tb.ref_model.spare_table[bank][spare][7:0]))
               : 32'd0;
      cbr_tb.check_eq(value, expected, $sformatf("%s CAM entry bank %0d spare %0d", tag, bank, spare
                      ));
    end
    if (rewrite) begin
      cbr_pkg_slot_check(bank, next_slot - 1, sequence_number, tag);
    end
  endtask

  // The rewritten slot must read clean and hold the chosen table.
  function automatic void cbr_pkg_slot_check(input int bank, input int slot,
                                             input int sequence_number, input string tag);
    cbr_ref_pkg::slot_result_t result;
    logic [9:0] entries[SPARES];
    for (int spare = 0; spare < SPARES; spare++)
    entries[spare] = cbr_tb.ref_model.spare_table[bank][spare];
    result = cbr_tb.ref_model.read_slot(bank, slot);
    cbr_tb.check(result.accepted && result.clean, $sformatf("%s rewritten slot %0d clean", tag, slot
                 ));
    cbr_tb.check_eq(result.voted, cbr_tb.ref_model.make_record(sequence_number, entries), $sformatf(
                    "%s rewritten slot %0d record", tag, slot));
  endfunction

  function automatic void flip_copy(input int bank, input int slot, input int copy,
                                    input int first_bit, input int second_bit);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.u_flash.read_ideal(bank, PSECT_INFO_BASE, LOG_SLOTS * copy + slot,
                                         cbr_tb.ref_model.nominal_ref);
    codeword[first_bit] = ~codeword[first_bit];
    if (second_bit >= 0) codeword[second_bit] = ~codeword[second_bit];
    cbr_tb.u_flash.preload_line(bank, PSECT_INFO_BASE, LOG_SLOTS * copy + slot, codeword);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [       9:0] entries    [SPARES];
    logic [DATA_W-1:0] spare_data;
    logic [      31:0] word;
    logic              resp;
    int                cycles;

    cbr_tb.begin_test("rec_boot");

    // Weak-tail cells in the log would make some seeds rewrite on the first
    // boot and move the chosen slot, which the cases below build on.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);

    // Bank 0: slots 0 to 4, the highest with a lower sequence number
    for (int slot = 0; slot < 5; slot++) begin
      for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
      entries[0] = {2'd1, 8'(40 + slot)};
      if (slot == 4) begin
        entries[0] = {2'd2, 8'd0};
        entries[2] = {2'd1, 8'd7};
      end
      cbr_tb.preload_record(0, slot, slot == 4 ? 2 : slot + 1, entries);
    end
    for (int word_index = 0; word_index < 4; word_index++)
    spare_data[32*word_index+:32] = $urandom();
    cbr_tb.u_flash.preload_line(0, PSECT_SPARE_BASE + 2, 0, cbr_tb.ref_model.encode(spare_data));

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[0], 4, "model chose slot 4");
    check_boot(0, "highest slot wins");
    check_boot(1, "empty log");
    cbr_tb.u_ahb.read({10'd0, 1'b0, 8'd7, 9'd0, 2'd1, 2'b00}, 3'd2, word, resp, cycles);
    cbr_tb.check_eq(word, spare_data[32+:32], "sector 7 served from spare 2");

    // One bit error in copy 1 of the chosen slot: accepted, rewritten
    flip_copy(0, 4, 1, 45, -1);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(cbr_tb.ref_model.boot_rewrite[0], "model expects a rewrite");
    check_boot(0, "single error copy");

    // A clean rewritten slot is chosen again with no rewrite
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(!cbr_tb.ref_model.boot_rewrite[0], "model expects no rewrite");
    check_boot(0, "after rewrite");

    // Two bit errors in copy 0 of the top slot: the other copies decide
    flip_copy(0, 5, 0, 3, 90);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_boot(0, "double error copy");

    // Two copies corrupted by a double error: the slot fails the vote and
    // the slot below is chosen, then rewritten above
    flip_copy(0, 6, 0, 5, 70);
    flip_copy(0, 6, 1, 6, 71);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_boot(0, "failed slot");

    cbr_tb.finish();
  end

endmodule
