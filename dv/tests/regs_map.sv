// =============================================================================
// regs_map.sv : reset values, field access and byte strobes
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag,
                           input logic [3:0] strobe = 4'hF);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, strobe, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  // CFG_RD_WAIT to CFG_ERASE_MAX_PULSES
  localparam int CFG_WORDS = 14;

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string tag);
    logic [31:0] value;
    reg_read(addr, value, tag);
    cbr_tb.check_eq(value, expected, tag);
  endtask

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strobe);
    return {{8{strobe[3]}}, {8{strobe[2]}}, {8{strobe[1]}}, {8{strobe[0]}}};
  endfunction

  task automatic wait_pe_done(input int bank, output logic [31:0] status, input string tag);
    int polls;
    polls = 0;
    do begin
      reg_read(PE_STATUS_OFFSET + 12'(bank) * PE_STRIDE, status, tag);
      polls++;
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && polls < 20_000);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  // Reset value of every register with a defined reset, in or out of test mode
  task automatic check_resets(input bit test_registers);
    logic [31:0] value;
    for (int index = 0; index < REG_COUNT; index++) begin
      if (REG_TEST_MODE[index] != test_registers) continue;
      reg_read(REG_ADDR[index], value, REG_NAME[index]);
      cbr_tb.check_eq(value & REG_RESET_MASK[index], REG_RESET[index] & REG_RESET_MASK[index], {
                      REG_NAME[index], " reset value"});
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;
    logic [      31:0] value;
    logic [      31:0] previous;
    logic [      31:0] pattern;
    logic [      31:0] expected;
    logic [      31:0] patterns   [5];
    logic [      31:0] cfg_before [CFG_WORDS];
    logic [      31:0] irq_events;
    logic              slverr;
    int                cycles;

    cbr_tb.begin_test("regs_map");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    codeword = cbr_tb.ref_model.encode(data);
    codeword[12] = ~codeword[12];
    cbr_tb.u_flash.preload_line(0, 5, 1, codeword);
    codeword[77] = ~codeword[77];
    cbr_tb.u_flash.preload_line(0, 5, 2, codeword);
    cbr_tb.u_flash.preload_line(0, 6, 0, cbr_tb.ref_model.encode(data));
    cbr_tb.reset_dut();

    // Reset values, from the first cycle after reset
    check_resets(1'b0);
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    reg_expect(TEST_CTRL_OFFSET, 32'd1, "TEST_CTRL in test mode");
    check_resets(1'b1);
    cbr_tb.wait_bank_ready();

    // Fields driven by the banks once the log of both is loaded
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value, STATUS_BANK_READY_MASK | STATUS_TEST_MODE_MASK, "STATUS when ready");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      reg_expect(REC_STATE_OFFSET + 12'(bank) * REC_STRIDE, REC_STATE_READY_MASK, $sformatf(
                 "REC_STATE bank %0d on an empty log", bank));
      for (int spare = 0; spare < SPARES; spare++) begin
        reg_expect(REC_SPARE_OFFSET + 12'(bank) * REC_STRIDE + 12'(4 * spare), 32'd0, $sformatf(
                   "REC_SPARE bank %0d spare %0d", bank, spare));
        reg_expect(CAM_ENTRY_OFFSET + 12'(4 * (8 * bank + spare)), 32'd0, $sformatf(
                   "CAM_ENTRY %0d", 8 * bank + spare));
      end
      reg_expect(PE_STATUS_OFFSET + 12'(bank) * PE_STRIDE, 32'd0, $sformatf(
                 "PE_STATUS bank %0d idle", bank));
    end

    // configuration words before the pattern loop, to check that writes to
    // the other windows leave them alone
    for (int word = 0; word < CFG_WORDS; word++) begin
      reg_read(CFG_RD_WAIT_OFFSET + 12'(4 * word), cfg_before[word], "CFG before the patterns");
    end

    // Read and write fields with patterns, each register put back after
    for (int index = 0; index < REG_COUNT; index++) begin
      if (REG_RW_MASK[index] == 0) continue;
      patterns = '{32'hFFFF_FFFF, 32'h0000_0000, 32'hA5A5_A5A5, 32'h5A5A_5A5A, $urandom()};
      reg_read(REG_ADDR[index], previous, REG_NAME[index]);
      expected = previous;
      foreach (patterns[pick]) begin
        pattern = patterns[pick] & ~REG_START_MASK[index] & ~REG_W1C_MASK[index];
        // PATROL_CTRL refuses a VOTES value of 3
        if (REG_ADDR[index] == PATROL_CTRL_OFFSET &&
            (pattern & PATROL_CTRL_VOTES_MASK) == PATROL_CTRL_VOTES_MASK) begin
          pattern &= ~(32'd2 << PATROL_CTRL_VOTES_LSB);
        end
        // TRIM_DWELL and TRIM_STALE refuse a value below their minimum
        if ((REG_ADDR[index] == TRIM_DWELL_OFFSET &&
             (pattern & TRIM_DWELL_VALUE_MASK) < TRIM_DWELL_VALUE_MIN) ||
            (REG_ADDR[index] == TRIM_STALE_OFFSET &&
             (pattern & TRIM_STALE_VALUE_MASK) < TRIM_STALE_VALUE_MIN)) begin
          cbr_tb.u_apb.write(REG_ADDR[index], pattern, 4'hF, slverr);
          cbr_tb.check_eq(slverr, 1'b1, $sformatf("%s pattern %h refused", REG_NAME[index], pattern));
          reg_expect(REG_ADDR[index], expected, $sformatf("%s unchanged by %h", REG_NAME[index],
                                                          pattern));
          continue;
        end
        reg_write(REG_ADDR[index], pattern, REG_NAME[index]);
        expected = (pattern & REG_RW_MASK[index]) | (previous & ~REG_RW_MASK[index] & ~REG_START_MASK[index]);
        reg_expect(REG_ADDR[index], expected, $sformatf("%s pattern %h", REG_NAME[index], pattern));
      end
      reg_write(REG_ADDR[index], previous, REG_NAME[index]);
      reg_expect(REG_ADDR[index], previous, {REG_NAME[index], " put back"});
    end

    for (int word = 0; word < CFG_WORDS; word++) begin
      reg_expect(CFG_RD_WAIT_OFFSET + 12'(4 * word), cfg_before[word], $sformatf(
                 "CFG word %0d after the patterns of every register", word));
    end

    // Byte strobes
    reg_write(PE_DATA_OFFSET, 32'h0000_0000, "PE_DATA0 clear");
    expected = 32'h0;
    for (int lane = 0; lane < 4; lane++) begin
      pattern = 32'h8C8C_8C8C ^ (32'h1111_1111 << lane);
      reg_write(PE_DATA_OFFSET, pattern, $sformatf("PE_DATA0 byte %0d", lane), 4'(1 << lane));
      expected = (expected & ~byte_mask(4'(1 << lane))) | (pattern & byte_mask(4'(1 << lane)));
      reg_expect(PE_DATA_OFFSET, expected, $sformatf("PE_DATA0 after byte %0d", lane));
    end
    reg_write(PE_DATA_OFFSET, 32'h1234_5678, "PE_DATA0");
    reg_write(PE_DATA_OFFSET, 32'hFFFF_FFFF, "PE_DATA0 no strobe", 4'h0);
    reg_expect(PE_DATA_OFFSET, 32'h1234_5678, "PE_DATA0 unchanged by a write with no strobe");
    reg_write(PE_ADDR_OFFSET + PE_STRIDE, 32'hFFFF_FFFF, "PE_ADDR bank 1 bytes 2 and 0", 4'h5);
    reg_expect(PE_ADDR_OFFSET + PE_STRIDE, 32'h00FF_00FF, "PE_ADDR bank 1 after bytes 2 and 0");
    reg_write(PE_ADDR_OFFSET + PE_STRIDE, 32'hFFFF_FFFF, "PE_ADDR bank 1 bytes 3 and 1", 4'hA);
    reg_expect(PE_ADDR_OFFSET + PE_STRIDE, 32'h81FF_01FF, "PE_ADDR bank 1 after all bytes");
    reg_write(PE_ADDR_OFFSET + PE_STRIDE, 32'h0, "PE_ADDR bank 1 clear");
    reg_write(CFG_SETTLE_TIMEOUT_OFFSET, 32'h0000_3700, "SETTLE_TIMEOUT byte 1", 4'h2);
    reg_expect(CFG_SETTLE_TIMEOUT_OFFSET, 32'h0000_3700, "SETTLE_TIMEOUT after byte 1");
    reg_write(CFG_SETTLE_TIMEOUT_OFFSET, CFG_SETTLE_TIMEOUT_RESET, "SETTLE_TIMEOUT reset value");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key with three strobes", 4'h7);
    reg_expect(TEST_CTRL_OFFSET, 32'd0, "key without every strobe leaves test mode");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    reg_expect(TEST_CTRL_OFFSET, 32'd1, "TEST_CTRL in test mode again");
    reg_write(TEST_CTRL_OFFSET, 32'h0, "test mode off");
    reg_expect(TEST_CTRL_OFFSET, 32'd0, "any other write leaves test mode");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");

    // Read-only registers refuse writes and keep their value
    for (int index = 0; index < REG_COUNT; index++) begin
      if (!REG_READ_ONLY[index]) continue;
      reg_read(REG_ADDR[index], previous, REG_NAME[index]);
      cbr_tb.u_apb.write(REG_ADDR[index], ~previous, 4'hF, slverr);
      cbr_tb.check_eq(slverr, 1'b1, {REG_NAME[index], " write refused"});
      reg_expect(REG_ADDR[index], previous, {REG_NAME[index], " unchanged"});
    end

    // Events for the W1C bits
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(host_addr(0, 5, 1, 2), "single error read", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(host_addr(0, 5, 2, 1), "double error read", 1'b1, 3'd2, cycles);
    cbr_tb.check_ecc_log("after the error reads");
    reg_write(PE_ADDR_OFFSET, 32'd6 << PE_ADDR_SECT_LSB, "PE_ADDR 6/0");
    for (int word = 0; word < 4; word++) begin
      reg_write(PE_DATA_OFFSET + 12'(4 * word), ~data[32*word+:32], "PE_DATA");
    end
    reg_write(PE_CTRL_OFFSET, PE_CTRL_START_MASK, "program over data");
    wait_pe_done(0, value, "program over data");
    cbr_tb.check_eq(value[PE_STATUS_STATUS_LSB+:3], PE_NOT_BLANK, "program over data NOT_BLANK");
    reg_write(REC_CTRL_OFFSET + REC_STRIDE, REC_CTRL_START_MASK, "record write bank 1");
    do
    reg_read(REC_STATUS_OFFSET + REC_STRIDE, value, "REC_STATUS");
    while (value[REC_STATUS_DONE_LSB] !== 1'b1);
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK, "record committed");
    irq_events = IRQ_RAW_ECC_CORR_MASK | IRQ_RAW_ECC_UNCORR_MASK | IRQ_RAW_PE_DONE_MASK
               | IRQ_RAW_PE_ERROR_MASK | IRQ_RAW_RECORD_DONE_MASK;
    reg_expect(IRQ_RAW_OFFSET, irq_events, "IRQ_RAW after the events");
    reg_expect(IRQ_STATUS_OFFSET, 32'd0, "IRQ_STATUS with nothing enabled");

    // W1C of IRQ_RAW, one bit at a time, with no strobe and with zeros first
    reg_write(IRQ_RAW_OFFSET, 32'd0, "IRQ_RAW write zeros");
    reg_write(IRQ_RAW_OFFSET, 32'hFFFF_FFFF, "IRQ_RAW no strobe", 4'h0);
    reg_expect(IRQ_RAW_OFFSET, irq_events, "IRQ_RAW unchanged by zeros and no strobe");
    reg_write(IRQ_RAW_OFFSET, 32'hFFFF_FFFF, "IRQ_RAW byte 1 only", 4'h2);
    irq_events &= ~IRQ_RAW_RECORD_DONE_MASK;
    reg_expect(IRQ_RAW_OFFSET, irq_events, "IRQ_RAW byte 1 cleared RECORD_DONE only");
    for (int bit_index = 0; bit_index < 4; bit_index++) begin
      reg_write(IRQ_RAW_OFFSET, 32'(1) << bit_index, $sformatf("IRQ_RAW clear bit %0d", bit_index));
      irq_events &= ~(32'(1) << bit_index);
      reg_expect(IRQ_RAW_OFFSET, irq_events, $sformatf("IRQ_RAW after clearing bit %0d", bit_index
                 ));
    end

    // WC counters
    reg_write(ECC_CORR_COUNT_OFFSET, 32'h0, "ECC_CORR_COUNT clear");
    reg_expect(ECC_CORR_COUNT_OFFSET, 32'd0, "ECC_CORR_COUNT cleared");
    reg_expect(ECC_CORR_ADDR_OFFSET,
               32'(cbr_tb.ref_model.corr_addr) |
                   (32'(cbr_tb.ref_model.corr_bits) << ECC_CORR_ADDR_BITS_LSB),
               "ECC_CORR_ADDR kept");
    reg_expect(ECC_UNCORR_COUNT_OFFSET, 32'd1, "ECC_UNCORR_COUNT not cleared by the other");
    reg_write(ECC_UNCORR_COUNT_OFFSET, 32'h1234, "ECC_UNCORR_COUNT clear");
    reg_expect(ECC_UNCORR_COUNT_OFFSET, 32'd0, "ECC_UNCORR_COUNT cleared");
    reg_expect(ECC_UNCORR_SYND_OFFSET,
               32'(cbr_tb.ref_model.uncorr_syndrome) |
                   (32'(cbr_tb.ref_model.uncorr_s3) << ECC_UNCORR_SYND_S3_LSB),
               "ECC_UNCORR_SYND kept");

    // PE_CAND: VALID is W1C, LSECT read only
    reg_write(CFG_ERASE_MAX_PULSES_OFFSET, 32'd0, "ERASE_MAX_PULSES 0");
    reg_write(PE_ADDR_OFFSET + PE_STRIDE, 32'd9 << PE_ADDR_SECT_LSB, "PE_ADDR bank 1");
    reg_write(PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK | PE_CTRL_OP_MASK, "erase 1/9");
    wait_pe_done(1, value, "erase 1/9");
    cbr_tb.check_eq(value[PE_STATUS_STATUS_LSB+:3], PE_EXHAUSTED, "erase 1/9 EXHAUSTED");
    reg_write(CFG_ERASE_MAX_PULSES_OFFSET, CFG_ERASE_MAX_PULSES_RESET, "ERASE_MAX_PULSES");
    reg_expect(PE_CAND_OFFSET + PE_STRIDE, PE_CAND_VALID_MASK | 32'd9, "PE_CAND bank 1");
    reg_expect(PE_CAND_OFFSET, 32'd0, "PE_CAND bank 0 empty");
    reg_write(PE_CAND_OFFSET + PE_STRIDE, 32'h7FFF_FFFF, "PE_CAND without VALID");
    reg_expect(PE_CAND_OFFSET + PE_STRIDE, PE_CAND_VALID_MASK | 32'd9, "PE_CAND kept");
    reg_write(PE_CAND_OFFSET + PE_STRIDE, PE_CAND_VALID_MASK, "PE_CAND clear");
    reg_read(PE_CAND_OFFSET + PE_STRIDE, value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b0, "PE_CAND VALID cleared");

    // TEST_LOCK is set-only and ends test mode
    reg_write(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK zero");
    reg_expect(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK not set by zero");
    reg_write(TEST_LOCK_OFFSET, TEST_LOCK_LOCK_MASK, "TEST_LOCK set");
    reg_expect(TEST_LOCK_OFFSET, 32'd1, "TEST_LOCK set");
    reg_write(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK zero again");
    reg_expect(TEST_LOCK_OFFSET, 32'd1, "TEST_LOCK stays set");
    reg_expect(TEST_CTRL_OFFSET, 32'd0, "test mode left by the lock");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value & (STATUS_TEST_LOCK_MASK | STATUS_TEST_MODE_MASK), STATUS_TEST_LOCK_MASK,
                    "STATUS lock set, test mode off");

    // A system reset clears the lock
    cbr_tb.reset_dut();
    reg_expect(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK after reset");
    reg_expect(IRQ_RAW_OFFSET, 32'd0, "IRQ_RAW after reset");
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(host_addr(0, 6, 0, 3), "read after the register sweep", 1'b1, 3'd2,
                           cycles);

    cbr_tb.finish();
  end

endmodule
