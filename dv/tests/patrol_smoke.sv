// =============================================================================
// patrol_smoke.sv : patrol rounds, skips, preemption and relocation
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int WEAK_SECTOR = 11;
  localparam int WEAK_LINE = 50;
  localparam real WEAK_THRESHOLD = 133.0;
  localparam int DOUBLE_SECTOR = 4;
  localparam int DOUBLE_LINE = 500;
  localparam int RELOCATED_SECTOR = 12;
  localparam int IDLE_CYCLES = 256;
  localparam int RETRIES = 2;
  localparam int ROUND_TIMEOUT = 1_500_000;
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

  function automatic logic [31:0] range_word(input int first, input int last);
    return (32'(first) << PATROL_RANGE_FIRST_LSB) | (32'(last) << PATROL_RANGE_LAST_LSB);
  endfunction

  function automatic int key(input int bank, input int sector);
    return 256 * bank + sector;
  endfunction

  task automatic patrol_setup(input int first_0, input int last_0, input int first_1,
                              input int last_1, input bit start_now, input string tag);
    reg_write(PATROL_CTRL_OFFSET, 32'h0, {tag, " patrol off"});
    reg_write(PATROL_RANGE_OFFSET, range_word(first_0, last_0), {tag, " range 0"});
    reg_write(PATROL_RANGE_OFFSET + PATROL_RANGE_STEP, range_word(first_1, last_1), {tag, " range 1"
              });
    reg_write(PATROL_ROUNDS_OFFSET, 32'h0, {tag, " rounds clear"});
    reg_write(PATROL_CTRL_OFFSET,
              PATROL_CTRL_ENABLE_MASK |
              (32'(start_now) << PATROL_CTRL_START_NOW_LSB) |
              (32'(RETRIES) << PATROL_CTRL_RETRIES_LSB),
              {tag, " patrol on"});
  endtask

  // Polls PATROL_ROUNDS and PATROL_STATUS back to back until the round count
  // reaches target. Every sector seen scanning is noted under the round count
  // read before it, which is the round it belongs to or, at a round end, the
  // first sector of the next one.
  task automatic watch_rounds(input int target, ref bit seen[int][int], output int max_retry,
                              input string tag);
    logic            [31:0] rounds;
    logic            [31:0] status;
    longint unsigned        start;
    start     = cbr_tb.cycle;
    max_retry = 0;
    do begin
      reg_read(PATROL_ROUNDS_OFFSET, rounds, tag);
      reg_read(PATROL_STATUS_OFFSET, status, tag);
      if (status[PATROL_STATUS_SCANNING_LSB]) begin
        seen[int'(rounds)][key(
            status[PATROL_STATUS_BANK_LSB],
            field(
                status, PATROL_STATUS_SECT_MASK, PATROL_STATUS_SECT_LSB)
        )] = 1'b1;
      end
      if (field(status, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB) > max_retry) begin
        max_retry = field(status, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB);
      end
    end while (int'(rounds) < target && cbr_tb.cycle - start < ROUND_TIMEOUT);
    cbr_tb.check(int'(rounds) >= target, $sformatf("%s: %0d rounds ended", tag, target));
  endtask

  // The sectors of one round, against the list the specification gives
  function automatic void check_round(ref bit seen[int][int], input int round,
                                      input int expected[$], input string tag);
    bit round_seen[int];
    int count;
    count = 0;
    if (seen.exists(round)) round_seen = seen[round];
    foreach (expected[index]) begin
      cbr_tb.check(
          round_seen.exists(expected[index]), $sformatf(
          "%s: bank %0d sector %0d scanned", tag, expected[index] / 256, expected[index] % 256));
    end
    foreach (round_seen[item]) begin
      if (!(item inside {expected})) begin
        cbr_tb.check(1'b0, $sformatf(
                     "%s: bank %0d sector %0d not in the round", tag, item / 256, item % 256));
      end
      count++;
    end
    cbr_tb.check_eq(count, expected.size(), {tag, ": sectors scanned"});
  endfunction

  // Until the round count reaches target, the step log of the running scan
  // must only grow. A scan that was ended and started again would begin a
  // new log.
  task automatic watch_log(input int target, input string tag);
    logic            [31:0] rounds;
    logic            [31:0] status;
    longint unsigned        start;
    int                     count;
    int                     last;
    int                     drops;
    start = cbr_tb.cycle;
    last  = 0;
    drops = 0;
    do begin
      reg_read(BIST_STATUS_OFFSET, status, tag);
      reg_read(PATROL_ROUNDS_OFFSET, rounds, tag);
      count = field(status, BIST_STATUS_LOG_COUNT_MASK, BIST_STATUS_LOG_COUNT_LSB);
      if (int'(rounds) < target && count < last) drops++;
      last = count;
    end while (int'(rounds) < target && cbr_tb.cycle - start < ROUND_TIMEOUT);
    cbr_tb.check(int'(rounds) >= target, $sformatf("%s: %0d rounds ended", tag, target));
    cbr_tb.check_eq(drops, 0, {tag, ": step log of the running patrol scan restarted"});
  endtask

  task automatic wait_scanning(input string tag);
    logic            [31:0] status;
    longint unsigned        start;
    start = cbr_tb.cycle;
    do begin
      reg_read(PATROL_STATUS_OFFSET, status, tag);
    end while (!status[PATROL_STATUS_SCANNING_LSB] && cbr_tb.cycle - start < SCAN_TIMEOUT);
    cbr_tb.check(status[PATROL_STATUS_SCANNING_LSB], {tag, ": patrol scan started"});
  endtask

  // Polls without a pause, because the next patrol scan takes the results
  // registers a few cycles after the register scan ends.
  task automatic wait_register_scan(output logic [31:0] status, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      reg_read(BIST_STATUS_OFFSET, status, tag);
    end while (!status[BIST_STATUS_DONE_LSB] && cbr_tb.cycle - start < SCAN_TIMEOUT);
    cbr_tb.check(status[BIST_STATUS_DONE_LSB], {tag, ": register scan ended"});
  endtask

  task automatic check_irq(input int bit_index, input bit expected, input string tag);
    logic [31:0] value;
    reg_read(IRQ_RAW_OFFSET, value, tag);
    cbr_tb.check_eq(value[bit_index], expected, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_ref_scan_pkg::cbr_scan_ref              reference      [int];
    bit                                         seen           [int]    [int];
    int                                         expected       [     $];
    logic                          [CODE_W-1:0] codeword;
    logic                          [       9:0] table_expected [SPARES];
    logic                          [      31:0] value;
    logic                          [      31:0] status;
    repair_status_e                             predicted;
    int                                         weak_bit;
    int                                         max_retry;
    int                                         spare;
    int                                         margin;
    bit                                         record_written;

    cbr_tb.begin_test("patrol_smoke");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);

    // Bank 0 sectors 10 to 12 with one weak cell in 11, bank 1 sectors 3 and
    // 4 with a double error in 4
    for (int sector = 10; sector <= 12; sector++) cbr_tb.preload_sector_random(0, sector, 32'h9100);
    for (int sector = 3; sector <= 4; sector++) cbr_tb.preload_sector_random(1, sector, 32'h9101);
    codeword = cbr_tb.ref_model.read_cells(0, WEAK_SECTOR, WEAK_LINE, 128);
    weak_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && weak_bit < 0; bit_index++) begin
      if (!codeword[bit_index]) weak_bit = bit_index;
    end
    cbr_tb.u_flash.force_threshold(0, WEAK_SECTOR, WEAK_LINE, weak_bit, WEAK_THRESHOLD);
    codeword = cbr_tb.ref_model.read_cells(1, DOUBLE_SECTOR, DOUBLE_LINE, 128);
    codeword[3] = ~codeword[3];
    codeword[90] = ~codeword[90];
    cbr_tb.u_flash.preload_line(1, DOUBLE_SECTOR, DOUBLE_LINE, codeword);

    expected = '{key(0, 10), key(0, 11), key(0, 12), key(1, 3), key(1, 4)};
    foreach (expected[index]) begin
      reference[expected[index]] = new(cbr_tb.ref_model);
      reference[expected[index]].predict(expected[index] / 256, expected[index] % 256,
                                         cbr_tb.ref_model.nominal_ref);
    end
    cbr_tb.check(reference[key(0, WEAK_SECTOR)].weak_sector, "model: sector 11 is weak");
    cbr_tb.check(!reference[key(0, 10)].weak_sector && !reference[key(0, 12
                 )].weak_sector && !reference[key(1, 3)].weak_sector,
                 "model: the other sectors are not weak");
    cbr_tb.check(reference[key(1, DOUBLE_SECTOR)].uncorrectable,
                 "model: bank 1 sector 4 is uncorrectable");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    reg_write(PATROL_IDLE_OFFSET, IDLE_CYCLES, "PATROL_IDLE");

    // -------------------------------------------------------------------------
    // First round: every sector of both ranges, after the idle wait
    // -------------------------------------------------------------------------
    patrol_setup(10, 12, 3, 4, 1'b0, "first round");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_PATROL_ACTIVE_LSB], 1'b1, "STATUS.PATROL_ACTIVE");
    watch_rounds(1, seen, max_retry, "first round");
    check_round(seen, 0, expected, "first round");

    check_irq(IRQ_RAW_PATROL_DONE_LSB, 1'b1, "PATROL_DONE raised");
    check_irq(IRQ_RAW_WEAK_SECTOR_LSB, 1'b1, "WEAK_SECTOR raised by a patrol scan");
    check_irq(IRQ_RAW_SCAN_DONE_LSB, 1'b0, "SCAN_DONE not raised by patrol scans");
    reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS");
    cbr_tb.check_eq(value[BIST_STATUS_BUSY_LSB], 1'b0, "BIST_STATUS.BUSY for register scans only");
    cbr_tb.check_eq(value[BIST_STATUS_DONE_LSB], 1'b0, "BIST_STATUS.DONE for register scans only");

    // weak sector registers against the model
    reg_read(PATROL_WEAK_OFFSET, value, "PATROL_WEAK");
    cbr_tb.check_eq(value[PATROL_WEAK_VALID_LSB], 1'b1, "PATROL_WEAK.VALID");
    cbr_tb.check_eq(value[PATROL_WEAK_BANK_LSB], 1'b0, "PATROL_WEAK.BANK");
    cbr_tb.check_eq(field(value, PATROL_WEAK_SECT_MASK, PATROL_WEAK_SECT_LSB), WEAK_SECTOR,
                    "PATROL_WEAK.SECT");
    for (int index = 0; index < SCAN_EDGES; index++) begin
      cbr_tb.check_eq(value[PATROL_WEAK_FOUND_LSB+index], reference[key(0, WEAK_SECTOR
                      )].edges[index].found, $sformatf("PATROL_WEAK.FOUND edge %0d", index));
    end
    for (int word = 0; word < 2; word++) begin
      reg_read(PATROL_MARGIN_OFFSET + 12'(PATROL_MARGIN_STEP * word), value, "PATROL_MARGIN");
      for (int half = 0; half < 2; half++) begin
        margin = reference[key(0, WEAK_SECTOR)].edges[2*word+half].found ?
            reference[key(0, WEAK_SECTOR)].edges[2*word+half].margin : 0;
        cbr_tb.check_eq(value[16*half+:MARGIN_W], MARGIN_W'(margin), $sformatf(
                        "PATROL_MARGIN edge %0d", 2 * word + half));
      end
    end
    reg_write(PATROL_WEAK_OFFSET, PATROL_WEAK_VALID_MASK, "PATROL_WEAK clear");
    reg_read(PATROL_WEAK_OFFSET, value, "PATROL_WEAK");
    cbr_tb.check_eq(value[PATROL_WEAK_VALID_LSB], 1'b0, "PATROL_WEAK.VALID cleared");

    // the uncorrectable sector is the candidate of bank 1, the weak one makes
    // none without AUTO_REPAIR
    reg_read(PE_CAND_OFFSET + PE_STRIDE, value, "PE_CAND bank 1");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, "candidate of bank 1");
    cbr_tb.check_eq(field(value, PE_CAND_LSECT_MASK, PE_CAND_LSECT_LSB), DOUBLE_SECTOR,
                    "candidate sector of bank 1");
    reg_read(PE_CAND_OFFSET, value, "PE_CAND bank 0");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b0, "no candidate of bank 0");

    // -------------------------------------------------------------------------
    // Second round: the candidate is skipped
    // -------------------------------------------------------------------------
    watch_rounds(2, seen, max_retry, "second round");
    expected = '{key(0, 10), key(0, 11), key(0, 12), key(1, 3)};
    check_round(seen, 1, expected, "second round");
    reg_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    cbr_tb.check_eq(value, 32'h0, "no sector skipped after retries");
    cbr_tb.check_eq(max_retry, 0, "no retry in the first two rounds");

    // -------------------------------------------------------------------------
    // Register ABORT leaves a patrol scan running
    // -------------------------------------------------------------------------
    patrol_setup(10, 10, 1, 0, 1'b1, "abort");
    wait_scanning("abort");
    cbr_tb.wait_cycles(2000);
    reg_write(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, "register ABORT");
    reg_write(PATROL_CTRL_OFFSET,
              PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK |
              (32'(RETRIES) << PATROL_CTRL_RETRIES_LSB) | (32'd1 << PATROL_CTRL_VOTES_LSB),
              "PATROL_CTRL write that keeps ENABLE");
    watch_log(1, "abort");
    reg_read(PATROL_STATUS_OFFSET, value, "PATROL_STATUS after the abort");
    cbr_tb.check_eq(field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB), 0,
                    "register ABORT made no retry");
    reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS after the abort");
    cbr_tb.check_eq(value[BIST_STATUS_PATROL_LSB], 1'b1, "results of a patrol scan");
    cbr_tb.check_eq(field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), SCAN_OK,
                    "patrol scan not aborted by the register ABORT");
    cbr_tb.check_eq(field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB), 10,
                    "patrol scan of sector 10");

    // -------------------------------------------------------------------------
    // Register start preempts a patrol scan
    // -------------------------------------------------------------------------
    patrol_setup(10, 10, 1, 0, 1'b1, "preempt");
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");
    wait_scanning("preempt");
    cbr_tb.wait_cycles(2000);
    reg_write(BIST_CTRL_OFFSET,
              BIST_CTRL_START_MASK | (32'd1 << BIST_CTRL_BANK_LSB) | (32'd3 << BIST_CTRL_SECT_LSB),
              "register start during a patrol scan");
    reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS after the start");
    cbr_tb.check_eq(value[BIST_STATUS_BUSY_LSB], 1'b1, "register scan pending");
    wait_register_scan(status, "preempt");
    cbr_tb.check_eq(status[BIST_STATUS_PATROL_LSB], 1'b0, "results of the register scan");
    cbr_tb.check_eq(field(status, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), SCAN_OK,
                    "register scan status");
    cbr_tb.check_eq(field(status, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB), 3,
                    "register scan sector");
    check_irq(IRQ_RAW_SCAN_DONE_LSB, 1'b1, "SCAN_DONE raised by the register scan");
    reg_read(PATROL_ROUNDS_OFFSET, value, "PATROL_ROUNDS after the register scan");
    cbr_tb.check_eq(value, 32'd0, "preempted round not ended");

    // The register scan holds its results, so the patrol waits for the
    // release through BIST_STATUS.DONE before it scans the sector again.
    reg_read(PATROL_STATUS_OFFSET, value, "PATROL_STATUS while held");
    cbr_tb.check_eq(value[PATROL_STATUS_HELD_LSB], 1'b1, "patrol held by the register scan");
    cbr_tb.check_eq(value[PATROL_STATUS_SCANNING_LSB], 1'b0, "no patrol scan while held");
    reg_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, "release through BIST_STATUS.DONE");
    reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS after the release");
    cbr_tb.check_eq(value[BIST_STATUS_DONE_LSB], 1'b0, "DONE cleared by the release");
    watch_rounds(1, seen, max_retry, "preempt");
    cbr_tb.check_eq(max_retry, 0, "preemption not counted as a retry");
    reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS after the retry");
    cbr_tb.check_eq(value[BIST_STATUS_PATROL_LSB], 1'b1, "sector scanned again by the patrol");
    cbr_tb.check_eq(field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), SCAN_OK,
                    "patrol scan again status");
    cbr_tb.check_eq(field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB), 10,
                    "patrol scan again of sector 10");

    // -------------------------------------------------------------------------
    // Relocation during a patrol scan of the sector
    // -------------------------------------------------------------------------
    predicted = cbr_tb.ref_model.repair_predict(0, RELOCATED_SECTOR, REPAIR_COPY, '0, 1'b0,
                                                table_expected, spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_OK, "model: relocation succeeds");
    patrol_setup(RELOCATED_SECTOR, RELOCATED_SECTOR, 1, 0, 1'b1, "relocation");
    wait_scanning("relocation");
    cbr_tb.wait_cycles(10_000);
    reg_write(REPAIR_CTRL_OFFSET,
              REPAIR_CTRL_START_MASK |
              (32'(RELOCATED_SECTOR) << REPAIR_CTRL_SECT_LSB) |
              (32'(REPAIR_COPY) << REPAIR_CTRL_MODE_LSB),
              "relocation start");
    watch_rounds(1, seen, max_retry, "relocation");
    cbr_tb.check_eq(max_retry, 1, "scan across the swap retried once");
    reg_read(REPAIR_STATUS_OFFSET, value, "REPAIR_STATUS");
    cbr_tb.check_eq(value[REPAIR_STATUS_DONE_LSB], 1'b1, "relocation ended");
    cbr_tb.check_eq(field(value, REPAIR_STATUS_STATUS_MASK, REPAIR_STATUS_STATUS_LSB), REPAIR_OK,
                    "relocation status");
    cbr_tb.check_eq(field(value, REPAIR_STATUS_SPARE_MASK, REPAIR_STATUS_SPARE_LSB), spare,
                    "relocation spare");
    cbr_tb.check_eq(field(value, REPAIR_STATUS_RETIRED_MASK, REPAIR_STATUS_RETIRED_LSB), 0,
                    "no spare retired");
    reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS after the relocation");
    cbr_tb.check_eq(value[BIST_STATUS_PATROL_LSB], 1'b1, "retry by the patrol");
    cbr_tb.check_eq(field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), SCAN_OK,
                    "retry status");
    cbr_tb.check_eq(field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB), spare_psect(
                    SPARE_W'(spare)), "retry reads the spare");
    for (int index = 0; index < SPARES; index++) begin
      reg_read(CAM_ENTRY_OFFSET + 12'(CAM_ENTRY_STEP * index), value, "CAM_ENTRY");
      cbr_tb.check_eq(value[CAM_ENTRY_VALID_LSB], index == spare, $sformatf(
                      "CAM entry %0d of bank 0", index));
    end
    reg_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    cbr_tb.check_eq(field(value, PATROL_SKIP_COUNT_MASK, PATROL_SKIP_COUNT_LSB), 0,
                    "no sector skipped after retries");

    reg_write(PATROL_CTRL_OFFSET, 32'h0, "patrol off");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_PATROL_ACTIVE_LSB], 1'b0, "STATUS.PATROL_ACTIVE off");
    cbr_tb.finish();
  end

endmodule
