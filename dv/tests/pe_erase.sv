// =============================================================================
// pe_erase.sv : sector erase with verify, resume and pulse limit
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam real PROG_STEP = 24.0;
  localparam real ERASE_STEP = 40.0;
  localparam real WIDE_ERASE_STEP = 100.0;
  localparam int RESUME_LINE = 300;
  localparam int MAX_PASSES = 8;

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

  task automatic start_erase(input int bank, input int sector, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), 32'(sector) << 16, tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
              cbr_regs_pkg::PE_CTRL_START_MASK | cbr_regs_pkg::PE_CTRL_OP_MASK, tag);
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
  // Pulse prediction from the macro thresholds
  // ---------------------------------------------------------------------------
  // With zero step spread a pulse moves every cell down by the step, and the
  // floor of a cell is its own erased threshold, which the verify cut keeps
  // below the erase-verify code. A cell therefore needs the least n with
  // threshold - n * step below the code.
  function automatic int line_erase_pulses(input int bank, input int psect, input int line,
                                           input real step);
    real verify_code;
    real threshold;
    int  worst;
    int  pulses;
    verify_code = real'(cbr_tb.ref_model.nominal_ref - cbr_tb.ref_model.ev_offset);
    worst       = 0;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
      pulses    = 0;
      while (threshold - real'(pulses) * step >= verify_code && pulses <= 255) pulses++;
      if (pulses > worst) worst = pulses;
    end
    return worst;
  endfunction

  // Every erase pulses at least once.
  function automatic int sector_erase_pulses(input int bank, input int psect, input real step);
    int worst;
    worst = 1;
    for (int line = 0; line < LINES; line++) begin
      int pulses;
      pulses = line_erase_pulses(bank, psect, line, step);
      if (pulses > worst) worst = pulses;
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Verify reads of the watched sector, by erase pulse
  // ---------------------------------------------------------------------------
  int watch_psect = -1;
  int pulses_seen;
  bit erase_on;
  int reads_below[MAX_PASSES];
  int reads_total[MAX_PASSES];
  int first_line[MAX_PASSES];
  bit line_read[MAX_PASSES][LINES];
  int erase_psect_wrong;

  function automatic void clear_watch(input int psect);
    watch_psect       = psect;
    pulses_seen       = 0;
    erase_psect_wrong = 0;
    for (int pass = 0; pass < MAX_PASSES; pass++) begin
      reads_below[pass] = 0;
      reads_total[pass] = 0;
      first_line[pass]  = -1;
      for (int line = 0; line < LINES; line++) line_read[pass][line] = 1'b0;
    end
  endfunction

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    address = maddr_t'(cbr_tb.fm_addr[0]);
    if (cbr_tb.fm_erase_en[0] === 1'b1 && !erase_on && watch_psect >= 0) begin
      pulses_seen++;
      if (int'(address.psect) != watch_psect) erase_psect_wrong++;
    end
    erase_on = cbr_tb.fm_erase_en[0] === 1'b1;
    if (cbr_tb.fm_rd_strobe[0] === 1'b1 && int'(address.psect) == watch_psect
        && pulses_seen < MAX_PASSES) begin
      if (first_line[pulses_seen] < 0) first_line[pulses_seen] = int'(address.line);
      reads_total[pulses_seen]++;
      if (int'(address.line) < RESUME_LINE) reads_below[pulses_seen]++;
      line_read[pulses_seen][address.line] = 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [ 9:0] entries      [SPARES];
    logic [31:0] status;
    logic [31:0] word;
    logic        resp;
    int          expected;
    int          erase_before;
    int          cycles;
    int          missing;
    int          first_read;
    int          line_pulses;
    int          worst_other;

    cbr_tb.begin_test("pe_erase");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.u_flash.set_steps(PROG_STEP, 0.0, ERASE_STEP, 0.0);

    // Sectors 40 and 41 programmed, logical 60 mapped to spare 3
    cbr_tb.preload_sector_random(0, 40, 32'h4040);
    cbr_tb.preload_sector_random(0, 41, 32'h4141);
    cbr_tb.preload_sector_random(0, PSECT_SPARE_BASE + 3, 32'h6060);
    cbr_tb.u_flash.force_threshold(0, 41, RESUME_LINE, 17, 330.0);
    cbr_tb.u_flash.force_threshold(0, PSECT_SPARE_BASE + 3, 10, 40, 330.0);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[3] = {2'd1, 8'd60};
    cbr_tb.preload_record(0, 0, 1, entries);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    // Erase with verify
    expected = sector_erase_pulses(0, 40, ERASE_STEP);
    cbr_tb.note($sformatf("erase 0/40 expects %0d pulses", expected));
    cbr_tb.host_read_check(host_addr(0, 40, 7, 1), "fill entry 0", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(host_addr(0, 40, 8, 2), "fill entry 1", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(host_addr(0, 40, 7, 3), "hit before erase", 1'b1, 3'd2, cycles);
    clear_watch(40);
    erase_before = cbr_tb.u_flash.erase_pulses[0];
    start_erase(0, 40, "erase 0/40");
    wait_pe_done(0, 400_000, status, "erase 0/40");
    cbr_tb.check_eq(status_code(status), PE_OK, "erase 0/40 status");
    cbr_tb.check_eq(pulse_field(status), expected, "erase 0/40 PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[0] - erase_before, expected,
                    "erase 0/40 pulses at the macro");
    cbr_tb.check_eq(erase_psect_wrong, 0, "erase pulses on sector 40 only");
    cbr_tb.check(cbr_tb.ref_model.erase_verified(0, 40), "sector 40 below the erase-verify code");
    // The last pass resumes at the first line that failed before it and must
    // then read every line up to the end of the sector.
    missing = 0;
    first_read = LINES;
    for (int line = LINES - 1; line >= 0; line--) begin
      if (line_read[expected][line]) first_read = line;
    end
    for (int line = first_read; line < LINES; line++) begin
      if (!line_read[expected][line]) missing++;
    end
    cbr_tb.check(first_read < LINES, "final verify pass read some line");
    cbr_tb.check_eq(missing, 0, "final verify pass read every line from its resume line");

    // Line buffers dropped by the erase, every line erased at the host
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(host_addr(0, 40, 7, 3), "old entry 0 after erase", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], 32'hFFFF_FFFF, "old entry 0 reads erased");
    cbr_tb.host_read_check(host_addr(0, 40, 8, 2), "old entry 1 after erase", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], 32'hFFFF_FFFF, "old entry 1 reads erased");
    missing = 0;
    for (int line = 0; line < LINES; line++) begin
      cbr_tb.u_ahb.read(host_addr(0, 40, line, line % 4), 3'd2, word, resp, cycles);
      if (word !== 32'hFFFF_FFFF || resp !== 1'b0) missing++;
    end
    cbr_tb.check_eq(missing, 0, "every line of sector 40 reads erased");
    reg_read(cbr_regs_pkg::IRQ_RAW_OFFSET, status, "IRQ_RAW");
    cbr_tb.check(status[cbr_regs_pkg::IRQ_RAW_PE_DONE_LSB] === 1'b1, "PE_DONE raised");
    cbr_tb.check(status[cbr_regs_pkg::IRQ_RAW_PE_ERROR_LSB] === 1'b0, "no PE_ERROR");

    // Resume at the first failing line
    cbr_tb.u_flash.set_steps(PROG_STEP, 0.0, WIDE_ERASE_STEP, 0.0);
    worst_other = 0;
    for (int line = 0; line < LINES; line++) begin
      line_pulses = line_erase_pulses(0, 41, line, WIDE_ERASE_STEP);
      if (line != RESUME_LINE && line_pulses > worst_other) worst_other = line_pulses;
    end
    line_pulses = line_erase_pulses(0, 41, RESUME_LINE, WIDE_ERASE_STEP);
    cbr_tb.check(worst_other <= 1 && line_pulses == 3, $sformatf(
                 "setup: line %0d needs 3 pulses (%0d), the rest at most 1 (%0d)",
                 RESUME_LINE,
                 line_pulses,
                 worst_other
                 ));
    clear_watch(41);
    start_erase(0, 41, "erase 0/41");
    wait_pe_done(0, 400_000, status, "erase 0/41");
    cbr_tb.check_eq(status_code(status), PE_OK, "erase 0/41 status");
    cbr_tb.check_eq(pulse_field(status), 3, "erase 0/41 PULSES");
    cbr_tb.check_eq(pulses_seen, 3, "erase 0/41 pulses at the macro");
    missing = 0;
    for (int line = 0; line <= RESUME_LINE; line++) begin
      if (!line_read[1][line]) missing++;
    end
    cbr_tb.check_eq(missing, 0, "first verify pass read lines 0 to 300");
    for (int pass = 2; pass <= 3; pass++) begin
      cbr_tb.check_eq(reads_below[pass], 0, $sformatf(
                      "no verify read below line %0d after pulse %0d", RESUME_LINE, pass));
      cbr_tb.check_eq(first_line[pass], RESUME_LINE, $sformatf(
                      "verify after pulse %0d resumes at line %0d", pass, RESUME_LINE));
    end
    missing = 0;
    for (int line = RESUME_LINE; line < LINES; line++) begin
      if (!line_read[3][line]) missing++;
    end
    cbr_tb.check_eq(missing, 0, "last verify pass read lines 300 to 511");
    cbr_tb.note($sformatf(
                "verify reads per pass: %0d %0d %0d", reads_total[1], reads_total[2], reads_total[3]
                ));
    cbr_tb.check(cbr_tb.ref_model.erase_verified(0, 41), "sector 41 below the erase-verify code");

    // Pulse limit on a remapped sector
    reg_write(cbr_regs_pkg::CFG_ERASE_MAX_PULSES_OFFSET, 32'd2, "ERASE_MAX_PULSES 2");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(0, 60), PSECT_SPARE_BASE + 3,
                    "model maps sector 60 to spare 3");
    clear_watch(PSECT_SPARE_BASE + 3);
    reg_write(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), cbr_regs_pkg::PE_CAND_VALID_MASK,
              "PE_CAND clear");
    start_erase(0, 60, "erase 0/60");
    wait_pe_done(0, 400_000, status, "erase 0/60");
    cbr_tb.check_eq(status_code(status), PE_EXHAUSTED, "erase 0/60 EXHAUSTED");
    cbr_tb.check_eq(pulse_field(status), 2, "erase 0/60 PULSES");
    cbr_tb.check_eq(pulses_seen, 2, "erase 0/60 pulses at the macro");
    cbr_tb.check_eq(erase_psect_wrong, 0, "erase 0/60 pulses on spare 3");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), status, "PE_CAND");
    cbr_tb.check_eq(status, cbr_regs_pkg::PE_CAND_VALID_MASK | 32'd60, "candidate is logical 60");
    cbr_tb.check_eq(cbr_tb.fm_hv_req[0], 1'b0, "HV dropped after exhaustion");

    // A limit of zero ends at once
    reg_write(cbr_regs_pkg::CFG_ERASE_MAX_PULSES_OFFSET, 32'd0, "ERASE_MAX_PULSES 0");
    erase_before = cbr_tb.u_flash.erase_pulses[0];
    start_erase(0, 42, "erase 0/42");
    wait_pe_done(0, 20_000, status, "erase 0/42");
    cbr_tb.check_eq(status_code(status), PE_EXHAUSTED, "erase 0/42 EXHAUSTED");
    cbr_tb.check_eq(pulse_field(status), 0, "erase 0/42 PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[0], erase_before, "erase 0/42 no pulse");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), status, "PE_CAND");
    cbr_tb.check_eq(status, cbr_regs_pkg::PE_CAND_VALID_MASK | 32'd42, "candidate is logical 42");
    reg_write(cbr_regs_pkg::CFG_ERASE_MAX_PULSES_OFFSET, 32'(ERASE_MAX_PULSES_RESET),
              "ERASE_MAX_PULSES reset value");

    cbr_tb.finish();
  end

endmodule
