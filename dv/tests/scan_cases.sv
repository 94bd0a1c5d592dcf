// =============================================================================
// scan_cases.sv : margin scan special cases, aborts and refusals
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_scan_pkg::*;

  localparam int SCAN_TIMEOUT = 400_000;
  localparam real STEP_TOLERANCE = 1.0 / 16.0;
  localparam int ABORT_AFTER = 30_000;
  localparam realtime SLOW_SETTLE = 5us;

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
  // Other commands
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic void flip_cell(input int bank, input int psect, input int line,
                                    input int bit_index);
    real threshold;
    threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
    cbr_tb.u_flash.force_threshold(bank, psect, line, bit_index,
                                   threshold < real'(cbr_tb.ref_model.nominal_ref) ? 170.0 : 90.0);
  endfunction

  task automatic start_program(input int bank, input int sector, input int line,
                               input logic [DATA_W-1:0] data, input string tag);
    logic [11:0] base;
    base = 12'(bank) * cbr_regs_pkg::PE_STRIDE;
    reg_write(cbr_regs_pkg::PE_ADDR_OFFSET + base, (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(cbr_regs_pkg::PE_DATA_OFFSET + base + 12'(4 * word), data[32*word+:32], tag);
    end
    reg_write(cbr_regs_pkg::PE_CTRL_OFFSET + base, cbr_regs_pkg::PE_CTRL_START_MASK, tag);
  endtask

  task automatic wait_program(input int bank, input string tag);
    logic [31:0] status;
    int          polls;
    polls = 0;
    do begin
      reg_read(cbr_regs_pkg::PE_STATUS_OFFSET + 12'(bank) * cbr_regs_pkg::PE_STRIDE, status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
      polls++;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && polls < 5000);
    cbr_tb.check_eq(field(
                    status, cbr_regs_pkg::PE_STATUS_STATUS_MASK, cbr_regs_pkg::PE_STATUS_STATUS_LSB
                    ), PE_OK, {tag, " status OK"});
  endtask

  // Rewrites the present spare table of a bank as a new record, which swaps
  // the CAM of that bank without changing its mapping.
  task automatic rewrite_record(input int bank, input string tag);
    logic [11:0] base;
    logic [31:0] value;
    int          polls;
    base = 12'(bank) * cbr_regs_pkg::REC_STRIDE;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_write(cbr_regs_pkg::REC_TABLE_OFFSET + base + 12'(4 * spare),
                32'(cbr_tb.ref_model.spare_table[bank][spare]), {tag, " REC_TABLE"});
    end
    reg_write(cbr_regs_pkg::REC_CTRL_OFFSET + base, cbr_regs_pkg::REC_CTRL_START_MASK, tag);
    polls = 0;
    do begin
      reg_read(cbr_regs_pkg::REC_STATUS_OFFSET + base, value, tag);
      if (value[cbr_regs_pkg::REC_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
      polls++;
    end while (value[cbr_regs_pkg::REC_STATUS_DONE_LSB] !== 1'b1 && polls < 5000);
    cbr_tb.check_eq(value[cbr_regs_pkg::REC_STATUS_COMMITTED_LSB], 1'b1, {tag, " committed"});
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
  endtask

  task automatic check_irq(input bit expect_done, input bit expect_weak, input string tag);
    logic [31:0] value;
    reg_read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, "IRQ_RAW");
    cbr_tb.check_eq(value[cbr_regs_pkg::IRQ_RAW_SCAN_DONE_LSB], expect_done, {tag, " SCAN_DONE"});
    cbr_tb.check_eq(value[cbr_regs_pkg::IRQ_RAW_WEAK_SECTOR_LSB], expect_weak, {tag, " WEAK_SECTOR"
                    });
  endtask

  task automatic check_candidate(input int bank, input bit valid, input int sector,
                                 input string tag);
    logic [31:0] value;
    reg_read(cbr_regs_pkg::PE_CAND_OFFSET + 12'(bank) * cbr_regs_pkg::PE_STRIDE, value, tag);
    cbr_tb.check_eq(value[cbr_regs_pkg::PE_CAND_VALID_LSB], valid, {tag, " PE_CAND valid"});
    if (valid) begin
      cbr_tb.check_eq(field(value, cbr_regs_pkg::PE_CAND_LSECT_MASK, cbr_regs_pkg::PE_CAND_LSECT_LSB
                      ), sector, {tag, " PE_CAND sector"});
    end
  endtask

  // Starts a scan and returns once the start is taken, for cases that act
  // while it runs.
  task automatic start_scan(input int bank, input int sector, input vote_e votes,
                            output longint unsigned start);
    logic slverr;
    reg_write(cbr_regs_pkg::IRQ_EN_OFFSET, cbr_regs_pkg::IRQ_EN_SCAN_DONE_MASK, "IRQ_EN");
    reg_write(cbr_regs_pkg::IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    cbr_tb.wait_cycles(2);
    cbr_tb.check(cbr_tb.irq === 1'b0, "irq low before the scan starts");
    start = cbr_tb.cycle;
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(bank, sector, 1'b0, votes), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b0, $sformatf("scan start %0d/%0d accepted", bank, sector));
  endtask

  task automatic finish_scan(input longint unsigned start, output scan_seen_t seen);
    seen.done = 1'b0;
    while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < 3 * SCAN_TIMEOUT) @(posedge cbr_tb.clk);
    seen.cycles = int'(cbr_tb.cycle - start);
    cbr_tb.to_low_phase();
    cbr_tb.check(cbr_tb.irq === 1'b1, "scan ended");
    if (cbr_tb.irq === 1'b1) read_scan(seen);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    scan_seen_t                   seen;
    cbr_scan_ref                  expected;
    logic                         slverr;
    logic            [      31:0] value;
    longint unsigned              start;
    longint unsigned              abort_cycle;
    int                           abort_cycles;
    real                          shaped_program[$];
    real                          shaped_erase  [$];
    logic            [DATA_W-1:0] data;
    bit                           scan_over;
    int                           host_reads;

    cbr_tb.begin_test("scan_cases");

    // P1 and E1 at nominal from cells moved across the nominal code
    cbr_tb.preload_sector_random(0, 21, 32'h5CA1);
    shaped_program = '{125.0, 120.0, 127.9, 140.2};
    shaped_erase   = '{129.0, 150.0};
    shape_cells(0, 21, 0, 1'b1, shaped_program);
    shape_cells(0, 21, 200, 1'b0, shaped_erase);

    // Erased sector 22 of bank 0 has no program edge. Sector 23 of bank 1
    // holds zeros with its check-bit ones below code 0, so it has no erase edge.
    for (int line = 0; line < LINES; line++) begin
      logic [CODE_W-1:0] codeword;
      codeword = cbr_tb.ref_model.encode('0);
      cbr_tb.u_flash.preload_line(1, 23, line, codeword);
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        if (codeword[bit_index]) cbr_tb.u_flash.force_threshold(1, 23, line, bit_index, -4.0);
      end
    end

    // uncorrectable golden lines
    cbr_tb.preload_sector_random(0, 24, 32'h5CA2);
    flip_cell(0, 24, 77, 3);
    flip_cell(0, 24, 77, 90);
    cbr_tb.preload_sector_random(1, 262, 32'h5CA3);
    flip_cell(1, 262, 500, 130);
    flip_cell(1, 262, 500, 0);

    // sector 25 keeps its last line erased for the program abort
    for (int line = 0; line < LINES - 1; line++) begin
      for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom();
      cbr_tb.u_flash.preload_line(0, 25, line, cbr_tb.ref_model.encode(data));
    end
    cbr_tb.preload_sector_random(0, 27, 32'h5CA4);
    cbr_tb.preload_sector_random(1, 28, 32'h5CA5);
    cbr_tb.preload_sector_random(1, 29, 32'h5CA6);
    cbr_tb.preload_sector_random(0, 31, 32'h5CA7);

    // Refused while the bank loads its records
    cbr_tb.reset_dut();
    cbr_tb.check(cbr_tb.bank_ready[0] === 1'b0, "bank 0 still loading its records");
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(0, 21, 1'b0, VOTE_1), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "scan of a bank that is not ready refused");
    cbr_tb.wait_bank_ready();
    reg_read(cbr_regs_pkg::BIST_STATUS_OFFSET, value, "BIST_STATUS");
    cbr_tb.check_eq(value[cbr_regs_pkg::BIST_STATUS_BUSY_LSB], 1'b0, "refused scan did not start");

    // Physical scan refused outside test mode
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(1, 262, 1'b1, VOTE_1), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "physical scan outside test mode refused");
    reg_read(cbr_regs_pkg::BIST_STATUS_OFFSET, value, "BIST_STATUS");
    cbr_tb.check_eq(value[cbr_regs_pkg::BIST_STATUS_BUSY_LSB], 1'b0, "refused physical scan");

    // Refused votes, sectors out of range and a start with abort
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(0, 21, 1'b0, vote_e'(2'd3)), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "VOTES 3 refused");
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(0, 256, 1'b0, VOTE_1), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "logical sector 256 refused");
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(1, 264, 1'b1, VOTE_1), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "physical sector 264 refused");
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(0, 21, 1'b0, VOTE_1
                       ) | cbr_regs_pkg::BIST_CTRL_ABORT_MASK, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, "start with abort refused");
    reg_write(cbr_regs_pkg::BIST_CTRL_OFFSET, cbr_regs_pkg::BIST_CTRL_ABORT_MASK, "idle abort");
    reg_read(cbr_regs_pkg::BIST_STATUS_OFFSET, value, "BIST_STATUS");
    cbr_tb.check_eq(value[cbr_regs_pkg::BIST_STATUS_BUSY_LSB], 1'b0, "no scan after refusals");
    cbr_tb.check_eq(value[cbr_regs_pkg::BIST_STATUS_DONE_LSB], 1'b0, "no scan ended yet");
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, 32'd0, "test mode off");

    expected = new(cbr_tb.ref_model);

    // At-nominal edges make the sector weak
    set_limits(128, 128);
    expected.predict(0, 21, cbr_tb.ref_model.nominal_ref, 128, 128);
    cbr_tb.note({"at nominal: ", expected.summary()});
    cbr_tb.check(
        expected.edges[EDGE_P1].at_nominal && expected.edges[EDGE_E1].at_nominal &&
                 !expected.edges[EDGE_P16].at_nominal,
        "sector 0/21 shaped for nominal edges");
    run_scan(0, 21, 1'b0, VOTE_1, seen);
    compare("at nominal", seen, expected);
    check_irq(1'b1, 1'b1, "at nominal");

    // Not found on the program side, and a limit of 0 that no margin is under
    set_limits(0, 0);
    expected.predict(0, 22, cbr_tb.ref_model.nominal_ref, 0, 0);
    cbr_tb.note({"erased: ", expected.summary()});
    cbr_tb.check(
        !expected.edges[EDGE_P1].found && !expected.edges[EDGE_P16].found && !expected.weak_sector,
        "sector 0/22 has no program edge");
    run_scan(0, 22, 1'b0, VOTE_1, seen);
    compare("program not found", seen, expected);
    check_irq(1'b1, 1'b0, "not weak");

    // Not found on the erase side
    set_limits(128, 128);
    expected.predict(1, 23, cbr_tb.ref_model.nominal_ref, 128, 128);
    cbr_tb.note({"zeros: ", expected.summary()});
    cbr_tb.check(!expected.edges[EDGE_E1].found && !expected.edges[EDGE_E16].found,
                 "sector 1/23 has no erase edge");
    run_scan(1, 23, 1'b0, VOTE_1, seen);
    compare("erase not found", seen, expected);

    // Uncorrectable physical scan leaves no candidate
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");
    expected.predict(1, 262, cbr_tb.ref_model.nominal_ref);
    cbr_tb.check(expected.uncorrectable, "spare 1/262 has an uncorrectable line");
    run_scan(1, 262, 1'b1, VOTE_1, seen);
    cbr_tb.check_eq(seen.status, SCAN_UNCORRECTABLE, "physical scan UNCORRECTABLE");
    cbr_tb.check_eq(seen.psect, 262, "physical scan sector");
    check_candidate(1, 1'b0, 0, "physical uncorrectable");

    // Uncorrectable logical scan makes a repair candidate
    expected.predict(0, 24, cbr_tb.ref_model.nominal_ref);
    cbr_tb.check(expected.uncorrectable, "sector 0/24 has an uncorrectable line");
    run_scan(0, 24, 1'b0, VOTE_1, seen);
    cbr_tb.check_eq(seen.status, SCAN_UNCORRECTABLE, "logical scan UNCORRECTABLE");
    check_candidate(0, 1'b1, 24, "logical uncorrectable");
    check_candidate(1, 1'b0, 0, "other bank");
    reg_write(cbr_regs_pkg::PE_CAND_OFFSET, cbr_regs_pkg::PE_CAND_VALID_MASK, "PE_CAND clear");

    // Abort by a program of the scanned sector
    start_scan(0, 25, VOTE_1, start);
    cbr_tb.wait_cycles(ABORT_AFTER);
    for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom();
    cbr_tb.check(cbr_tb.ref_model.program_blank_ok(0, 25, LINES - 1, data), "line 0/25/511 blank");
    start_program(0, 25, LINES - 1, data, "program into the scan");
    finish_scan(start, seen);
    cbr_tb.check_eq(seen.status, SCAN_ABORTED, "program of the scanned sector aborts");
    wait_program(0, "program into the scan");

    // Abort by a CAM swap of the scanned bank
    start_scan(0, 31, VOTE_1, start);
    cbr_tb.wait_cycles(ABORT_AFTER);
    rewrite_record(0, "record write into the scan");
    finish_scan(start, seen);
    cbr_tb.check_eq(seen.status, SCAN_ABORTED, "CAM swap of the scanned bank aborts");

    // A start while busy, a program of another sector and a swap of the other
    // bank leave the scan exact
    expected.predict(0, 27, cbr_tb.ref_model.nominal_ref, 128, 128);
    start_scan(0, 27, VOTE_1, start);
    cbr_tb.wait_cycles(ABORT_AFTER);
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(1, 28, 1'b0, VOTE_1), 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "start while busy refused");
    for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom();
    start_program(0, 26, 0, data, "program of another sector");
    wait_program(0, "program of another sector");
    rewrite_record(1, "record write in the other bank");
    finish_scan(start, seen);
    compare("undisturbed", seen, expected);

    // Abort from the register, then the bank serves the host at nominal
    start_scan(1, 28, VOTE_3, start);
    cbr_tb.wait_cycles(ABORT_AFTER);
    abort_cycle = cbr_tb.cycle;
    reg_write(cbr_regs_pkg::BIST_CTRL_OFFSET, cbr_regs_pkg::BIST_CTRL_ABORT_MASK, "abort");
    finish_scan(start, seen);
    cbr_tb.check_eq(seen.status, SCAN_ABORTED, "register abort");
    abort_cycles = seen.cycles - int'(abort_cycle - start);
    cbr_tb.measure("scan_abort_cycles", abort_cycles);
    begin
      int cycles;
      cbr_tb.host_read_check(host_addr(1, 28, 7, 2), "read after abort", 1'b0, 3'd2, cycles);
    end

    // Host reads during a scan
    expected.predict(1, 29, cbr_tb.ref_model.nominal_ref, 128, 128);
    scan_over  = 1'b0;
    host_reads = 0;
    fork
      begin
        start_scan(1, 29, VOTE_1, start);
        finish_scan(start, seen);
        scan_over = 1'b1;
      end
      begin
        int cycles;
        int sector;
        while (!scan_over) begin
          sector = ($urandom() % 3 == 0) ? 28 : 29;
          cbr_tb.host_read_check(
              host_addr(($urandom() % 4 == 0) ? 0 : 1, sector, $urandom() % LINES, $urandom() % 4),
              "read during scan", 1'b0, 3'd2, cycles);
          host_reads++;
          cbr_tb.wait_cycles($urandom() % 400);
        end
      end
    join
    compare("host reads", seen, expected);
    cbr_tb.note($sformatf("%0d host reads during the scan", host_reads));
    cbr_tb.check(host_reads > 100, "host reads were served during the scan");

    // A code that never settles in time ends the scan with its own status
    cbr_tb.u_flash.set_settle_time(SLOW_SETTLE);
    start_scan(0, 27, VOTE_1, start);
    finish_scan(start, seen);
    cbr_tb.check_eq(seen.status, SCAN_SETTLE_TIMEOUT, "slow settle ends the scan");
    cbr_tb.u_flash.set_settle_time(200ns);
    cbr_tb.wait_banks_idle();
    begin
      int cycles;
      cbr_tb.host_read_check(host_addr(0, 27, 100, 0), "read after the settle time-out", 1'b0, 3'd2,
                             cycles);
    end

    cbr_tb.finish();
  end

endmodule
