// =============================================================================
// repair_copy.sv : manual relocation with copy, mapping and reboot
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 37;
  localparam int OLD_SECTOR = 5;
  localparam int CORRECTED_LINE = 10;
  localparam int REPAIR_TIMEOUT = 2_000_000;

  // ---------------------------------------------------------------------------
  // Macro activity by physical sector
  // ---------------------------------------------------------------------------
  int erase_starts[NUM_BANKS] [PSECT_LAST+1];
  int prog_starts [NUM_BANKS] [PSECT_LAST+1];
  int strobes     [NUM_BANKS] [PSECT_LAST+1];
  bit prog_on     [NUM_BANKS];
  bit erase_on    [NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      address = maddr_t'(cbr_tb.fm_addr[bank]);
      if (!$isunknown(address) && int'(address.psect) <= PSECT_LAST) begin
        if (cbr_tb.fm_prog_en[bank] === 1'b1 && !prog_on[bank]) prog_starts[bank][address.psect]++;
        if (cbr_tb.fm_erase_en[bank] === 1'b1 && !erase_on[bank]) begin
          erase_starts[bank][address.psect]++;
        end
        if (cbr_tb.fm_rd_strobe[bank] === 1'b1) strobes[bank][address.psect]++;
      end
      prog_on[bank]  = cbr_tb.fm_prog_en[bank] === 1'b1;
      erase_on[bank] = cbr_tb.fm_erase_en[bank] === 1'b1;
    end
  end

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

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Repair command and result
  // ---------------------------------------------------------------------------
  typedef struct {
    bit             busy;
    bit             done;
    repair_status_e status;
    int             retired;
    int             spare;
    int             fail_line;
  } repair_seen_t;

  function automatic logic [31:0] repair_word(input int bank, input int sector,
                                              input repair_mode_e mode, input int line);
    return REPAIR_CTRL_START_MASK | (32'(bank) << REPAIR_CTRL_BANK_LSB)
         | (32'(sector) << REPAIR_CTRL_SECT_LSB) | (32'(mode) << REPAIR_CTRL_MODE_LSB)
         | (32'(line) << REPAIR_CTRL_LINE_LSB);
  endfunction

  task automatic start_repair(input int bank, input int sector, input repair_mode_e mode,
                              input int line, input line_t data, input string tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(REPAIR_DATA_OFFSET + 12'(REPAIR_DATA_STEP * word), data[32*word+:32], tag);
    end
    reg_write(REPAIR_CTRL_OFFSET, repair_word(bank, sector, mode, line), {tag, " start"});
  endtask

  task automatic read_repair(output repair_seen_t seen, input string tag);
    logic [31:0] value;
    reg_read(REPAIR_STATUS_OFFSET, value, tag);
    seen.busy = value[REPAIR_STATUS_BUSY_LSB];
    seen.done = value[REPAIR_STATUS_DONE_LSB];
    seen.status =
        repair_status_e'(field(value, REPAIR_STATUS_STATUS_MASK, REPAIR_STATUS_STATUS_LSB));
    seen.retired = field(value, REPAIR_STATUS_RETIRED_MASK, REPAIR_STATUS_RETIRED_LSB);
    seen.spare = field(value, REPAIR_STATUS_SPARE_MASK, REPAIR_STATUS_SPARE_LSB);
    seen.fail_line = field(value, REPAIR_STATUS_FAIL_LINE_MASK, REPAIR_STATUS_FAIL_LINE_LSB);
  endtask

  task automatic wait_repair(input int timeout, output repair_seen_t seen, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      read_repair(seen, tag);
      if (!seen.done) cbr_tb.wait_cycles(64);
    end while (!seen.done && cbr_tb.cycle - start < timeout);
    cbr_tb.check(seen.done && !seen.busy, $sformatf("%s ended within %0d cycles", tag, timeout));
  endtask

  task automatic check_repair_irq(input bit expect_done, input bit expect_failed, input string tag);
    logic [31:0] value;
    reg_read(IRQ_RAW_OFFSET, value, tag);
    cbr_tb.check_eq(value[IRQ_RAW_REPAIR_DONE_LSB], expect_done, {tag, " REPAIR_DONE"});
    cbr_tb.check_eq(value[IRQ_RAW_REPAIR_FAILED_LSB], expect_failed, {tag, " REPAIR_FAILED"});
    reg_write(IRQ_RAW_OFFSET, IRQ_RAW_REPAIR_DONE_MASK | IRQ_RAW_REPAIR_FAILED_MASK, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Spare table, CAM and sector data
  // ---------------------------------------------------------------------------
  // The logical sector of a spare that is not mapped carries no meaning.
  task automatic check_table(input int bank, input logic [9:0] expected[SPARES], input string tag);
    logic [31:0] value;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(REC_SPARE_STEP * spare), value, tag);
      cbr_tb.check_eq(field(value, REC_SPARE_STATE_MASK, REC_SPARE_STATE_LSB), expected[spare][9:8],
                      $sformatf("%s REC_SPARE%0d state", tag, spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, REC_SPARE_LSECT_MASK, REC_SPARE_LSECT_LSB),
                        expected[spare][7:0], $sformatf("%s REC_SPARE%0d sector", tag, spare));
      end
      reg_read(CAM_ENTRY_OFFSET + 12'(CAM_ENTRY_STEP * (SPARES * bank + spare)), value, tag);
      cbr_tb.check_eq(value[CAM_ENTRY_VALID_LSB], expected[spare][9:8] == 2'd1, $sformatf(
                      "%s CAM entry %0d valid", tag, SPARES * bank + spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, CAM_ENTRY_LSECT_MASK, CAM_ENTRY_LSECT_LSB),
                        expected[spare][7:0], $sformatf(
                        "%s CAM entry %0d sector", tag, SPARES * bank + spare));
      end
    end
  endtask

  // Corrected data of every line of a physical sector, read from the cells
  function automatic void take_snapshot(input int bank, input int psect,
                                        output line_t lines[LINES]);
    cbr_ref_pkg::decode_t result;
    for (int line = 0; line < LINES; line++) begin
      result = cbr_tb.ref_model.decode(
          cbr_tb.ref_model.read_cells(bank, psect, line, cbr_tb.ref_model.nominal_ref));
      lines[line] = result.data;
    end
  endfunction

  // One host read of every line, rotating through the words. Each word must
  // equal the expected data and the model's prediction from the sector that
  // its own boot of the record log maps.
  task automatic check_sector(input int bank, input int sector, input line_t expected[LINES],
                              input string tag);
    cbr_ref_pkg::host_result_t        predicted;
    logic                      [31:0] addr;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    int                               wrong;
    wrong = 0;
    for (int line = 0; line < LINES; line++) begin
      addr      = host_addr(bank, sector, line, line % 4);
      predicted = cbr_tb.ref_model.host_read(addr);
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (resp !== 1'b0 || data !== expected[line][32*(line%4)+:32]
          || predicted.resp !== 1'b0 || predicted.data !== data) begin
        wrong++;
        if (wrong <= 4) begin
          cbr_tb.note($sformatf(
                      "%s @%h: resp %b data %h, model resp %b data %h, expected %h",
                      tag,
                      addr,
                      resp,
                      data,
                      predicted.resp,
                      predicted.data,
                      expected[line][32*(line%4)+:32]
                      ));
        end
      end
    end
    cbr_tb.check_eq(wrong, 0, {tag, ": lines that differ"});
  endtask

  // The model learns of a commit by booting the record log from the cells.
  function automatic void model_commit(input int bank);
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic                 [       9:0] entries        [SPARES];
    logic                 [       9:0] expected       [SPARES];
    logic                 [       9:0] empty          [SPARES];
    line_t                             source         [ LINES];
    line_t                             old_data       [ LINES];
    logic                 [CODE_W-1:0] codeword;
    logic                 [      31:0] value;
    cbr_ref_pkg::decode_t              result;
    repair_seen_t                      seen;
    repair_status_e                    predicted;
    int                                spare;
    int                                first_spare;
    int                                flip_bit;
    int                                erase_before;
    int                                main_reads;
    int                                spare_reads;
    int                                bad_lines;
    bit                                record_written;

    cbr_tb.begin_test("repair_copy");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);

    // Source with erased lines and one cell that needs correction
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h3701);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 128);
    for (int line = 100; line < 104; line++) begin
      cbr_tb.u_flash.preload_line(BANK, SECTOR, line, {CODE_W{1'b1}});
    end
    codeword = cbr_tb.ref_model.read_cells(BANK, SECTOR, CORRECTED_LINE, 128);
    flip_bit = -1;
    for (int bit_index = 0; bit_index < DATA_W && flip_bit < 0; bit_index++) begin
      if (!codeword[bit_index]) flip_bit = bit_index;
    end
    cbr_tb.u_flash.force_threshold(BANK, SECTOR, CORRECTED_LINE, flip_bit, 90.0);

    // An earlier record maps spare 0 and retires spare 1
    for (int index = 0; index < SPARES; index++) begin
      entries[index] = '0;
      empty[index]   = '0;
    end
    entries[0] = {2'd1, 8'(OLD_SECTOR)};
    entries[1] = {2'd2, 8'd0};
    cbr_tb.preload_record(BANK, 0, 1, entries);
    cbr_tb.preload_sector_random(BANK, spare_psect(0), 32'h0500);
    cbr_tb.ci_erase_tail(BANK, spare_psect(0), 128);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    take_snapshot(BANK, SECTOR, source);
    take_snapshot(BANK, spare_psect(0), old_data);
    result = cbr_tb.ref_model.decode(
        cbr_tb.ref_model.read_cells(BANK, SECTOR, CORRECTED_LINE, cbr_tb.ref_model.nominal_ref));
    cbr_tb.check(result.single, "source line needs a correction");
    check_table(BANK, entries, "before the repair");
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_OK, "model: repair succeeds");
    cbr_tb.check_eq(spare, 2, "model: lowest free spare");

    // Manual copy
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    reg_write(IRQ_EN_OFFSET, IRQ_EN_REPAIR_DONE_MASK | IRQ_EN_REPAIR_FAILED_MASK, "IRQ_EN");
    erase_before = erase_starts[BANK][spare_psect(spare)];
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
    read_repair(seen, "REPAIR_STATUS after the start");
    cbr_tb.check(seen.busy, "busy after the start");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_REPAIR_BUSY_LSB], 1'b1, "STATUS.REPAIR_BUSY");
    wait_repair(REPAIR_TIMEOUT, seen, "repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "repair status");
    cbr_tb.check_eq(seen.spare, spare, "repair spare");
    cbr_tb.check_eq(seen.retired, 0, "no spare retired");
    cbr_tb.check(erase_starts[BANK][spare_psect(spare)] > erase_before,
                 "spare erased before the copy");
    cbr_tb.check(cbr_tb.irq === 1'b1, "irq raised");
    check_repair_irq(1'b1, 1'b0, "after the repair");

    // Commit seen through the log
    model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(spare),
                    "model boots the new mapping");
    cbr_tb.check_eq(cbr_tb.ref_model.boot_slot[BANK], 1, "record in slot 1");
    reg_read(rec_reg(REC_STATE_OFFSET, BANK), value, "REC_STATE");
    cbr_tb.check_eq(field(value, REC_STATE_SEQ_MASK, REC_STATE_SEQ_LSB), 2, "sequence number");
    cbr_tb.check_eq(field(value, REC_STATE_NEXT_SLOT_MASK, REC_STATE_NEXT_SLOT_LSB), 2,
                    "next slot");
    check_table(BANK, expected, "after the repair");
    check_table(1 - BANK, empty, "other bank");

    // Spare cells hold the corrected source
    bad_lines = 0;
    for (int line = 0; line < LINES; line++) begin
      codeword =
          cbr_tb.ref_model.read_cells(BANK, spare_psect(spare), line, cbr_tb.ref_model.nominal_ref);
      if (codeword !== cbr_tb.ref_model.encode(source[line])) bad_lines++;
    end
    cbr_tb.check_eq(bad_lines, 0, "spare lines that differ from the encoded source");

    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "after the repair");
    check_sector(BANK, OLD_SECTOR, old_data, "earlier mapping");

    // Reboot through the log
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(spare),
                    "mapping after the reboot");
    check_table(BANK, expected, "after the reboot");
    check_sector(BANK, SECTOR, source, "after the reboot");

    // A mapped sector moves on and its old spare retires
    first_spare = spare;
    entries = expected;
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(spare, 3, "model: next spare");
    cbr_tb.check_eq(expected[first_spare][9:8], 2'd2, "model: old spare retired");
    main_reads  = strobes[BANK][SECTOR];
    spare_reads = strobes[BANK][spare_psect(first_spare)];
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "second repair");
    wait_repair(REPAIR_TIMEOUT, seen, "second repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "second repair status");
    cbr_tb.check_eq(seen.spare, spare, "second repair spare");
    cbr_tb.check_eq(strobes[BANK][SECTOR] - main_reads, 0, "main sector not read again");
    cbr_tb.check(strobes[BANK][spare_psect(first_spare)] - spare_reads >= LINES,
                 "every line read from the mapped spare");
    check_repair_irq(1'b1, 1'b0, "after the second repair");
    model_commit(BANK);
    check_table(BANK, expected, "after the second repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "after the second repair");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_table(BANK, expected, "second reboot");
    check_sector(BANK, SECTOR, source, "second reboot");

    cbr_tb.finish();
  end

endmodule
