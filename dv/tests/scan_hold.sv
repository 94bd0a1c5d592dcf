// =============================================================================
// scan_hold.sv : register scan results held against the patrol
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int REG_BANK = 0;
  localparam int REG_SECTOR = 30;
  localparam int OTHER_BANK = 1;
  localparam int OTHER_SECTOR = 40;
  localparam int WEAK_FIRST = 60;
  localparam int WEAK_SECOND = 61;
  localparam int BAD = 70;
  localparam int AFTER_BAD = 71;
  localparam int AFTER_BAD_LAST = 72;
  localparam int BAD_LINE = 140;
  localparam int WEAK_LINE = 33;
  localparam real WEAK_FIRST_THRESHOLD = 131.5;
  localparam real WEAK_AFTER_BAD_THRESHOLD = 134.0;

  localparam int HOLD_FIRST = 50_000;
  localparam int HOLD_SECOND = 200_000;
  localparam int POLL_GAP = 32;

  // The engine takes the scan within 8 cycles of the release. The first
  // strobe follows after a delay that is left open, so the allowance for the
  // strobe is the test's own, as in patrol_idle.
  localparam int START_SLACK = 64;

  localparam int IMAGE_WORDS = 7 + 2 * SCAN_LOG;

  typedef enum int {
    RELEASE_DONE,
    RELEASE_SCAN_DONE,
    RELEASE_NEW_SCAN
  } release_e;

  typedef logic [31:0] image_t[IMAGE_WORDS];

  // ---------------------------------------------------------------------------
  // Result registers
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] image_addr(input int index);
    if (index == 0) return BIST_STATUS_OFFSET;
    if (index == 1) return BIST_NOMINAL_FP_OFFSET;
    if (index == 2) return BIST_NOMINAL_FE_OFFSET;
    if (index < 7) return BIST_EDGE_OFFSET + 12'(BIST_EDGE_STEP * (index - 3));
    if ((index - 7) % 2 == 0) return BIST_LOG_P_OFFSET + 12'(BIST_LOG_P_STEP * ((index - 7) / 2));
    return BIST_LOG_E_OFFSET + 12'(BIST_LOG_E_STEP * ((index - 7) / 2));
  endfunction

  function automatic string image_name(input int index);
    if (index == 0) return "BIST_STATUS";
    if (index == 1) return "BIST_NOMINAL_FP";
    if (index == 2) return "BIST_NOMINAL_FE";
    if (index < 7) return $sformatf("BIST_EDGE%0d", index - 3);
    if ((index - 7) % 2 == 0) return $sformatf("BIST_LOG_P%0d", (index - 7) / 2);
    return $sformatf("BIST_LOG_E%0d", (index - 7) / 2);
  endfunction

  function automatic logic [31:0] status_word(input int psect, input int log_count,
                                              input scan_status_e status, input bit weak_sector);
    return (32'(psect) << BIST_STATUS_PSECT_LSB) | (32'(log_count) << BIST_STATUS_LOG_COUNT_LSB)
         | (32'(status) << BIST_STATUS_STATUS_LSB) | (32'(weak_sector) << BIST_STATUS_WEAK_LSB)
         | BIST_STATUS_DONE_MASK;
  endfunction

  // Every result word of an undisturbed register scan as the scan model gives it
  function automatic void predict_image(input cbr_scan_ref scan, output image_t image);
    scan_log_entry_t entry;
    scan_edge_t      edge_ref;
    image[0] = status_word(scan.psect, scan.log_count(), SCAN_OK, scan.weak_sector);
    image[1] = 32'(scan.fail_program[scan.nominal]);
    image[2] = 32'(scan.fail_erase[scan.nominal]);
    for (int index = 0; index < SCAN_EDGES; index++) begin
      edge_ref = scan.edges[index];
      image[3+index] = 32'(edge_ref.at_nominal) << BIST_EDGE_AT_NOMINAL_LSB
                     | 32'(edge_ref.found) << BIST_EDGE_FOUND_LSB
                     | ((32'(edge_ref.margin) << BIST_EDGE_MARGIN_LSB) & BIST_EDGE_MARGIN_MASK)
                     | (32'(edge_ref.position) & BIST_EDGE_POSITION_MASK);
    end
    for (int index = 0; index < SCAN_LOG; index++) begin
      image[7+2*index] = '0;
      image[8+2*index] = '0;
      if (index < scan.log_count()) begin
        entry = scan.log_entry(index);
        image[7+2*index] = (32'(entry.code) << BIST_LOG_P_CODE_LSB) | 32'(entry.fail_program);
        image[8+2*index] = 32'(entry.fail_erase);
      end
    end
  endfunction

  task automatic read_image(output image_t image, input string tag);
    for (int index = 0; index < IMAGE_WORDS; index++) begin
      reg_read(image_addr(index), image[index], {tag, " ", image_name(index)});
    end
  endtask

  function automatic void compare_image(input image_t seen, input image_t expected,
                                        input string tag);
    for (int index = 0; index < IMAGE_WORDS; index++) begin
      cbr_tb.check_eq(seen[index], expected[index], {tag, " ", image_name(index)});
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Register scans
  // ---------------------------------------------------------------------------
  function automatic int macro_reads();
    return cbr_tb.u_flash.reads[0] + cbr_tb.u_flash.reads[1];
  endfunction

  task automatic start_register_scan(input int bank, input int sector, input string tag);
    logic [31:0] value;
    reg_write(BIST_CTRL_OFFSET, scan_word(bank, sector), {tag, " start"});
    reg_read(BIST_STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(value[BIST_STATUS_DONE_LSB], 1'b0, {tag, " DONE cleared by the start"});
    cbr_tb.check_eq(value[BIST_STATUS_BUSY_LSB], 1'b1, {tag, " BUSY after the start"});
  endtask

  // Polls BIST_STATUS until DONE and returns the cycle in which it was seen
  task automatic wait_register_scan(output longint unsigned done_cycle, input string tag);
    logic            [31:0] value;
    longint unsigned        start;
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(POLL_GAP);
      reg_read(BIST_STATUS_OFFSET, value, tag);
    end while (!(value[BIST_STATUS_DONE_LSB] && !value[BIST_STATUS_BUSY_LSB]) &&
               cbr_tb.cycle - start < SCAN_TIMEOUT);
    done_cycle = cbr_tb.cycle;
    cbr_tb.check(value[BIST_STATUS_DONE_LSB] && !value[BIST_STATUS_BUSY_LSB], $sformatf(
                 "%s ended within %0d cycles", tag, SCAN_TIMEOUT));
    check_irq_bit(IRQ_RAW_SCAN_DONE_LSB, 1'b1, {tag, " SCAN_DONE set"});
  endtask

  task automatic check_running(input string tag);
    logic [31:0] value;
    reg_read(PATROL_STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(value[PATROL_STATUS_HELD_LSB], 1'b0, {tag, " HELD low while the scan runs"});
    cbr_tb.check_eq(value[PATROL_STATUS_SCANNING_LSB], 1'b0, {tag, " no patrol scan pending"});
  endtask

  // ---------------------------------------------------------------------------
  // Hold
  // ---------------------------------------------------------------------------
  int reads_at_done;

  task automatic check_held(input longint unsigned done_cycle, input int after, input string tag);
    logic [31:0] value;
    if (cbr_tb.cycle < done_cycle + after)
      cbr_tb.wait_cycles(int'(done_cycle + after - cbr_tb.cycle));
    reg_read(PATROL_STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(value[PATROL_STATUS_HELD_LSB], 1'b1, {tag, " PATROL_STATUS.HELD"});
    cbr_tb.check_eq(value[PATROL_STATUS_ACTIVE_LSB], 1'b1, {tag, " PATROL_STATUS.ACTIVE"});
    cbr_tb.check_eq(value[PATROL_STATUS_SCANNING_LSB], 1'b0, {tag, " PATROL_STATUS.SCANNING"});
    reg_read(STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(value[STATUS_SCAN_BUSY_LSB], 1'b0, {tag, " STATUS.SCAN_BUSY"});
    cbr_tb.check_eq(macro_reads(), reads_at_done, {tag, " no macro read since DONE"});
  endtask

  // Results at two times long after DONE against the model's image
  task automatic hold_and_compare(input longint unsigned done_cycle, input image_t expected,
                                  input string tag);
    image_t seen;
    reads_at_done = macro_reads();
    check_held(done_cycle, HOLD_FIRST, {tag, " first look"});
    read_image(seen, {tag, " first look"});
    compare_image(seen, expected, {tag, " first look"});
    check_held(done_cycle, HOLD_FIRST + HOLD_SECOND, {tag, " second look"});
    read_image(seen, {tag, " second look"});
    compare_image(seen, expected, {tag, " second look"});
  endtask

  task automatic release_hold(input release_e kind, output longint unsigned released_at,
                              input string tag);
    logic [31:0] value;
    released_at = cbr_tb.cycle;
    case (kind)
      RELEASE_DONE: begin
        reg_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, {tag, " DONE written 1"});
        reg_read(BIST_STATUS_OFFSET, value, tag);
        cbr_tb.check_eq(value[BIST_STATUS_DONE_LSB], 1'b0, {tag, " DONE cleared"});
      end
      default: begin
        reg_write(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK, {tag, " SCAN_DONE written 1"});
        check_irq_bit(IRQ_RAW_SCAN_DONE_LSB, 1'b0, {tag, " SCAN_DONE cleared"});
      end
    endcase
  endtask

  // A marker segment, so that a scan of the sector read last before it
  // begins a segment of its own
  function automatic int break_segments();
    segment_t marker;
    marker.bank        = -1;
    marker.psect       = -1;
    marker.first_cycle = cbr_tb.cycle;
    marker.last_cycle  = cbr_tb.cycle;
    marker.strobes     = 0;
    marker.off_nominal = 0;
    segments.push_back(marker);
    return segments.size();
  endfunction

  // First strobe of the patrol scan after a release
  task automatic check_follow(input int segments_before, input longint unsigned released_at,
                              input string name, input string tag);
    wait_segments(segments_before + 1, START_SLACK + 2 * POLL_GAP, tag);
    if (segments.size() > segments_before) begin
      cbr_tb.measure({"scan_hold_", name, "_start"},
                     real'(segments[segments_before].first_cycle - released_at));
      cbr_tb.check(segments[segments_before].first_cycle <= released_at + START_SLACK, $sformatf(
                   "%s: patrol scan began %0d cycles after the release",
                   tag,
                   segments[segments_before].first_cycle - released_at
                   ));
    end
  endtask

  // Runs the patrol scans the model gives until count scans have ended
  task automatic follow_patrol(input int segments_before, input int count, input string tag);
    bit           can_start[NUM_BANKS];
    patrol_scan_t outcome;
    int           bank;
    can_start[0] = 1'b1;
    can_start[1] = 1'b1;
    for (int index = 0; index < count; index++) begin
      bank = patrol.next_bank(can_start);
      if (bank == NO_BANK) begin
        cbr_tb.check(1'b0, {tag, ": model has a patrol scan to run"});
        return;
      end
      outcome = patrol.predict(bank);
      cbr_tb.note({tag, " expected ", patrol.describe(outcome)});
      wait_segments(segments_before + index + 2, 2 * SCAN_TIMEOUT, tag);
      check_segment(segments_before + index, outcome, tag);
      patrol.scan_ended(bank, outcome, 1'b0);
    end
  endtask

  task automatic quiet_patrol(input string tag);
    patrol_off();
    wait_scan_quiet(2000, SCAN_TIMEOUT, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_scan_ref            register_scan;
    image_t                 expected;
    image_t                 first_look;
    image_t                 second_look;
    release_e               first_release;
    release_e               second_release;
    longint unsigned        done_cycle;
    longint unsigned        released_at;
    int                     segments_before;
    logic            [31:0] value;

    patrol_bench_start("scan_hold");
    cbr_tb.preload_sector_random(REG_BANK, REG_SECTOR, 32'hA100);
    cbr_tb.preload_sector_random(OTHER_BANK, OTHER_SECTOR, 32'hA101);
    for (int sector = WEAK_FIRST; sector <= WEAK_SECOND; sector++) begin
      cbr_tb.preload_sector_random(0, sector, 32'hA100 + sector);
    end
    for (int sector = BAD; sector <= AFTER_BAD_LAST; sector++) begin
      cbr_tb.preload_sector_random(0, sector, 32'hA100 + sector);
    end
    weaken(0, WEAK_FIRST, WEAK_LINE, WEAK_FIRST_THRESHOLD);
    weaken(0, AFTER_BAD, WEAK_LINE, WEAK_AFTER_BAD_THRESHOLD);
    for (int bit_index = 5; bit_index < 100; bit_index += 80) begin
      real threshold;
      threshold = cbr_tb.u_flash.peek_threshold(0, BAD, BAD_LINE, bit_index);
      cbr_tb.u_flash.force_threshold(
          0, BAD, BAD_LINE, bit_index,
          threshold < real'(cbr_tb.ref_model.nominal_ref) ? 170.0 : 90.0);
    end
    patrol_bench_ready();
    register_scan  = new(cbr_tb.ref_model);

    // The two W1C releases alternate with the seed, the new scan comes every time
    first_release  = cbr_tb.seed % 2 == 1 ? RELEASE_DONE : RELEASE_SCAN_DONE;
    second_release = first_release == RELEASE_DONE ? RELEASE_SCAN_DONE : RELEASE_DONE;

    // -------------------------------------------------------------------------
    // Hold after a register scan, released by a new register scan
    // -------------------------------------------------------------------------
    set_range(0, WEAK_FIRST, WEAK_SECOND);
    set_range(1, 1, 0);
    reg_write(PATROL_IDLE_OFFSET, 0, "PATROL_IDLE");
    start_register_scan(REG_BANK, REG_SECTOR, "first register scan");
    patrol_on(1'b1);
    cbr_tb.wait_cycles(1000);
    check_running("first register scan");
    register_scan.predict(REG_BANK, cbr_tb.ref_model.phys_sector(REG_BANK, REG_SECTOR),
                          cbr_tb.ref_model.nominal_ref);
    cbr_tb.note({"first register scan: ", register_scan.summary()});
    predict_image(register_scan, expected);
    wait_register_scan(done_cycle, "first register scan");
    cbr_tb.check_eq(segments.size(), 1, "first register scan alone at the pins");
    hold_and_compare(done_cycle, expected, "first hold");

    segments_before = segments.size();
    start_register_scan(OTHER_BANK, OTHER_SECTOR, "second register scan");
    register_scan.predict(OTHER_BANK, cbr_tb.ref_model.phys_sector(OTHER_BANK, OTHER_SECTOR),
                          cbr_tb.ref_model.nominal_ref);
    cbr_tb.note({"second register scan: ", register_scan.summary()});
    predict_image(register_scan, expected);
    wait_register_scan(done_cycle, "second register scan");
    cbr_tb.check_eq(segments.size(), segments_before + 1, "second register scan alone at the pins");
    if (segments.size() > segments_before) begin
      cbr_tb.check_eq(segments[segments_before].bank, OTHER_BANK, "second register scan bank");
      cbr_tb.check_eq(segments[segments_before].psect, OTHER_SECTOR, "second register scan sector");
    end
    hold_and_compare(done_cycle, expected, "second hold");

    segments_before = break_segments();
    release_hold(first_release, released_at, "first release");
    check_follow(segments_before, released_at, "first_release", "first release");
    follow_patrol(segments_before, 1, "after the first release");
    quiet_patrol("after the first release");
    check_patrol_registers("after the first release");

    // -------------------------------------------------------------------------
    // Candidate skipped while held
    // -------------------------------------------------------------------------
    set_range(0, BAD, AFTER_BAD_LAST);
    segments_before = segments.size();
    start_register_scan(0, BAD, "uncorrectable register scan");
    patrol_on(1'b1);
    wait_register_scan(done_cycle, "uncorrectable register scan");
    patrol.make_candidate(0, BAD);
    reads_at_done = macro_reads();
    check_held(done_cycle, HOLD_FIRST, "uncorrectable hold first look");
    read_image(first_look, "uncorrectable hold first look");
    cbr_tb.check_eq(first_look[0] & ~BIST_STATUS_LOG_COUNT_MASK,
                    (32'(BAD) << BIST_STATUS_PSECT_LSB)
                    | (32'(SCAN_UNCORRECTABLE) << BIST_STATUS_STATUS_LSB) | BIST_STATUS_DONE_MASK,
                    "uncorrectable hold BIST_STATUS");
    for (int index = 0; index < SCAN_EDGES; index++) begin
      cbr_tb.check_eq(first_look[3+index], 32'd0, $sformatf("uncorrectable hold BIST_EDGE%0d", index
                      ));
    end
    reg_read(pe_reg(PE_CAND_OFFSET, 0), value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, "candidate made by the register scan");
    cbr_tb.check_eq(field(value, PE_CAND_LSECT_MASK, PE_CAND_LSECT_LSB), BAD, "candidate sector");
    begin
      bit can_start[NUM_BANKS];
      can_start[0] = 1'b1;
      can_start[1] = 1'b1;
      void'(patrol.next_bank(can_start));
    end
    cbr_tb.check_eq(patrol.cursor[0], AFTER_BAD, "model: candidate passed over");
    reg_read(PATROL_STATUS_OFFSET, value, "held skip");
    cbr_tb.check_eq(field(value, PATROL_STATUS_SECT_MASK, PATROL_STATUS_SECT_LSB), AFTER_BAD,
                    "cursor moved past the candidate while held");
    cbr_tb.check_eq(field(value, PATROL_STATUS_BANK_MASK, PATROL_STATUS_BANK_LSB), 0,
                    "cursor bank while held");
    check_held(done_cycle, HOLD_FIRST + HOLD_SECOND, "uncorrectable hold second look");
    read_image(second_look, "uncorrectable hold second look");
    compare_image(second_look, first_look, "uncorrectable hold unchanged");

    segments_before = break_segments();
    release_hold(second_release, released_at, "second release");
    check_follow(segments_before, released_at, "second_release", "second release");
    if (segments.size() > segments_before) begin
      cbr_tb.check_eq(segments[segments_before].psect, AFTER_BAD, "candidate not scanned");
    end
    follow_patrol(segments_before, 1, "after the second release");
    quiet_patrol("after the second release");
    check_patrol_registers("after the second release");

    // -------------------------------------------------------------------------
    // Hold ended by a system reset
    // -------------------------------------------------------------------------
    set_range(0, WEAK_FIRST, WEAK_SECOND);
    start_register_scan(REG_BANK, REG_SECTOR, "third register scan");
    patrol_on(1'b1);
    register_scan.predict(REG_BANK, cbr_tb.ref_model.phys_sector(REG_BANK, REG_SECTOR),
                          cbr_tb.ref_model.nominal_ref);
    predict_image(register_scan, expected);
    wait_register_scan(done_cycle, "third register scan");
    reads_at_done = macro_reads();
    check_held(done_cycle, HOLD_FIRST, "third hold");
    read_image(first_look, "third hold");
    compare_image(first_look, expected, "third hold");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    patrol = new(cbr_tb.ref_model);
    reg_read(PATROL_STATUS_OFFSET, value, "after the reset");
    cbr_tb.check_eq(value, 32'd0, "PATROL_STATUS after the reset");
    reg_read(BIST_STATUS_OFFSET, value, "after the reset");
    cbr_tb.check_eq(value, BIST_STATUS_RESET, "BIST_STATUS after the reset");
    set_range(0, WEAK_FIRST, WEAK_SECOND);
    set_range(1, 1, 0);
    reg_write(PATROL_IDLE_OFFSET, 0, "PATROL_IDLE after the reset");
    segments_before = break_segments();
    released_at = cbr_tb.cycle;
    patrol_on(1'b1);
    check_follow(segments_before, released_at, "reset", "after the reset");
    follow_patrol(segments_before, 1, "after the reset");
    quiet_patrol("after the reset");
    check_patrol_registers("after the reset");

    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
