// =============================================================================
// repair_erase_suspend.sv : erase suspend during a scan with colliding commands
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int ERASE_SECTOR = 140;
  localparam int SCAN_SECTOR = 141;
  localparam int READ_SECTOR = 142;
  localparam int SCAN_TIMEOUT = 1_500_000;
  localparam int PE_TIMEOUT = 1_500_000;

  bit stop_reader;
  int reader_reads;
  int reader_errors;

  // ---------------------------------------------------------------------------
  // Macro activity by physical sector
  // ---------------------------------------------------------------------------
  int erase_starts  [NUM_BANKS] [PSECT_LAST+1];
  int prog_starts   [NUM_BANKS] [PSECT_LAST+1];
  int strobes       [NUM_BANKS] [PSECT_LAST+1];
  bit prog_on       [NUM_BANKS];
  bit erase_on      [NUM_BANKS];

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

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Program and erase commands
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [31:0] pe_start_word(input bit erase);
    return PE_CTRL_START_MASK | (erase ? PE_CTRL_OP_MASK : 32'd0);
  endfunction

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, bank), status, tag);
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < timeout);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int pe_code(input logic [31:0] status);
    return field(status, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB);
  endfunction

  // ---------------------------------------------------------------------------
  // Spare table, CAM and sector data
  // ---------------------------------------------------------------------------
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
  // Host reader of a third sector of the bank
  // ---------------------------------------------------------------------------
  task automatic reader();
    cbr_ref_pkg::host_result_t        predicted;
    logic                      [31:0] addr;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    while (!stop_reader) begin
      addr      = host_addr(BANK, READ_SECTOR, $urandom_range(LINES - 1), $urandom_range(3));
      predicted = cbr_tb.ref_model.host_read(addr);
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      reader_reads++;
      if (resp !== predicted.resp || data !== predicted.data) begin
        reader_errors++;
        cbr_tb.note($sformatf(
                    "host read @%h: resp %b data %h, model resp %b data %h",
                    addr,
                    resp,
                    data,
                    predicted.resp,
                    predicted.data
                    ));
      end
      cbr_tb.wait_cycles($urandom_range(400));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  // The scan stands in for a patrol scan, which is a later unit, and so does
  // the JTAG side of the command collision, which needs the test access port.
  initial begin
    line_t                                erased       [LINES];
    logic                          [31:0] value;
    logic                          [31:0] status;
    logic                          [31:0] log_word;
    cbr_ref_scan_pkg::cbr_scan_ref        reference;
    scan_log_entry_t                      entry;
    scan_seen_t                           scan;
    int                                   erase_before;
    int                                   pulses;

    cbr_tb.begin_test("repair_erase_suspend");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int line = 0; line < LINES; line++) erased[line] = '1;
    cbr_tb.preload_sector_random(BANK, ERASE_SECTOR, 32'h8C01);
    cbr_tb.preload_sector_random(BANK, SCAN_SECTOR, 32'h8D01);
    cbr_tb.preload_sector_random(BANK, READ_SECTOR, 32'h8E01);
    reference = new(cbr_tb.ref_model);
    reference.predict(BANK, SCAN_SECTOR, cbr_tb.ref_model.nominal_ref);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // Scan, erase and host reads in one bank
    stop_reader  = 1'b0;
    erase_before = erase_starts[BANK][ERASE_SECTOR];
    fork
      reader();
      begin
        reg_write(BIST_CTRL_OFFSET, scan_word(BANK, SCAN_SECTOR), "scan start");
        cbr_tb.wait_cycles(5000);
        reg_write(pe_reg(PE_ADDR_OFFSET, BANK), 32'(ERASE_SECTOR) << PE_ADDR_SECT_LSB, "PE_ADDR");
        reg_write(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b1), "erase start");

        // Colliding starts while both run
        reg_refused(BIST_CTRL_OFFSET, scan_word(1 - BANK, SCAN_SECTOR), "second scan start");
        reg_refused(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b1), "second erase start");
        reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS");
        cbr_tb.check_eq(value[BIST_STATUS_BUSY_LSB], 1'b1, "scan still running");

        wait_pe_done(BANK, PE_TIMEOUT, status, "erase");
        cbr_tb.check_eq(pe_code(status), PE_OK, "erase status");
        pulses = field(status, PE_STATUS_PULSES_MASK, PE_STATUS_PULSES_LSB);
        wait_scan(SCAN_TIMEOUT, scan, "scan");
        stop_reader = 1'b1;
      end
    join
    cbr_tb.note($sformatf(
                "%0d host reads, %0d erase pulses, %0d pulse starts",
                reader_reads,
                pulses,
                erase_starts[BANK][ERASE_SECTOR] - erase_before
                ));
    cbr_tb.check_eq(reader_errors, 0, "host reads during the erase and the scan");
    cbr_tb.check(erase_starts[BANK][ERASE_SECTOR] - erase_before > pulses,
                 "erase pulse suspended and resumed");

    // Scan results against the thresholds
    cbr_tb.check_eq(scan.status, SCAN_OK, "scan status");
    cbr_tb.check_eq(scan.psect, SCAN_SECTOR, "scan sector");
    cbr_tb.check_eq(scan.weak_sector, reference.weak_sector, "scan weak as the model");
    cbr_tb.check_eq(scan.log_count, reference.log_count(), "scan passes as the model");
    for (int index = 0; index < scan.log_count && index < reference.log_count(); index++) begin
      entry = reference.log_entry(index);
      reg_read(BIST_LOG_P_OFFSET + 12'(BIST_LOG_P_STEP * index), log_word, "BIST_LOG_P");
      cbr_tb.check_eq(field(log_word, BIST_LOG_P_CODE_MASK, BIST_LOG_P_CODE_LSB), entry.code,
                      $sformatf("log %0d code", index));
      cbr_tb.check_eq(field(log_word, BIST_LOG_P_FAIL_MASK, BIST_LOG_P_FAIL_LSB),
                      entry.fail_program, $sformatf("log %0d program fails", index));
      reg_read(BIST_LOG_E_OFFSET + 12'(BIST_LOG_E_STEP * index), log_word, "BIST_LOG_E");
      cbr_tb.check_eq(field(log_word, BIST_LOG_E_FAIL_MASK, BIST_LOG_E_FAIL_LSB), entry.fail_erase,
                      $sformatf("log %0d erase fails", index));
    end

    // Erased sector and the read sector
    cbr_tb.wait_banks_idle();
    check_sector(BANK, ERASE_SECTOR, erased, "erased sector");

    cbr_tb.finish();
  end

endmodule
