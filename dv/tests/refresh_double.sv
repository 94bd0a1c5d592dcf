// =============================================================================
// refresh_double.sv : double errors and repair candidates meet refreshes
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int DOUBLE_BANK = 1;
  localparam int DOUBLE_SECTOR = 122;
  localparam int BACK_SECTOR = 123;
  localparam int BACK_LINE = 300;
  localparam int PATCH_BANK = 0;
  localparam int PATCH_SECTOR = 120;
  localparam int OTHER_SECTOR = 121;
  localparam int PATCH_LINE = 33;
  localparam int DOUBLE_LINE = 77;
  localparam int OTHER_LINE = 205;
  localparam int PE_TIMEOUT = 400_000;

  // A line whose stored codeword has two flipped cells
  function automatic void preload_double(input int bank, input int sector, input int line);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.u_flash.read_ideal(bank, sector, line, cbr_tb.ref_model.nominal_ref);
    codeword[3] = ~codeword[3];
    codeword[9] = ~codeword[9];
    cbr_tb.u_flash.preload_line(bank, sector, line, codeword);
  endfunction

  // User program of one line that must end EXHAUSTED
  task automatic program_exhausted(input int bank, input int sector, input int line,
                                   input line_t data);
    logic [31:0]     status;
    longint unsigned start;
    cbr_tb.refresh_reg_write(PE_ADDR_OFFSET + 12'(bank) * PE_STRIDE, (32'(sector)
                             << PE_ADDR_SECT_LSB) | 32'(line), 1'b0, "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      cbr_tb.refresh_reg_write(PE_DATA_OFFSET + 12'(bank) * PE_STRIDE + 12'(PE_DATA_STEP * word),
                               data[32*word+:32], 1'b0, "PE_DATA");
    end
    cbr_tb.refresh_reg_write(PE_CTRL_OFFSET + 12'(bank) * PE_STRIDE, PE_CTRL_START_MASK, 1'b0,
                             "PE_CTRL program");
    start = cbr_tb.cycle;
    do begin
      cbr_tb.refresh_reg_read(PE_STATUS_OFFSET + 12'(bank) * PE_STRIDE, status, "PE_STATUS");
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < PE_TIMEOUT);
    cbr_tb.check_eq((status & PE_STATUS_STATUS_MASK) >> PE_STATUS_STATUS_LSB,
                    PE_STATUS_STATUS_EXHAUSTED, "program ends EXHAUSTED");
  endtask

  task automatic run_refresh(input int bank, input int sector,
                             input cbr_ref_pkg::refresh_faults_t faults, input line_t lines[LINES],
                             input int unsigned seed, output cbr_ref_pkg::refresh_predict_t expected,
                             input string tag);
    logic [31:0] status;
    int          first_slot;
    int          spare_erases[SPARES];
    expected   = cbr_tb.ref_model.refresh_predict(bank, sector, 1'b0, faults);
    first_slot = cbr_tb.ref_model.next_record_slot(bank);
    foreach (spare_erases[spare]) begin
      spare_erases[spare] = cbr_tb.refresh_erase_starts[bank][spare_psect(spare)];
    end
    cbr_tb.refresh_start(bank, sector);
    cbr_tb.refresh_run_with_reads(bank, sector, lines, status, tag, seed);
    cbr_tb.refresh_check_status(expected, tag);
    cbr_tb.refresh_check_irq(1'b0, expected.status != cbr_ref_pkg::REFRESH_DROPPED, tag);
    cbr_tb.refresh_model_commit(bank, expected);
    cbr_tb.refresh_check_last(bank, sector, 1'b0, expected, tag);
    cbr_tb.refresh_check_table(bank, expected.final_table, tag);
    cbr_tb.refresh_check_records(bank, first_slot, expected, tag);
    if (expected.status == cbr_ref_pkg::REFRESH_DROPPED) begin
      foreach (spare_erases[spare]) begin
        cbr_tb.check_eq(cbr_tb.refresh_erase_starts[bank][spare_psect(spare)], spare_erases[spare],
                        $sformatf("%s spare %0d not erased", tag, spare));
      end
    end
    cbr_tb.wait_bank_idle(bank);
  endtask

  initial begin
    cbr_ref_pkg::refresh_predict_t        expected;
    cbr_ref_pkg::refresh_faults_t         faults;
    logic                          [ 9:0] table_value  [SPARES];
    line_t                                double_lines [ LINES];
    line_t                                patch_lines  [ LINES];
    line_t                                other_lines  [ LINES];
    line_t                                back_lines   [ LINES];
    logic                          [CODE_W-1:0] cells;
    int                                   found;
    line_t                                patch_data;
    logic                          [CODE_W-1:0] target;
    int                                   stuck_bit;
    int                                   reads_before;

    cbr_tb.begin_test("refresh_double");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) patch_data[32*word+:32] = $urandom();
    cbr_tb.preload_sector_random(DOUBLE_BANK, DOUBLE_SECTOR, 32'hC000);
    cbr_tb.ci_erase_tail(DOUBLE_BANK, DOUBLE_SECTOR, 128);
    cbr_tb.preload_sector_random(DOUBLE_BANK, BACK_SECTOR, 32'hC300);
    cbr_tb.ci_erase_tail(DOUBLE_BANK, BACK_SECTOR, 320);
    cbr_tb.preload_sector_random(PATCH_BANK, PATCH_SECTOR, 32'hC100);
    cbr_tb.ci_erase_tail(PATCH_BANK, PATCH_SECTOR, 64);
    cbr_tb.preload_sector_random(PATCH_BANK, OTHER_SECTOR, 32'hC200);
    cbr_tb.ci_erase_tail(PATCH_BANK, OTHER_SECTOR, 256);
    preload_double(DOUBLE_BANK, DOUBLE_SECTOR, DOUBLE_LINE);
    preload_double(PATCH_BANK, OTHER_SECTOR, OTHER_LINE);

    // The patch line is blank and one of its target-0 cells cannot be programmed
    target    = cbr_tb.ref_model.encode(patch_data);
    stuck_bit = -1;
    for (int index = 0; index < CODE_W && stuck_bit < 0; index++) begin
      if (!target[index]) stuck_bit = index;
    end
    cbr_tb.u_flash.preload_line(PATCH_BANK, PATCH_SECTOR, PATCH_LINE, {CODE_W{1'b1}});
    cbr_tb.u_flash.stick_cell(PATCH_BANK, PATCH_SECTOR, PATCH_LINE, stuck_bit, 100.0);
    foreach (table_value[spare]) table_value[spare] = '0;
    cbr_tb.preload_record(0, 0, 1, table_value);
    cbr_tb.preload_record(1, 0, 1, table_value);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.refresh_snapshot(DOUBLE_BANK, DOUBLE_SECTOR, double_lines);
    cbr_tb.refresh_snapshot(PATCH_BANK, OTHER_SECTOR, other_lines);
    cbr_tb.check(cbr_tb.refresh_line_double(double_lines[DOUBLE_LINE]), "model: double error in the source line");
    cbr_tb.wait_banks_idle();

    // A double error in the copy back from spare 0, which passed its own
    // read-back: the drift lets that read pass and fires at the next one.
    // Host reads keep off the line, because they would be that next read.
    cbr_tb.refresh_snapshot(DOUBLE_BANK, BACK_SECTOR, back_lines);
    target = cbr_tb.ref_model.encode(back_lines[BACK_LINE]);
    cells  = '0;
    found  = 0;
    for (int index = 0; index < CODE_W && found < 2; index++) begin
      if (!target[index]) begin
        cells[index] = 1'b1;
        found++;
      end
    end
    cbr_tb.u_flash.set_drift(DOUBLE_BANK, spare_psect(0), BACK_LINE, cells, 100.0,
                             cbr_tb.ref_model.nominal_code(DOUBLE_BANK), 1);
    cbr_tb.refresh_check_candidate(DOUBLE_BANK, 1'b0, 0, 0, 0, "no candidate yet");
    faults             = cbr_tb.ref_model.no_faults();
    faults.back_double = BACK_LINE;
    cbr_tb.refresh_traffic_skip_line = BACK_LINE;
    run_refresh(DOUBLE_BANK, BACK_SECTOR, faults, back_lines, 32'hC4, expected,
                "double error in the copy back");
    cbr_tb.refresh_traffic_skip_line = -1;
    cbr_tb.check_eq(cbr_tb.u_flash.drift_fired[DOUBLE_BANK], 1, "drift seen by the copy back");
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_UNCORRECTABLE,
                    "model: double error in the copy back");
    cbr_tb.check_eq(expected.final_table[0], {cbr_ref_pkg::SPARE_HOME, 8'(BACK_SECTOR)},
                    "model: left on spare 0 in state 3");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(DOUBLE_BANK, BACK_SECTOR), spare_psect(0),
                    "model: sector on spare 0");
    cbr_tb.refresh_check_candidate(DOUBLE_BANK, 1'b1, BACK_SECTOR,
                                   PE_CAND_KIND_SCAN_UNCORRECTABLE, 0, "copy back");
    cbr_tb.disturb_check(DOUBLE_BANK, BACK_SECTOR, 0, 1'b0, "copy back main sector cleared");
    cbr_tb.refresh_snapshot(DOUBLE_BANK, BACK_SECTOR, back_lines);
    cbr_tb.check(cbr_tb.refresh_line_double(back_lines[BACK_LINE]), "model: drifted line is a double error");
    cbr_tb.refresh_check_sector(DOUBLE_BANK, BACK_SECTOR, back_lines, 1'b1, "copy back after");
    cbr_tb.refresh_reg_write(PE_CAND_OFFSET + 12'(DOUBLE_BANK) * PE_STRIDE, PE_CAND_VALID_MASK,
                             1'b0, "PE_CAND clear");

    // A double error in a source line, with no candidate in the bank
    cbr_tb.refresh_check_candidate(DOUBLE_BANK, 1'b0, 0, 0, 0, "candidate cleared");
    faults               = cbr_tb.ref_model.no_faults();
    faults.source_double = DOUBLE_LINE;
    run_refresh(DOUBLE_BANK, DOUBLE_SECTOR, faults, double_lines, 32'hC1, expected,
                "double error");
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_UNCORRECTABLE, "model: double error");
    cbr_tb.check(expected.candidate, "model: the sector becomes the candidate");
    cbr_tb.refresh_check_candidate(DOUBLE_BANK, 1'b1, DOUBLE_SECTOR,
                                   PE_CAND_KIND_SCAN_UNCORRECTABLE, 0, "double error");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(DOUBLE_BANK, DOUBLE_SECTOR), DOUBLE_SECTOR,
                    "model: mapping unchanged");
    cbr_tb.disturb_check_cleared(DOUBLE_BANK, DOUBLE_SECTOR, "double error source");
    cbr_tb.refresh_check_sector(DOUBLE_BANK, DOUBLE_SECTOR, double_lines, 1'b1,
                                "double error after");

    // A program of the patch line ends EXHAUSTED and leaves a PATCH candidate
    program_exhausted(PATCH_BANK, PATCH_SECTOR, PATCH_LINE, patch_data);
    cbr_tb.refresh_check_candidate(PATCH_BANK, 1'b1, PATCH_SECTOR, PE_CAND_KIND_PROGRAM,
                                   PATCH_LINE, "program");
    cbr_tb.refresh_snapshot(PATCH_BANK, PATCH_SECTOR, patch_lines);
    cbr_tb.wait_bank_idle(PATCH_BANK);
    cbr_tb.refresh_reg_write(IRQ_RAW_OFFSET, IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK,
                             1'b0, "IRQ_RAW clear");

    // A refresh of the candidate's sector is dropped and changes nothing
    reads_before = cbr_tb.refresh_strobes[PATCH_BANK][PATCH_SECTOR];
    faults                  = cbr_tb.ref_model.no_faults();
    faults.candidate_sector = PATCH_SECTOR;
    run_refresh(PATCH_BANK, PATCH_SECTOR, faults, patch_lines, 32'hC2, expected, "dropped");
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_DROPPED, "model: dropped");
    cbr_tb.refresh_check_candidate(PATCH_BANK, 1'b1, PATCH_SECTOR, PE_CAND_KIND_PROGRAM,
                                   PATCH_LINE, "after the dropped refresh");
    cbr_tb.check_eq(cbr_tb.refresh_erase_starts[PATCH_BANK][PATCH_SECTOR], 0,
                    "dropped: main sector not erased");
    cbr_tb.disturb_check(PATCH_BANK, PATCH_SECTOR, cbr_tb.refresh_strobes[PATCH_BANK][PATCH_SECTOR],
                         1'b0, "dropped: counter unchanged");
    cbr_tb.check(cbr_tb.refresh_strobes[PATCH_BANK][PATCH_SECTOR] > reads_before,
                 "dropped: host reads reached the sector");

    // A double error in a bank with a valid candidate of another sector
    faults                  = cbr_tb.ref_model.no_faults();
    faults.source_double    = OTHER_LINE;
    run_refresh(PATCH_BANK, OTHER_SECTOR, faults, other_lines, 32'hC3, expected,
                "double error beside a candidate");
    cbr_tb.check_eq(expected.status, cbr_ref_pkg::REFRESH_UNCORRECTABLE,
                    "model: double error beside a candidate");
    cbr_tb.refresh_check_candidate(PATCH_BANK, 1'b1, PATCH_SECTOR, PE_CAND_KIND_PROGRAM,
                                   PATCH_LINE, "candidate kept");
    cbr_tb.refresh_check_sector(PATCH_BANK, OTHER_SECTOR, other_lines, 1'b1,
                                "double error beside a candidate after");
    cbr_tb.finish();
  end

endmodule
