// =============================================================================
// scan_cycles.sv : cycles of a full single-read margin scan
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_scan_pkg::*;

  localparam int SCAN_TIMEOUT = 400_000;
  localparam real STEP_TOLERANCE = 1.0 / 16.0;
  localparam int CYCLE_LIMIT = 230_000;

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

  // ---------------------------------------------------------------------------
  // Widest search
  // ---------------------------------------------------------------------------
  // An erased sector with a few written lines whose programmed cells sit at
  // 129.5, at 200 and above, and at 250.5, so P1 and P16 part at the first
  // pass and each needs a search of its own. One erased cell at 127.4 does the
  // same on the erase side.
  function automatic void shape_widest(input int bank, input int psect);
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;
    int                cumulative;
    int                zeros;
    int                line;
    real               threshold;
    cumulative = 0;
    line       = 0;
    while (cumulative < 16) begin
      data     = ~(DATA_W'(1) << ((5 * line) % DATA_W));
      codeword = cbr_tb.ref_model.encode(data);
      zeros    = CODE_W - $countones(codeword);
      if (line == 0) threshold = 129.5;
      else if (cumulative + zeros < 16) threshold = 200.0 + real'(line);
      else threshold = 250.5;
      cbr_tb.u_flash.preload_line(bank, psect, line, codeword);
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        if (!codeword[bit_index]) begin
          cbr_tb.u_flash.force_threshold(bank, psect, line, bit_index, threshold);
        end
      end
      cumulative += zeros;
      line++;
    end
    cbr_tb.u_flash.force_threshold(bank, psect, 300, 40, 127.4);
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  localparam int TYPICAL_CANDIDATES = 8;

  initial begin
    scan_seen_t  seen;
    cbr_scan_ref expected;
    int          worst;
    int          sectors  [2];
    string       tags     [2];

    cbr_tb.begin_test("scan_cycles");

    // A weak-tail cell can put an edge at nominal and shorten the search, so
    // the typical sector is the first of several candidates with all four
    // edges inside the search.
    for (int candidate = 0; candidate < TYPICAL_CANDIDATES; candidate++) begin
      cbr_tb.preload_sector_random(0, 30 + 2 * candidate, 32'hC7C1 + candidate);
    end
    shape_widest(1, 31);
    sectors = '{-1, 31};
    tags    = '{"typical", "widest"};

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(cbr_tb.ref_model.rd_wait, 11, "RD_WAIT at its reset value");
    expected = new(cbr_tb.ref_model);

    for (int candidate = 0; candidate < TYPICAL_CANDIDATES; candidate++) begin
      bit inside_search;
      expected.predict(0, 30 + 2 * candidate, cbr_tb.ref_model.nominal_ref);
      inside_search = 1'b1;
      for (int index = 0; index < SCAN_EDGES; index++) begin
        if (!expected.edges[index].found || expected.edges[index].at_nominal) inside_search = 1'b0;
      end
      if (inside_search) begin
        sectors[0] = 30 + 2 * candidate;
        break;
      end
    end

    cbr_tb.check(sectors[0] >= 0, "a typical sector with every edge inside the search");
    if (sectors[0] < 0) sectors[0] = 30;

    worst = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      expected.predict(bank, sectors[bank], cbr_tb.ref_model.nominal_ref);
      cbr_tb.note($sformatf("%s: %s", tags[bank], expected.summary()));
      for (int index = 0; index < SCAN_EDGES; index++) begin
        cbr_tb.check(expected.edges[index].found && !expected.edges[index].at_nominal, $sformatf(
                     "%s %s found by the search", tags[bank], edge_name(index)));
      end
      cbr_tb.wait_banks_idle();
      run_scan(bank, sectors[bank], 1'b0, VOTE_1, seen);
      compare(tags[bank], seen, expected);
      cbr_tb.measure($sformatf("scan_cycles_%s", tags[bank]), seen.cycles);
      cbr_tb.measure($sformatf("scan_passes_%s", tags[bank]), expected.log_count() - 1);
      if (seen.cycles > worst) worst = seen.cycles;
    end

    cbr_tb.measure("scan_cycles", worst);
    cbr_tb.check(worst <= CYCLE_LIMIT, $sformatf(
                 "scan takes %0d cycles, limit %0d", worst, CYCLE_LIMIT));
    cbr_tb.finish();
  end

endmodule
