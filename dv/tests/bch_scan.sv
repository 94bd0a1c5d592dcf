// =============================================================================
// bch_scan.sv : margin scans of BCH sectors, targets 1 to 3
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"
  import cbr_ref_scan_pkg::*;

  localparam int BANK = 0;
  localparam int SCAN_TIMEOUT = 400_000;
  localparam int CYCLE_TARGET = 230_000;
  localparam real STEP_TOLERANCE = 1.0 / 16.0;
  localparam real NOISE_SIGMA = 0.5;
  localparam int NOISE_TOLERANCE = 16;
  localparam real NOISE_TARGET = 0.98;
  localparam int UNCORRECTABLE_SECTOR = 8;
  localparam int WIDEST_SECTOR = 31;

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

  function automatic int signed_field(input logic [31:0] value, input logic [31:0] mask,
                                      input int lsb, input int width);
    int raw;
    raw = field(value, mask, lsb);
    return raw >= (1 << (width - 1)) ? raw - (1 << width) : raw;
  endfunction

  function automatic int vote_count(input vote_e votes);
    return votes == VOTE_5 ? 5 : votes == VOTE_3 ? 3 : 1;
  endfunction

  function automatic logic [31:0] ctrl_word(input int sector, input vote_e votes);
    return cbr_regs_pkg::BIST_CTRL_START_MASK
         | (32'(BANK) << cbr_regs_pkg::BIST_CTRL_BANK_LSB)
         | (32'(sector) << cbr_regs_pkg::BIST_CTRL_SECT_LSB)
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

  // Starts a scan of a logical sector with SCAN_DONE the only enabled
  // interrupt and waits for irq. The cycle count runs from the setup phase
  // of the start write.
  task automatic run_scan(input int sector, input vote_e votes, output scan_seen_t seen);
    longint unsigned start;
    logic            slverr;
    reg_write(cbr_regs_pkg::IRQ_EN_OFFSET, cbr_regs_pkg::IRQ_EN_SCAN_DONE_MASK, "IRQ_EN");
    reg_write(cbr_regs_pkg::IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    cbr_tb.wait_cycles(2);
    cbr_tb.check(cbr_tb.irq === 1'b0, "irq low before the scan starts");
    start = cbr_tb.cycle;
    cbr_tb.u_apb.write(cbr_regs_pkg::BIST_CTRL_OFFSET, ctrl_word(sector, votes), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, $sformatf("scan start %0d accepted", sector));
    seen.done = 1'b0;
    while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT * vote_count(
        votes
    )) begin
      @(posedge cbr_tb.clk);
    end
    seen.cycles = int'(cbr_tb.cycle - start);
    cbr_tb.to_low_phase();
    cbr_tb.check(cbr_tb.irq === 1'b1, $sformatf(
                 "scan %0d ended within %0d cycles", sector, SCAN_TIMEOUT * vote_count(votes)));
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
          reported - edge_ref.exact <= STEP_TOLERANCE && edge_ref.exact - reported <= STEP_TOLERANCE,
          $sformatf("%s %0.4f within 1/16 of %0.6f", name, reported, edge_ref.exact));
    end
    cbr_tb.check_eq(seen.weak_sector, expected.weak_sector, {tag, " weak"});
  endfunction

  // ---------------------------------------------------------------------------
  // Cases
  // ---------------------------------------------------------------------------
  // The widest search: an erased sector with a few written pairs whose
  // programmed cells sit at 129.5, at 200 and above, and at 250.5, so P1 and
  // P16 part at the first pass and each needs a search of its own. One
  // erased cell at 127.4 does the same on the erase side.
  function automatic void shape_widest(input int psect);
    ref_pair_t pair;
    int        cumulative;
    int        zeros;
    int        index;
    real       threshold;
    cumulative = 0;
    index      = 0;
    while (cumulative < 16) begin
      pair  = ref_bch_encode(~(bch_data_t'(1) << ((5 * index) % 256)));
      zeros = 2 * CODE_W - $countones(pair[0]) - $countones(pair[1]);
      if (index == 0) threshold = 129.5;
      else if (cumulative + zeros < 16) threshold = 200.0 + real'(index);
      else threshold = 250.5;
      for (int half = 0; half < 2; half++) begin
        cbr_tb.u_flash.preload_line(BANK, psect, 2 * index + half, pair[half]);
        for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
          if (!pair[half][bit_index]) begin
            cbr_tb.u_flash.force_threshold(BANK, psect, 2 * index + half, bit_index, threshold);
          end
        end
      end
      cumulative += zeros;
      index++;
    end
    cbr_tb.u_flash.force_threshold(BANK, psect, 300, 40, 127.4);
  endfunction

  typedef struct {
    int    sector;
    int    limit_program;
    int    limit_erase;
    vote_e votes;
    string tag;
  } scan_case_t;

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic        [ 9:0] entries        [SPARES];
    bch_data_t          data           [int];
    scan_case_t         cases          [     $];
    scan_seen_t         seen;
    cbr_scan_ref        expected;
    int                 psect;
    int                 worst_cycles;
    int                 noise_sectors;
    int                 noise_within;
    int                 distance;
    int                 worst_distance;
    bit                 in_step;
    logic        [31:0] value;

    cbr_tb.begin_test("bch_scan");
    noise_sectors = cbr_tb.tb_length(3, 50);

    // BCH bank 0 with logical 5 on spare 0
    bch_empty_table(entries);
    entries[0] = {2'd1, 8'd5};
    bch_preload_record(BANK, int'(PSECT_INFO_BASE), 0, 1, entries, 1'b1);
    bch_preload_pairs(BANK, 3, 0, LINES / 2, 32'h5CB1, data);
    bch_preload_pairs(BANK, int'(PSECT_SPARE_BASE), 0, LINES / 2, 32'h5CB2, data);
    bch_preload_pairs(BANK, 100, 0, LINES / 2, 32'h5CB3, data);
    bch_preload_pairs(BANK, 7, 0, LINES / 2, 32'h5CB4, data);
    bch_flip_cells(BANK, 7, 10, '{3, CODE_W + 90});
    bch_flip_cells(BANK, 7, 40, '{CODE_W + 130, CODE_W + 131});
    bch_flip_cells(BANK, 7, 200, '{128, 40});
    bch_preload_pairs(BANK, UNCORRECTABLE_SECTOR, 0, 32, 32'h5CB5, data);
    shape_widest(WIDEST_SECTOR);
    bch_flip_uncorrectable(BANK, UNCORRECTABLE_SECTOR, 17);
    for (int index = 0; index < noise_sectors; index++) begin
      bch_preload_pairs(BANK, 60 + index, 0, LINES / 2, 32'h5CC0 + index, data);
    end

    cases.push_back('{3, 128, 128, VOTE_1, "l3"});
    cases.push_back('{5, 128, 128, VOTE_1, "l5_spare0"});
    cases.push_back('{100, 40, 300, VOTE_1, "l100_limits"});
    cases.push_back('{7, 128, 128, VOTE_1, "l7_two_errors"});
    cases.push_back('{WIDEST_SECTOR, 128, 128, VOTE_1, "widest"});
    cases.push_back('{3, 128, 128, VOTE_3, "l3_votes3"});

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(bch_model_mode(BANK), "model: bank 0 in BCH mode");
    cbr_tb.bch_require_mode(BANK, 1'b1, "boot");
    bch_check_mode(BANK, 1'b1, 1'b1, "boot");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, 5), int'(PSECT_SPARE_BASE),
                    "model maps sector 5 to spare 0");

    // Target 1 and target 3: exact counts and edges, cycles of single reads
    expected       = new(cbr_tb.ref_model);
    expected.pairs = 1'b1;
    worst_cycles   = 0;
    foreach (cases[index]) begin
      psect = cbr_tb.ref_model.phys_sector(BANK, cases[index].sector);
      expected.predict(BANK, psect, cbr_tb.ref_model.nominal_ref, cases[index].limit_program,
                       cases[index].limit_erase);
      cbr_tb.note($sformatf("%s: %s", cases[index].tag, expected.summary()));
      cbr_tb.check(!expected.uncorrectable, {cases[index].tag, " golden pass correctable"});
      if (cases[index].sector == 7) begin
        cbr_tb.check(expected.single_lines >= 3, "model: sector 7 has corrected pairs");
      end
      set_limits(cases[index].limit_program, cases[index].limit_erase);
      run_scan(cases[index].sector, cases[index].votes, seen);
      compare(cases[index].tag, seen, expected);
      cbr_tb.measure($sformatf("bch_scan_%s_cycles", cases[index].tag), seen.cycles);
      if (cases[index].votes == VOTE_1) begin
        cbr_tb.check(
            seen.cycles <= CYCLE_TARGET, $sformatf(
            "%s scan within %0d cycles (seen %0d)", cases[index].tag, CYCLE_TARGET, seen.cycles));
        if (seen.cycles > worst_cycles) worst_cycles = seen.cycles;
      end
    end
    cbr_tb.measure("bch_scan_single_read_worst_cycles", worst_cycles);

    // An uncorrectable pair ends the scan and makes a candidate
    expected.predict(BANK, UNCORRECTABLE_SECTOR, cbr_tb.ref_model.nominal_ref);
    cbr_tb.check(expected.uncorrectable && expected.first_double_line == 34,
                 "model: golden pass meets the uncorrectable pair at line 34");
    run_scan(UNCORRECTABLE_SECTOR, VOTE_1, seen);
    cbr_tb.check_eq(seen.done, 1'b1, "uncorrectable scan done");
    cbr_tb.check_eq(seen.status, SCAN_UNCORRECTABLE, "uncorrectable scan status");
    for (int index = 0; index < SCAN_EDGES; index++) begin
      cbr_tb.check_eq(seen.found[index], 1'b0, $sformatf(
                      "uncorrectable scan reports no %s", edge_name(index)));
    end
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, BANK), value, "PE_CAND");
    cbr_tb.check_eq(value,
                    cbr_regs_pkg::PE_CAND_VALID_MASK |
                        (32'(cbr_regs_pkg::PE_CAND_KIND_SCAN_UNCORRECTABLE)
                         << cbr_regs_pkg::PE_CAND_KIND_LSB) | 32'(UNCORRECTABLE_SECTOR),
                    "uncorrectable scan makes a candidate");

    // Target 2: majority of five under read noise of half a step
    set_limits(128, 128);
    noise_within   = 0;
    worst_distance = 0;
    for (int index = 0; index < noise_sectors; index++) begin
      expected.predict(BANK, 60 + index, cbr_tb.ref_model.nominal_ref);
      cbr_tb.u_flash.set_noise(NOISE_SIGMA);
      run_scan(60 + index, VOTE_5, seen);
      cbr_tb.u_flash.set_noise(0.0);
      cbr_tb.check(seen.done && seen.status == SCAN_OK, $sformatf(
                   "noisy scan of sector %0d ends OK", 60 + index));
      in_step = seen.done && seen.status == SCAN_OK;
      for (int edge_index = 0; edge_index < SCAN_EDGES; edge_index++) begin
        if (!edge_within(
                seen.found[edge_index],
                seen.position[edge_index],
                expected.edges[edge_index],
                NOISE_TOLERANCE
            )) begin
          in_step = 1'b0;
        end
        distance = seen.position[edge_index] - expected.edges[edge_index].position;
        if (distance < 0) distance = -distance;
        if (distance > worst_distance) worst_distance = distance;
      end
      if (in_step) noise_within++;
    end
    cbr_tb.measure("bch_scan_noise_sectors", noise_sectors);
    cbr_tb.measure("bch_scan_noise_within_one_step_percent",
                   100.0 * real'(noise_within) / real'(noise_sectors));
    cbr_tb.measure("bch_scan_noise_worst_offset_sixteenths", worst_distance);
    cbr_tb.check(real'(noise_within) >= NOISE_TARGET * real'(noise_sectors), $sformatf(
                 "%0d of %0d noisy sectors within one step, at least %0.0f%% required",
                 noise_within,
                 noise_sectors,
                 100.0 * NOISE_TARGET
                 ));

    cbr_tb.finish();
  end

endmodule
