// =============================================================================
// repair_scan_weak.sv : weak scan result relocated through AUTO_REPAIR
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 120;
  localparam int WEAK_LINE = 50;
  localparam real WEAK_THRESHOLD = 133.0;
  localparam int SCAN_TIMEOUT = 600_000;
  localparam int REPAIR_TIMEOUT = 2_000_000;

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

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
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
  // Margin scan
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           done;
    scan_status_e status;
    bit           weak_sector;
    int           psect;
    int           log_count;
  } scan_seen_t;

  function automatic logic [31:0] scan_word(input int bank, input int sector);
    return BIST_CTRL_START_MASK | (32'(bank) << BIST_CTRL_BANK_LSB)
         | (32'(sector) << BIST_CTRL_SECT_LSB);
  endfunction

  task automatic wait_scan(input int timeout, output scan_seen_t seen, input string tag);
    logic            [31:0] value;
    longint unsigned        start;
    start = cbr_tb.cycle;
    do begin
      reg_read(BIST_STATUS_OFFSET, value, tag);
      if (value[BIST_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(256);
    end while (value[BIST_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < timeout);
    cbr_tb.check(value[BIST_STATUS_DONE_LSB] === 1'b1, {tag, " scan ended"});
    seen.done = value[BIST_STATUS_DONE_LSB];
    seen.status = scan_status_e'(field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB));
    seen.weak_sector = value[BIST_STATUS_WEAK_LSB];
    seen.psect = field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB);
    seen.log_count = field(value, BIST_STATUS_LOG_COUNT_MASK, BIST_STATUS_LOG_COUNT_LSB);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic                          [       9:0] expected       [SPARES];
    line_t                                      source         [ LINES];
    logic                          [CODE_W-1:0] codeword;
    logic                          [      31:0] value;
    cbr_ref_scan_pkg::cbr_scan_ref              reference;
    scan_seen_t                                 scan;
    repair_seen_t                               seen;
    repair_status_e                             predicted;
    int                                         spare;
    int                                         weak_bit;
    bit                                         record_written;

    cbr_tb.begin_test("repair_scan_weak");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h7801);
    cbr_tb.ci_erase_tail(BANK, SECTOR, 64);

    // One programmed cell drifted toward nominal
    codeword = cbr_tb.ref_model.read_cells(BANK, SECTOR, WEAK_LINE, 128);
    weak_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && weak_bit < 0; bit_index++) begin
      if (!codeword[bit_index]) weak_bit = bit_index;
    end
    cbr_tb.u_flash.force_threshold(BANK, SECTOR, WEAK_LINE, weak_bit, WEAK_THRESHOLD);
    take_snapshot(BANK, SECTOR, source);
    reference = new(cbr_tb.ref_model);
    reference.predict(BANK, SECTOR, cbr_tb.ref_model.nominal_ref);
    cbr_tb.check(reference.weak_sector, "model: shaped sector is weak");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");

    // Without AUTO_REPAIR a weak scan makes no candidate
    reg_write(BIST_CTRL_OFFSET, scan_word(BANK, SECTOR), "scan start");
    wait_scan(SCAN_TIMEOUT, scan, "first scan");
    cbr_tb.check_eq(scan.status, SCAN_OK, "first scan status");
    cbr_tb.check_eq(scan.weak_sector, 1'b1, "first scan weak");
    cbr_tb.check_eq(scan.psect, SECTOR, "first scan sector");
    reg_read(pe_reg(PE_CAND_OFFSET, BANK), value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b0, "no candidate without AUTO_REPAIR");
    cbr_tb.wait_cycles(200);
    read_repair(seen, "REPAIR_STATUS");
    cbr_tb.check(!seen.busy && !seen.done, "no repair without AUTO_REPAIR");

    // With AUTO_REPAIR the weak sector is relocated with a copy
    reg_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, "AUTO_REPAIR on");
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    reg_write(BIST_CTRL_OFFSET, scan_word(BANK, SECTOR), "scan start");
    wait_scan(SCAN_TIMEOUT, scan, "second scan");
    cbr_tb.check_eq(scan.weak_sector, 1'b1, "second scan weak");
    wait_repair(REPAIR_TIMEOUT, seen, "auto repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "auto repair status");
    cbr_tb.check_eq(seen.spare, spare, "auto repair spare");
    reg_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
    cbr_tb.check_eq(value[REPAIR_CMD_AUTO_LSB], 1'b1, "issued from the candidate");
    cbr_tb.check_eq(field(value, REPAIR_CMD_MODE_MASK, REPAIR_CMD_MODE_LSB), REPAIR_COPY,
                    "weak candidate copied");
    cbr_tb.check_eq(field(value, REPAIR_CMD_SECT_MASK, REPAIR_CMD_SECT_LSB), SECTOR,
                    "candidate sector");
    check_repair_irq(1'b1, 1'b0, "after the auto repair");
    model_commit(BANK);
    check_table(BANK, expected, "after the auto repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "after the auto repair");

    // The next scan of the logical sector reads the spare
    reference.predict(BANK, spare_psect(spare), cbr_tb.ref_model.nominal_ref);
    reg_write(BIST_CTRL_OFFSET, scan_word(BANK, SECTOR), "scan start");
    wait_scan(SCAN_TIMEOUT, scan, "third scan");
    cbr_tb.check_eq(scan.status, SCAN_OK, "third scan status");
    cbr_tb.check_eq(scan.psect, spare_psect(spare), "third scan reads the spare");
    cbr_tb.check_eq(scan.weak_sector, reference.weak_sector, "third scan weak as the model");
    cbr_tb.check_eq(scan.log_count, reference.log_count(), "third scan passes as the model");
    cbr_tb.wait_cycles(200);
    read_repair(seen, "REPAIR_STATUS");
    cbr_tb.check(!seen.busy, "no further repair");

    cbr_tb.finish();
  end

endmodule
