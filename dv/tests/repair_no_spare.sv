// =============================================================================
// repair_no_spare.sv : repair with every spare used ends with an error
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 50;
  localparam int SECOND_SECTOR = 51;
  localparam int MAPPED_BASE = 100;
  localparam int ERASE_LIMIT = 2;
  localparam int REPAIR_TIMEOUT = 1_000_000;
  localparam int QUICK_TIMEOUT = 2_000;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_refused(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " refused"});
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
    logic            [ 9:0] entries        [SPARES];
    logic            [ 9:0] expected       [SPARES];
    line_t                  source         [ LINES];
    line_t                  mapped         [ LINES];
    logic            [31:0] value;
    repair_seen_t           seen;
    repair_status_e         predicted;
    int                     spare;
    int                     erase_before;
    int                     cycles;
    longint unsigned        start;
    bit                     record_written;

    cbr_tb.begin_test("repair_no_spare");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);

    // Six spares mapped, one retired, and a last free one that cannot erase
    for (int index = 0; index < SPARES; index++) entries[index] = {2'd1, 8'(MAPPED_BASE + index)};
    entries[6] = {2'd2, 8'd0};
    entries[7] = {2'd0, 8'd0};
    cbr_tb.preload_record(BANK, 0, 1, entries);
    cbr_tb.preload_sector_random(BANK, spare_psect(0), 32'h6400);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h5001);
    cbr_tb.u_flash.stick_cell(BANK, spare_psect(7), 0, 0, 130.0);
    take_snapshot(BANK, SECTOR, source);
    take_snapshot(BANK, spare_psect(0), mapped);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_table(BANK, entries, "before the repair");
    reg_write(CFG_ERASE_MAX_PULSES_OFFSET, ERASE_LIMIT, "CFG_ERASE_MAX_PULSES");
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    reg_write(IRQ_EN_OFFSET, IRQ_EN_REPAIR_FAILED_MASK, "IRQ_EN");

    // Start refusals
    reg_refused(REPAIR_CTRL_OFFSET, repair_word(BANK, 256, REPAIR_COPY, 0), "sector 256");

    // The last spare retires on the way, so a record is written first
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, 8'b1000_0000, 1'b0,
                                                expected, spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_NO_SPARE, "model: no spare");
    cbr_tb.check(record_written, "model: the retirement is recorded");
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
    reg_refused(REPAIR_CTRL_OFFSET, repair_word(1 - BANK, SECTOR, REPAIR_COPY, 0),
                "start while busy");
    wait_repair(REPAIR_TIMEOUT, seen, "repair");
    cbr_tb.check_eq(seen.status, REPAIR_NO_SPARE, "repair status");
    cbr_tb.check_eq(seen.retired, 1, "one spare retired");
    cbr_tb.check(cbr_tb.irq === 1'b1, "irq raised");
    check_repair_irq(1'b0, 1'b1, "after the repair");
    reg_read(rec_reg(REC_STATE_OFFSET, BANK), value, "REC_STATE");
    cbr_tb.check_eq(field(value, REC_STATE_SEQ_MASK, REC_STATE_SEQ_LSB), 2, "retirement recorded");
    model_commit(BANK);
    check_table(BANK, expected, "after the repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "unrepaired sector");
    check_sector(BANK, MAPPED_BASE, mapped, "mapped sector");

    // Nothing left: ends at once, no record, no pulse
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECOND_SECTOR, REPAIR_COPY, '0, 1'b0,
                                                expected, spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_NO_SPARE, "model: still no spare");
    cbr_tb.check(!record_written, "model: nothing to record");
    erase_before = cbr_tb.u_flash.erase_pulses[BANK] + cbr_tb.u_flash.prog_pulses[BANK];
    start = cbr_tb.cycle;
    start_repair(BANK, SECOND_SECTOR, REPAIR_COPY, 0, '0, "second repair");
    wait_repair(QUICK_TIMEOUT, seen, "second repair");
    cbr_tb.check_eq(seen.status, REPAIR_NO_SPARE, "second repair status");
    cbr_tb.check_eq(seen.retired, 0, "no spare retired");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[BANK] + cbr_tb.u_flash.prog_pulses[BANK],
                    erase_before, "no pulse");
    cbr_tb.measure("repair_no_spare_cycles", real'(cbr_tb.cycle - start));
    check_repair_irq(1'b0, 1'b1, "after the second repair");
    reg_read(rec_reg(REC_STATE_OFFSET, BANK), value, "REC_STATE");
    cbr_tb.check_eq(field(value, REC_STATE_SEQ_MASK, REC_STATE_SEQ_LSB), 2, "no new record");
    check_table(BANK, expected, "after the second repair");
    cbr_tb.host_read_check(host_addr(BANK, SECOND_SECTOR, 9, 1), "second sector", 1'b1, 3'd2,
                           cycles);

    // The engine is free again
    start_repair(BANK, SECTOR, REPAIR_NO_COPY, 0, '0, "third repair");
    wait_repair(QUICK_TIMEOUT, seen, "third repair");
    cbr_tb.check_eq(seen.status, REPAIR_NO_SPARE, "third repair status");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_table(BANK, expected, "after the reboot");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "unrepaired sector after the reboot");

    cbr_tb.finish();
  end

endmodule
