// =============================================================================
// repair_weak_spare.sv : spares that fail their erase or copy are retired
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 12;
  localparam int SECOND_SECTOR = 13;
  localparam int WEAK_LINE = 20;
  localparam int ERASE_LIMIT = 4;
  localparam int REPAIR_TIMEOUT = 3_000_000;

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
    logic           [       9:0] expected       [SPARES];
    line_t                       source         [ LINES];
    line_t                       second         [ LINES];
    logic           [CODE_W-1:0] target;
    repair_seen_t                seen;
    repair_status_e              predicted;
    int                          spare;
    int                          stuck_bit;
    int                          pulses_before;
    bit                          record_written;

    cbr_tb.begin_test("repair_weak_spare");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h1201);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, SECOND_SECTOR, 32'h1301);
    cbr_tb.ci_erase_tail(BANK, SECOND_SECTOR, 64);
    take_snapshot(BANK, SECTOR, source);
    take_snapshot(BANK, SECOND_SECTOR, second);

    // Spare 0 cannot be erased, and spare 2 cannot be programmed at one
    // target-0 cell of the copy of the second sector
    cbr_tb.u_flash.stick_cell(BANK, spare_psect(0), 3, 5, 130.0);
    target    = cbr_tb.ref_model.encode(second[WEAK_LINE]);
    stuck_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && stuck_bit < 0; bit_index++) begin
      if (!target[bit_index]) stuck_bit = bit_index;
    end
    cbr_tb.u_flash.stick_cell(BANK, spare_psect(2), WEAK_LINE, stuck_bit, 100.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(CFG_ERASE_MAX_PULSES_OFFSET, ERASE_LIMIT, "CFG_ERASE_MAX_PULSES");
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");

    // Erase of the first spare exhausts
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, 8'b0000_0001, 1'b0,
                                                expected, spare, record_written);
    cbr_tb.check_eq(spare, 1, "model: spare 1 after spare 0 retires");
    pulses_before = erase_starts[BANK][spare_psect(0)];
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
    wait_repair(REPAIR_TIMEOUT, seen, "repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "repair status");
    cbr_tb.check_eq(seen.spare, spare, "repair spare");
    cbr_tb.check_eq(seen.retired, 1, "one spare retired");
    cbr_tb.check_eq(erase_starts[BANK][spare_psect(0)] - pulses_before, ERASE_LIMIT,
                    "weak spare got the erase limit");
    check_repair_irq(1'b1, 1'b0, "after the repair");
    model_commit(BANK);
    check_table(BANK, expected, "after the repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "after the repair");

    // Program of the next spare exhausts; the copy starts again on spare 3
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECOND_SECTOR, REPAIR_COPY, 8'b0000_0100,
                                                1'b0, expected, spare, record_written);
    cbr_tb.check_eq(spare, 3, "model: spare 3 after spare 2 retires");
    pulses_before = prog_starts[BANK][spare_psect(2)];
    start_repair(BANK, SECOND_SECTOR, REPAIR_COPY, 0, '0, "second repair");
    wait_repair(REPAIR_TIMEOUT, seen, "second repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "second repair status");
    cbr_tb.check_eq(seen.spare, spare, "second repair spare");
    cbr_tb.check_eq(seen.retired, 1, "one spare retired");
    cbr_tb.check(prog_starts[BANK][spare_psect(2)] - pulses_before >= int'(PROG_MAX_PULSES_RESET),
                 "weak spare got the program limit");
    check_repair_irq(1'b1, 1'b0, "after the second repair");
    model_commit(BANK);
    check_table(BANK, expected, "after the second repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECOND_SECTOR, second, "after the second repair");

    // Retired spares stay retired
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    check_table(BANK, expected, "after the reboot");
    check_sector(BANK, SECTOR, source, "first sector after the reboot");
    check_sector(BANK, SECOND_SECTOR, second, "second sector after the reboot");

    cbr_tb.finish();
  end

endmodule
