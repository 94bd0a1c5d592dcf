// =============================================================================
// rec_full.sv : compaction of a full log and boot on the new sector
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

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

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Spare table of every slot: spare 0 names the slot, spare 1 is fixed
  function automatic void slot_table(input int slot, output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[0] = {2'd1, 8'(100 + slot)};
    entries[1] = {2'd1, 8'd7};
  endfunction

  task automatic check_table(input int bank, input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(4 * spare), value, tag);
      cbr_tb.check_eq(value, 32'(cbr_tb.ref_model.spare_table[bank][spare]), $sformatf(
                      "%s REC_SPARE %0d", tag, spare));
      reg_read(CAM_ENTRY_OFFSET + 12'(4 * (8 * bank + spare)), value, tag);
      expected = cbr_tb.ref_model.spare_table[bank][spare][9:8] == 2'd1
               ? (CAM_ENTRY_VALID_MASK | 32'(cbr_tb.ref_model.spare_table[bank][spare][7:0]))
               : 32'd0;
      cbr_tb.check_eq(value, expected, $sformatf("%s CAM entry %0d", tag, 8 * bank + spare));
    end
  endtask

  // table of bank 0 against expected entries, in REC_SPARE and the CAM
  task automatic check_entries(input int bank, input logic [9:0] entries[SPARES], input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(4 * spare), value, tag);
      cbr_tb.check_eq(value, 32'(entries[spare]), $sformatf("%s REC_SPARE %0d", tag, spare));
      reg_read(CAM_ENTRY_OFFSET + 12'(4 * (8 * bank + spare)), value, tag);
      expected = entries[spare][9:8] == 2'd1 ? (CAM_ENTRY_VALID_MASK | 32'(entries[spare][7:0]))
                                             : 32'd0;
      cbr_tb.check_eq(value, expected, $sformatf("%s CAM entry %0d", tag, 8 * bank + spare));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Program and erase pulses of bank 0
  // ---------------------------------------------------------------------------
  int prog_rises;
  bit prog_on;
  int erase_rises;
  bit erase_on;

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.fm_prog_en[0] === 1'b1 && !prog_on) prog_rises++;
    prog_on = cbr_tb.fm_prog_en[0] === 1'b1;
    if (cbr_tb.fm_erase_en[0] === 1'b1 && !erase_on) erase_rises++;
    erase_on = cbr_tb.fm_erase_en[0] === 1'b1;
  end

  // ---------------------------------------------------------------------------
  // Host reads while the record write runs
  // ---------------------------------------------------------------------------
  bit reads_on;
  bit reads_running;
  int reads_done;

  task automatic host_traffic();
    int cycles;
    reads_running = 1'b1;
    while (reads_on) begin
      cbr_tb.host_read_check(host_addr(
                             0, $urandom_range(8, 6), $urandom_range(15, 0), $urandom_range(3, 0)),
                             "read during the record write", 1'b0, 3'd2, cycles);
      reads_done++;
      cbr_tb.wait_cycles($urandom_range(10, 0));
    end
    reads_running = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [       9:0] entries       [SPARES];
    logic [       9:0] new_entries   [SPARES];
    logic [CODE_W-1:0] old_top;
    int                erases_before;
    logic [CODE_W-1:0] codeword;
    logic [      31:0] value;
    logic [      31:0] kept;
    int                polls;
    int                cycles;
    int                pulses_before;

    cbr_tb.begin_test("rec_full");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(0, 6, 32'h0606);
    cbr_tb.preload_sector_random(0, PSECT_SPARE_BASE + 1, 32'h0707);
    cbr_tb.preload_sector_random(0, 8, 32'h0808);
    for (int slot = 0; slot < LOG_SLOTS; slot++) begin
      slot_table(slot, entries);
      cbr_tb.preload_record(0, slot, slot + 1, entries);
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[0], 63, "model chose slot 63");
    cbr_tb.check(!cbr_tb.ref_model.boot_rewrite[0], "model: no rewrite");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value, REC_STATE_READY_MASK | (32'd64 << REC_STATE_NEXT_SLOT_LSB) | 32'd64,
                    "full log: next slot 64, sequence 64");
    check_table(0, "full log");

    // Record write with no slot left: the log compacts into sector 265. The
    // new table keeps spares 0 and 1 and maps spare 2. The expected records
    // are built by the reference model's record encoder.
    for (int spare = 0; spare < SPARES; spare++) new_entries[spare] = '0;
    new_entries[0] = {2'd1, 8'd164};
    new_entries[1] = {2'd1, 8'd7};
    new_entries[2] = {2'd1, 8'h33};
    reg_write(IRQ_EN_OFFSET, IRQ_EN_RECORD_ERROR_MASK, "IRQ_EN");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    for (int spare = 0; spare < 3; spare++)
    reg_write(rec_reg(REC_TABLE_OFFSET, 0) + 12'(4 * spare), 32'(new_entries[spare]),
              "REC_TABLE");
    pulses_before = prog_rises;
    erases_before = erase_rises;
    old_top       = cbr_tb.u_flash.read_ideal(0, PSECT_INFO_BASE, LOG_SLOTS + 63, 128);
    reads_on      = 1'b1;
    fork
      host_traffic();
    join_none
    cbr_tb.wait_cycles(20);
    reg_write(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK, "record write");
    polls = 0;
    do begin
      reg_read(rec_reg(REC_STATUS_OFFSET, 0), value, "REC_STATUS");
      polls++;
    end while (value[REC_STATUS_DONE_LSB] !== 1'b1 && polls < 100_000);
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK,
                    "compacting record write committed");
    cbr_tb.wait_cycles(200);
    reads_on = 1'b0;
    wait (!reads_running);
    cbr_tb.to_low_phase();
    cbr_tb.check(reads_done > 3, "host reads ran during the compaction");
    cbr_tb.check_eq(erase_rises - erases_before > 0, 1'b1, "sector 265 erased");
    cbr_tb.check(prog_rises - pulses_before >= RECORD_COPIES, "three copies programmed");
    cbr_tb.check_eq(cbr_tb.irq, 1'b0, "no record error");
    cbr_tb.check_eq(cbr_tb.dut.rec_regs_0.active, 1'b1, "sector 265 active");
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      codeword = cbr_tb.u_flash.read_ideal(0, PSECT_INFO_BASE + 1, LOG_SLOTS * copy, 128);
      cbr_tb.check_eq(codeword, cbr_tb.ref_model.record_codeword(65, new_entries), $sformatf(
                      "copy %0d of the record in slot 0 of sector 265", copy));
    end
    cbr_tb.check_eq(cbr_tb.u_flash.read_ideal(0, PSECT_INFO_BASE, LOG_SLOTS + 63, 128), old_top,
                    "sector 264 kept its log");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value, REC_STATE_READY_MASK | REC_STATE_ACTIVE_MASK |
                    (32'd1 << REC_STATE_NEXT_SLOT_LSB) | 32'd65, "REC_STATE after the compaction");
    check_entries(0, new_entries, "after the compaction");
    reg_read(rec_reg(REC_STATE_OFFSET, 1), value, "REC_STATE bank 1");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b0, "bank 1 has no record error");
    cbr_tb.host_read_check(host_addr(0, 7, 3, 1), "sector 7 from spare 1", 1'b0, 3'd2, cycles);
    cbr_tb.host_read_check(host_addr(0, 6, 3, 1), "sector 6", 1'b0, 3'd2, cycles);

    // The next boot takes sector 265. The reference model reads only sector
    // 264, so the checks here use the table written above.
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value & ~REC_STATE_BUSY_MASK,
                    REC_STATE_READY_MASK | REC_STATE_ACTIVE_MASK |
                    (32'd1 << REC_STATE_NEXT_SLOT_LSB) | 32'd65,
                    "boot on sector 265: next slot 1, sequence 65, no rewrite");
    cbr_tb.check_eq(cbr_tb.dut.rec_regs_0.active, 1'b1, "sector 265 active after the boot");
    check_entries(0, new_entries, "boot on sector 265");

    // An unclean record in sector 265 is rewritten into its next slot.
    codeword = cbr_tb.u_flash.read_ideal(0, PSECT_INFO_BASE + 1, 2 * LOG_SLOTS, 128);
    codeword[50] = ~codeword[50];
    cbr_tb.u_flash.preload_line(0, PSECT_INFO_BASE + 1, 2 * LOG_SLOTS, codeword);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value & (REC_STATE_READY_MASK | REC_STATE_REC_ERROR_MASK
                             | REC_STATE_NEXT_SLOT_MASK | REC_STATE_SEQ_MASK),
                    REC_STATE_READY_MASK | (32'd2 << REC_STATE_NEXT_SLOT_LSB) | 32'd66,
                    "rewrite into slot 1 of sector 265");
    cbr_tb.check_eq(cbr_tb.u_flash.read_ideal(0, PSECT_INFO_BASE + 1, 1, 128),
                    cbr_tb.ref_model.record_codeword(66, new_entries), "rewritten record");
    check_entries(0, new_entries, "after the rewrite");
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(host_addr(0, 7, 9, 2), "sector 7 after the rewrite", 1'b1, 3'd2, cycles);
    kept = cbr_tb.u_ahb.rd_data[0];
    cbr_tb.host_read_check(host_addr(0, 8, 9, 2), "sector 8", 1'b1, 3'd2, cycles);
    cbr_tb.check(kept !== cbr_tb.u_ahb.rd_data[0], "sectors 7 and 8 differ");

    cbr_tb.finish();
  end

endmodule
