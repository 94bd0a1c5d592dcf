// =============================================================================
// bch_mode_store.sv : mode change through REC_MODE, record and reset
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  // Sectors of each bank: data for each mode and one left erased
  localparam int SECDED_DATA = 30;
  localparam int BCH_DATA = 31;
  localparam int BLANK = 32;
  localparam int TRAFFIC_READS = 600;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Moves one cell of a SECDED line across the nominal code
  function automatic void secded_flip(input int bank, input int line, input int bit_index);
    cbr_tb.bch_flip_cell(bank, SECDED_DATA, line, bit_index);
  endfunction

  // Random host reads of both banks, each bank reading the data of its own
  // mode and its erased sector. Lines are drawn from a short range so that
  // hits come too. Every bank is idle at each address phase, so the length
  // is checked.
  task automatic traffic(input int reads, input string tag);
    int bank;
    int sector;
    int line;
    int cycles;
    cbr_tb.wait_banks_idle();
    for (int read = 0; read < reads; read++) begin
      bank   = int'($urandom_range(1, 0));
      sector = $urandom_range(3, 0) == 0 ? BLANK
             : (cbr_tb.ref_model.bch_mode[bank] ? BCH_DATA : SECDED_DATA);
      line   = int'($urandom_range(23, 0));
      cbr_tb.host_read_check(line_addr(bank, sector, line, int'($urandom_range(3, 0))), $sformatf(
                             "%s read %0d bank %0d sector %0d", tag, read, bank, sector), 1'b1,
                             3'd2, cycles);
    end
    cbr_tb.check_ecc_log(tag, 1'b1);
  endtask

  // REC_MODE of both banks against the model's mode and the store field
  task automatic check_modes(input bit store0, input bit store1, input string tag);
    cbr_tb.bch_check_mode_reg(0, cbr_tb.ref_model.bch_mode[0], store0, tag);
    cbr_tb.bch_check_mode_reg(1, cbr_tb.ref_model.bch_mode[1], store1, tag);
  endtask

  // The type of the newest record in the active sector of a bank
  function automatic logic [3:0] newest_type(input int bank);
    cbr_ref_pkg::slot_result_t result;
    logic [3:0]                type_value;
    type_value = 4'h0;
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      result = cbr_tb.ref_model.read_slot(bank, slot, cbr_tb.ref_model.active_sector[bank]);
      if (result.accepted) type_value = result.voted[127:124];
    end
    return type_value;
  endfunction

  initial begin
    logic [31:0] value;
    logic        slverr;

    cbr_tb.begin_test("bch_mode_store");
    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 18.0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, SECDED_DATA, 32'h5E00 + 32'(bank));
      cbr_tb.bch_preload_sector_random(bank, BCH_DATA, 32'hBC00 + 32'(bank));
      for (int line = 0; line < 24; line += 3) secded_flip(bank, line, (37 * line) % CODE_W);
      for (int pair = 0; pair < 12; pair++) begin
        void'(cbr_tb.bch_inject(bank, BCH_DATA, pair, pair % 4, 2'b11, 2'b11));
      end
    end

    // blank part: SECDED in both banks, and REC_MODE only in test mode
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(0, 1'b0, "blank part");
    cbr_tb.bch_require_mode(1, 1'b0, "blank part");
    check_modes(1'b0, 1'b0, "blank part");
    cbr_tb.u_apb.write(cbr_tb.bch_rec_mode_addr(0), 32'h1, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, "REC_MODE write refused out of test mode");
    check_modes(1'b0, 1'b0, "after the refused write");
    traffic(TRAFFIC_READS / 4, "SECDED both");

    // bank 0 to BCH through the registers; the mode in use holds to reset
    cbr_tb.bch_set_mode(0, 1'b1, "bank 0 to BCH", 1'b0);
    check_modes(1'b1, 1'b0, "bank 0 stored BCH");
    cbr_tb.check_eq(newest_type(0), RECORD_TYPE_BCH, "type of the record of bank 0");
    traffic(TRAFFIC_READS / 4, "stored, not yet in use");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(0, 1'b1, "bank 0 booted");
    cbr_tb.bch_require_mode(1, 1'b0, "bank 1 booted");
    check_modes(1'b1, 1'b0, "bank 0 in BCH");
    traffic(TRAFFIC_READS, "BCH and SECDED");

    // a later record write keeps the mode, so the next boot keeps it too
    begin
      logic [31:0] status;
      cbr_tb.test_mode_on();
      cbr_tb.rec_write_start(0, cbr_tb.ref_model.spare_table[0]);
      cbr_tb.rec_wait_done(0, status);
      cbr_tb.test_mode_off();
      cbr_tb.check_eq(status & 32'hF, REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK,
                      "record of bank 0 committed");
      cbr_tb.ref_model.buffer_invalidate(0);
      cbr_tb.check_eq(newest_type(0), RECORD_TYPE_BCH, "type of a later record of bank 0");
    end

    // swap: bank 0 back to SECDED and bank 1 to BCH, one reset for both
    cbr_tb.bch_set_mode(0, 1'b0, "bank 0 to SECDED", 1'b0);
    cbr_tb.bch_set_mode(1, 1'b1, "bank 1 to BCH", 1'b0);
    check_modes(1'b0, 1'b1, "both stored");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(0, 1'b0, "bank 0 booted again");
    cbr_tb.bch_require_mode(1, 1'b1, "bank 1 booted again");
    check_modes(1'b0, 1'b1, "swapped");
    traffic(TRAFFIC_READS, "SECDED and BCH");

    // the mode holds over a reset without a record write
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(1, 1'b1, "bank 1 after a plain reset");
    check_modes(1'b0, 1'b1, "plain reset");
    traffic(TRAFFIC_READS / 4, "after a plain reset");

    cbr_tb.u_apb.read(IRQ_RAW_OFFSET, value, slverr);
    cbr_tb.check_eq(value[1:0], {1'(cbr_tb.ref_model.uncorr_count != 0),
                                 1'(cbr_tb.ref_model.corr_count != 0)}, "IRQ_RAW ECC bits");
    cbr_tb.finish();
  end

endmodule
