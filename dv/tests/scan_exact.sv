// =============================================================================
// scan_exact.sv : noise-free margin scans against the reference counts
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_scan_pkg::*;

  localparam int STATE_MAPPED = 1;
  localparam int SCAN_TIMEOUT = 400_000;
  localparam real STEP_TOLERANCE = 1.0 / 16.0;

  // ---------------------------------------------------------------------------
  // Scan registers
  // ---------------------------------------------------------------------------
  typedef struct {
    bit           done;
    scan_status_e status;
    bit           weak_sector;
    int           psect;
    int           log_count;
    int           nominal_fp;
    int           nominal_fe;
    bit           found[SCAN_EDGES];
    bit           at_nominal[SCAN_EDGES];
    int           position[SCAN_EDGES];
    int           margin[SCAN_EDGES];
    int           log_code[$];
    int           log_fp[$];
    int           log_fe[$];
    int           cycles;
  } scan_seen_t;

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic int signed_field(input logic [31:0] value, input logic [31:0] mask,
                                      input int lsb, input int width);
    int raw;
    raw = field(value, mask, lsb);
    return raw >= (1 << (width - 1)) ? raw - (1 << width) : raw;
  endfunction

  function automatic int vote_count(input vote_e votes);
    return votes == VOTE_5 ? 5 : votes == VOTE_3 ? 3 : 1;
  endfunction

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

  function automatic logic [31:0] ctrl_word(input int bank, input int sector, input bit phys,
                                            input vote_e votes);
    return cbr_regs_pkg::BIST_CTRL_START_MASK
         | (32'(bank) << cbr_regs_pkg::BIST_CTRL_BANK_LSB)
         | (32'(sector) << cbr_regs_pkg::BIST_CTRL_SECT_LSB)
         | (32'(phys) << cbr_regs_pkg::BIST_CTRL_PHYS_LSB)
         | (32'(votes) << cbr_regs_pkg::BIST_CTRL_VOTES_LSB);
  endfunction

  task automatic set_limits(input int limit_program, input int limit_erase);
    reg_write(cbr_regs_pkg::BIST_LIMIT_OFFSET,
              ((32'(limit_program) << cbr_regs_pkg::BIST_LIMIT_PROGRAM_LSB)
               & cbr_regs_pkg::BIST_LIMIT_PROGRAM_MASK)
              | ((32'(limit_erase) << cbr_regs_pkg::BIST_LIMIT_ERASE_LSB)
                 & cbr_regs_pkg::BIST_LIMIT_ERASE_MASK),
              "BIST_LIMIT");
  endtask

  // Starts a scan with SCAN_DONE the only enabled interrupt and waits for
  // irq. The cycle count runs from the setup phase of the start write.
  task automatic run_scan(input int bank, input int sector, input bit phys, input vote_e votes,
                          output scan_seen_t seen);
    longint unsigned start;
    logic            slverr;
    reg_write(cbr_regs_pkg::IRQ_EN_OFFSET, cbr_regs_pkg::IRQ_EN_SCAN_DONE_MASK, "IRQ_EN");
    reg_write(cbr_regs_pkg::IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    cbr_tb.wait_cycles(2);
    cbr_tb.check(cbr_tb.irq === 1'b0, "irq low before the scan starts");
    start = cbr_tb.cycle;
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(bank, sector, phys, votes), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b0, $sformatf("scan start %0d/%0d accepted", bank, sector));
    seen.done = 1'b0;
    while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT * vote_count(
        votes
    )) begin
      @(posedge cbr_tb.clk);
    end
    seen.cycles = int'(cbr_tb.cycle - start);
    cbr_tb.to_low_phase();
    cbr_tb.check(
        cbr_tb.irq === 1'b1, $sformatf(
        "scan %0d/%0d ended within %0d cycles", bank, sector, SCAN_TIMEOUT * vote_count(votes)));
    if (cbr_tb.irq !== 1'b1) return;
    read_scan(seen);
  endtask

  task automatic read_scan(inout scan_seen_t seen);
    logic [31:0] value;
    logic [31:0] code_word;
    logic [31:0] erase_word;
    reg_read(cbr_regs_pkg::BIST_STATUS_OFFSET, value, "BIST_STATUS");
    seen.done = value[cbr_regs_pkg::BIST_STATUS_DONE_LSB];
    seen.status = scan_status_e'(
        field(value, cbr_regs_pkg::BIST_STATUS_STATUS_MASK, cbr_regs_pkg::BIST_STATUS_STATUS_LSB));
    seen.weak_sector = value[cbr_regs_pkg::BIST_STATUS_WEAK_LSB];
    seen.log_count = field(value, cbr_regs_pkg::BIST_STATUS_LOG_COUNT_MASK,
                           cbr_regs_pkg::BIST_STATUS_LOG_COUNT_LSB);
    seen.psect =
        field(value, cbr_regs_pkg::BIST_STATUS_PSECT_MASK, cbr_regs_pkg::BIST_STATUS_PSECT_LSB);
    cbr_tb.check_eq(value[cbr_regs_pkg::BIST_STATUS_BUSY_LSB], 1'b0, "BIST_STATUS busy after done");
    reg_read(cbr_regs_pkg::BIST_NOMINAL_FP_OFFSET, value, "BIST_NOMINAL_FP");
    seen.nominal_fp = field(value, cbr_regs_pkg::BIST_NOMINAL_FP_COUNT_MASK,
                            cbr_regs_pkg::BIST_NOMINAL_FP_COUNT_LSB);
    reg_read(cbr_regs_pkg::BIST_NOMINAL_FE_OFFSET, value, "BIST_NOMINAL_FE");
    seen.nominal_fe = field(value, cbr_regs_pkg::BIST_NOMINAL_FE_COUNT_MASK,
                            cbr_regs_pkg::BIST_NOMINAL_FE_COUNT_LSB);
    for (int index = 0; index < SCAN_EDGES; index++) begin
      reg_read(cbr_regs_pkg::BIST_EDGE_OFFSET + 12'(cbr_regs_pkg::BIST_EDGE_STEP * index), value,
               "BIST_EDGE");
      seen.position[index] =
          field(value, cbr_regs_pkg::BIST_EDGE_POSITION_MASK, cbr_regs_pkg::BIST_EDGE_POSITION_LSB);
      seen.margin[index] = signed_field(value, cbr_regs_pkg::BIST_EDGE_MARGIN_MASK,
                                        cbr_regs_pkg::BIST_EDGE_MARGIN_LSB, MARGIN_W);
      seen.found[index] = value[cbr_regs_pkg::BIST_EDGE_FOUND_LSB];
      seen.at_nominal[index] = value[cbr_regs_pkg::BIST_EDGE_AT_NOMINAL_LSB];
    end
    seen.log_code.delete();
    seen.log_fp.delete();
    seen.log_fe.delete();
    for (int index = 0; index < seen.log_count && index < SCAN_LOG; index++) begin
      reg_read(cbr_regs_pkg::BIST_LOG_P_OFFSET + 12'(cbr_regs_pkg::BIST_LOG_P_STEP * index),
               code_word, "BIST_LOG_P");
      reg_read(cbr_regs_pkg::BIST_LOG_E_OFFSET + 12'(cbr_regs_pkg::BIST_LOG_E_STEP * index),
               erase_word, "BIST_LOG_E");
      seen.log_code.push_back(
          field(code_word, cbr_regs_pkg::BIST_LOG_P_CODE_MASK, cbr_regs_pkg::BIST_LOG_P_CODE_LSB));
      seen.log_fp.push_back(
          field(code_word, cbr_regs_pkg::BIST_LOG_P_FAIL_MASK, cbr_regs_pkg::BIST_LOG_P_FAIL_LSB));
      seen.log_fe.push_back(
          field(erase_word, cbr_regs_pkg::BIST_LOG_E_FAIL_MASK, cbr_regs_pkg::BIST_LOG_E_FAIL_LSB));
    end
    if (seen.log_count < SCAN_LOG) begin
      reg_read(
          cbr_regs_pkg::BIST_LOG_P_OFFSET + 12'(cbr_regs_pkg::BIST_LOG_P_STEP * seen.log_count),
          code_word, "BIST_LOG_P past the count");
      cbr_tb.check_eq(code_word, 32'd0, "log entry past the count reads 0");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Comparison with the reference
  // ---------------------------------------------------------------------------
  function automatic void compare(input string tag, input scan_seen_t seen,
                                  input cbr_scan_ref expected);
    scan_log_entry_t entry;
    real             reported;
    cbr_tb.check_eq(seen.done, 1'b1, {tag, " done"});
    cbr_tb.check_eq(seen.status, SCAN_OK, {tag, " status"});
    cbr_tb.check_eq(seen.psect, expected.psect, {tag, " scanned physical sector"});
    cbr_tb.check_eq(seen.log_count, expected.log_count(), {tag, " log count"});
    for (int index = 0; index < seen.log_code.size() && index < expected.log_count(); index++) begin
      entry = expected.log_entry(index);
      cbr_tb.check_eq(seen.log_code[index], entry.code, $sformatf("%s log %0d code", tag, index));
      cbr_tb.check_eq(seen.log_fp[index], entry.fail_program, $sformatf(
                      "%s log %0d F_P at %0d", tag, index, entry.code));
      cbr_tb.check_eq(seen.log_fe[index], entry.fail_erase, $sformatf(
                      "%s log %0d F_E at %0d", tag, index, entry.code));
    end
    cbr_tb.check_eq(seen.nominal_fp, expected.fail_program[expected.nominal], {tag, " F_P nominal"
                    });
    cbr_tb.check_eq(seen.nominal_fe, expected.fail_erase[expected.nominal], {tag, " F_E nominal"});
    for (int index = 0; index < SCAN_EDGES; index++) begin
      scan_edge_t edge_ref;
      string      name;
      edge_ref = expected.edges[index];
      name     = $sformatf("%s %s", tag, edge_name(index));
      cbr_tb.check_eq(seen.found[index], edge_ref.found, {name, " found"});
      cbr_tb.check_eq(seen.at_nominal[index], edge_ref.at_nominal, {name, " at nominal"});
      if (!edge_ref.found || !seen.found[index]) continue;
      cbr_tb.check_eq(seen.position[index], edge_ref.position, {name, " position"});
      cbr_tb.check_eq(MARGIN_W'(seen.margin[index]), MARGIN_W'(edge_ref.margin), {name, " margin"});
      if (edge_ref.at_nominal) continue;
      reported = real'(seen.position[index]) / 16.0;
      cbr_tb.check(
          reported - edge_ref.exact <= STEP_TOLERANCE &&
                   edge_ref.exact - reported <= STEP_TOLERANCE,
          $sformatf("%s %0.4f within 1/16 of %0.6f", name, reported, edge_ref.exact));
    end
    cbr_tb.check_eq(seen.weak_sector, expected.weak_sector, {tag, " weak"});
  endfunction

  // The profile of the model's thresholds and whole-line reads must agree at
  // every code the search visits.
  function automatic void cross_check_counts(input string tag, input cbr_scan_ref expected);
    int program_count;
    int erase_count;
    foreach (expected.visited[index]) begin
      expected.count_by_reads(expected.visited[index], program_count, erase_count);
      cbr_tb.check(
          program_count == expected.fail_program[expected.visited[index]] &&
                   erase_count == expected.fail_erase[expected.visited[index]],
          $sformatf("%s reference counts agree at code %0d", tag, expected.visited[index]));
    end
  endfunction

  function automatic void dump(input int file, input string tag, input int nominal,
                               input scan_seen_t seen);
    $fdisplay(file, "SCAN %s %0d", tag, nominal);
    foreach (seen.log_code[index]) begin
      $fdisplay(file, "LOG %0d %0d %0d", seen.log_code[index], seen.log_fp[index],
                seen.log_fe[index]);
    end
    for (int index = 0; index < SCAN_EDGES; index++) begin
      $fdisplay(file, "EDGE %s %0d %0d %0d", edge_name(index), seen.found[index],
                seen.at_nominal[index], seen.position[index]);
    end
    $fdisplay(file, "END");
  endfunction

  // ---------------------------------------------------------------------------
  // Sector shaping
  // ---------------------------------------------------------------------------
  // Moves one cell of each listed line to a threshold on its own side of the
  // nominal code, so the golden pass still reads every line clean.
  function automatic void shape_cells(input int bank, input int psect, input int first_line,
                                      input bit programmed, input real thresholds[$]);
    int  line;
    int  bit_index;
    real threshold;
    line = first_line;
    foreach (thresholds[index]) begin
      bit_index = -1;
      for (
          int candidate = (7 * index) % CODE_W; bit_index < 0; candidate = (candidate + 1) % CODE_W
      ) begin
        threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, candidate);
        if ((threshold > real'(cbr_tb.ref_model.nominal_ref)) == programmed) bit_index = candidate;
      end
      cbr_tb.u_flash.force_threshold(bank, psect, line, bit_index, thresholds[index]);
      line++;
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  typedef struct {
    int    bank;
    int    sector;
    bit    phys;
    int    limit_program;
    int    limit_erase;
    vote_e votes;
    string tag;
  } scan_case_t;

  initial begin
    logic        [9:0] table0        [SPARES];
    logic        [9:0] table1        [SPARES];
    scan_case_t        cases         [     $];
    scan_seen_t        seen;
    cbr_scan_ref       expected;
    string             dump_path;
    int                file;
    int                psect;
    real               shaped_program[     $];
    real               shaped_erase  [     $];

    cbr_tb.begin_test("scan_exact");
    if (!$value$plusargs("scan_dump=%s", dump_path)) begin
      dump_path = $sformatf("scan_exact_%0d.scan", cbr_tb.seed);
    end

    // spares: bank 0 logical 5 in spare 0, bank 1 logical 17 in spare 2
    foreach (table0[spare]) begin
      table0[spare] = '0;
      table1[spare] = '0;
    end
    table0[0] = {2'(STATE_MAPPED), 8'd5};
    table1[2] = {2'(STATE_MAPPED), 8'd17};
    cbr_tb.preload_record(0, 0, 1, table0);
    cbr_tb.preload_record(1, 0, 1, table1);

    cases.push_back('{0, 3, 0, 128, 128, VOTE_1, "b0_l3"});
    cases.push_back('{0, 5, 0, 128, 128, VOTE_1, "b0_l5_spare0"});
    cases.push_back('{0, 100, 0, 40, 300, VOTE_1, "b0_l100_limits"});
    cases.push_back('{0, 7, 0, 128, 128, VOTE_1, "b0_l7_shaped"});
    cases.push_back('{1, 17, 0, 128, 128, VOTE_1, "b1_l17_spare2"});
    cases.push_back('{1, 40, 0, 128, 128, VOTE_1, "b1_l40"});
    cases.push_back('{1, 9, 0, 128, 128, VOTE_1, "b1_l9_shaped"});
    cases.push_back('{1, 200, 0, -16, -16, VOTE_1, "b1_l200_negative_limits"});
    cases.push_back('{1, 261, 1, 128, 128, VOTE_1, "b1_p261_physical"});
    cases.push_back('{0, 8, 0, 128, 128, VOTE_1, "b0_l8_erased"});
    cases.push_back('{1, 40, 0, 128, 128, VOTE_3, "b1_l40_votes3"});

    cbr_tb.preload_sector_random(0, 3, 32'h5C01);
    cbr_tb.preload_sector_random(0, 256, 32'h5C02);
    cbr_tb.preload_sector_random(0, 5, 32'h5C03);
    cbr_tb.preload_sector_random(0, 100, 32'h5C04);
    cbr_tb.preload_sector_random(0, 7, 32'h5C05);
    cbr_tb.preload_sector_random(1, 258, 32'h5C06);
    cbr_tb.preload_sector_random(1, 40, 32'h5C07);
    cbr_tb.preload_sector_random(1, 9, 32'h5C08);
    cbr_tb.preload_sector_random(1, 200, 32'h5C09);
    cbr_tb.preload_sector_random(1, 261, 32'h5C0A);

    // bank 0 sector 7: fractional edges from a few programmed and erased cells
    shaped_program = '{
        130.25,
        130.75,
        131.5,
        131.5,
        133.0,
        134.2,
        134.9,
        135.5,
        135.5,
        135.5,
        136.1,
        136.1,
        137.3,
        137.8,
        138.0,
        138.4,
        138.4,
        138.9,
        139.6
    };
    shaped_erase = '{
        124.6,
        123.2,
        123.2,
        121.0,
        120.5,
        119.9,
        119.9,
        119.9,
        118.1,
        117.3,
        117.0,
        116.6,
        116.2,
        115.9,
        115.5,
        115.5,
        115.1
    };
    shape_cells(0, 7, 0, 1'b1, shaped_program);
    shape_cells(0, 7, 100, 1'b0, shaped_erase);

    // bank 1 sector 9: three programmed cells below nominal put P1 at nominal
    shaped_program = '{125.0, 120.0, 127.9, 140.2};
    shaped_erase   = '{129.0, 150.0};
    shape_cells(1, 9, 0, 1'b1, shaped_program);
    shape_cells(1, 9, 200, 1'b0, shaped_erase);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(0, 5), 256, "model maps bank 0 sector 5");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(1, 17), 258, "model maps bank 1 sector 17");
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");

    file = $fopen(dump_path, "w");
    cbr_tb.check(file != 0, {"open scan dump ", dump_path});
    expected = new(cbr_tb.ref_model);

    foreach (cases[index]) begin
      psect = cases[index].phys ? cases[index].sector :
          cbr_tb.ref_model.phys_sector(cases[index].bank, cases[index].sector);
      expected.predict(cases[index].bank, psect, cbr_tb.ref_model.nominal_ref,
                       cases[index].limit_program, cases[index].limit_erase);
      cbr_tb.note($sformatf("%s: %s", cases[index].tag, expected.summary()));
      cbr_tb.check(!expected.uncorrectable, {cases[index].tag, " golden pass correctable"});
      cross_check_counts(cases[index].tag, expected);
      set_limits(cases[index].limit_program, cases[index].limit_erase);
      run_scan(cases[index].bank, cases[index].sector, cases[index].phys, cases[index].votes, seen);
      compare(cases[index].tag, seen, expected);
      if (file != 0) dump(file, cases[index].tag, expected.nominal, seen);
      cbr_tb.measure($sformatf("scan_exact_%s_cycles", cases[index].tag), seen.cycles);
    end
    if (file != 0) $fclose(file);

    // host data after every scan
    cbr_tb.wait_banks_idle();
    begin
      int cycles;
      cbr_tb.host_read_check({10'd0, 1'b0, 8'd5, 9'd12, 2'd1, 2'b00}, "after scans", 1'b0, 3'd2,
                             cycles);
      cbr_tb.host_read_check({10'd0, 1'b1, 8'd17, 9'd300, 2'd3, 2'b00}, "after scans", 1'b0, 3'd2,
                             cycles);
    end

    cbr_tb.finish();
  end

endmodule
