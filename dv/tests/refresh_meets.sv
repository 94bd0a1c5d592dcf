// =============================================================================
// refresh_meets.sv : refreshes that meet candidates, scans and user commands
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int OTHER_BANK = 1;
  localparam int DROP_SECTOR = 82;
  localparam int CANDIDATE_SECTOR = 81;
  localparam int QUEUED_SECTOR = 80;
  localparam int HOLD_SECTOR = 90;
  localparam int SKIP_SECTOR = 100;
  localparam int RETRY_SECTOR = 110;
  localparam int RETRY_SPARE = 5;
  localparam int SCAN_SECTOR = 120;
  localparam int PROGRAM_SECTOR = 130;
  localparam int PROGRAM_LINE = 7;
  localparam int ERASE_SECTOR = 131;
  localparam int ERASE_SPARE = 6;
  localparam int BAD_LINE = 300;
  localparam int THRESHOLD = 4096;
  localparam int SCAN_TIMEOUT = 3_000_000;
  localparam int REFRESH_TIMEOUT = 3_000_000;
  localparam int PATROL_START = 200;
  localparam int INTO_SCAN = 5000;
  // every enabling write keeps the reset retry limit
  localparam logic [31:0] PATROL_RETRIES = 32'd2 << PATROL_CTRL_RETRIES_LSB;
  localparam int WAIT_SECTOR = 150;
  localparam int CAND_SECTOR = 160;
  localparam int CAND_NEXT = 161;
  localparam int DRIFT_LINE = 40;
  localparam int CI_LINES = 96;
  localparam int CI_HOLD_LINES = 256;
  // settle span E of the macro's 200 ns settle, and the votes of a scan
  // started with PATROL_CTRL.VOTES = 2
  localparam int SETTLE_SPAN = 88;
  localparam int ABORTED_VOTES = 5;

  // ---------------------------------------------------------------------------
  // Refresh plan and log views
  // ---------------------------------------------------------------------------
  typedef struct {
    int         status;
    int         place;
    int         source;
    int         spare;
    int         retired;
    int         records;
    int         last;
    logic [9:0] middle [SPARES];
    logic [9:0] entries[SPARES];
  } plan_t;

  typedef struct {
    int         active;
    int         seq;
    int         next_slot;
    logic [9:0] entries[SPARES];
  } log_t;

  function automatic plan_t plan_refresh(input logic [9:0] entries[SPARES], input int lsect,
                                         input int last, input bit [SPARES-1:0] failing = '0);
    plan_t plan;
    cbr_tb.rf_plan(entries, lsect, last, failing, plan.status, plan.place, plan.source,
                   plan.spare, plan.retired, plan.records, plan.last, plan.middle, plan.entries);
    return plan;
  endfunction

  function automatic log_t read_log(input int bank);
    log_t log;
    cbr_tb.rf_read_log(bank, log.active, log.seq, log.next_slot, log.entries);
    return log;
  endfunction

  task automatic check_log(input int bank, input log_t log, input string tag);
    cbr_tb.rf_check_table(bank, log.entries, tag);
    cbr_tb.rf_check_state(bank, log.active, log.seq, log.next_slot, tag);
  endtask

  task automatic check_result(input logic [31:0] value, input plan_t plan, input int bank,
                              input int lsect, input bit queued, input int count,
                              input string tag);
    cbr_tb.rf_check_result(value, plan.status, plan.spare, plan.retired, plan.source, bank, lsect,
                           queued, count, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Table of bank 0 as the refreshes leave it
  // ---------------------------------------------------------------------------
  logic [9:0] entries  [SPARES];
  int         last     [NUM_BANKS] = '{SPARES - 1, SPARES - 1};
  int         refreshes = 0;
  int         kept     [4] = '{QUEUED_SECTOR, SKIP_SECTOR, RETRY_SECTOR, SCAN_SECTOR};
  line_t      snapshot [4][LINES];

  // Manual refresh with its plan, left running
  task automatic start_planned(input int bank, input int lsect, input logic [9:0] table_in[SPARES],
                               output plan_t plan, input string tag);
    plan = plan_refresh(table_in, lsect, last[bank]);
    cbr_tb.rf_start_refresh(bank, lsect, 1'b0, tag);
  endtask

  task automatic finish_planned(input int bank, input int lsect, input plan_t plan,
                                input string tag);
    logic [31:0] result;
    log_t        log;
    cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, tag);
    refreshes++;
    check_result(result, plan, bank, lsect, 1'b0, refreshes, tag);
    last[bank] = plan.last;
    log = read_log(bank);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, plan.entries), {
                 tag, ": table after the refresh:", cbr_tb.rf_table_text(log.entries)});
    check_log(bank, log, tag);
    if (bank == BANK) entries = plan.entries;
  endtask

  // Scan of a logical sector to its end, then its results released
  task automatic scan_sector(input int bank, input int lsect, output logic [31:0] value,
                             input string tag);
    cbr_tb.rf_start_scan(bank, lsect, 1'b0, tag);
    cbr_tb.rf_wait_scan(SCAN_TIMEOUT, value, tag);
    cbr_tb.trim_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, 1'b0, {tag, " release"});
  endtask

  task automatic preload_double(input int bank, input int psect, input int unsigned pattern);
    logic [CODE_W-1:0] codeword;
    cbr_tb.preload_sector_random(bank, psect, pattern);
    cbr_tb.ci_erase_tail(bank, psect, CI_LINES);
    codeword = cbr_tb.u_flash.read_ideal(bank, psect, BAD_LINE, 128);
    codeword[3] = ~codeword[3];
    codeword[70] = ~codeword[70];
    cbr_tb.u_flash.preload_line(bank, psect, BAD_LINE, codeword);
  endtask

  task automatic read_patrol(output logic [31:0] value, input string tag);
    cbr_tb.trim_read(PATROL_STATUS_OFFSET, value, tag);
  endtask

  function automatic int patrol_sector(input logic [31:0] value);
    return cbr_tb.rf_field(value, PATROL_STATUS_SECT_MASK, PATROL_STATUS_SECT_LSB);
  endfunction

  // Waits for the end of a patrol scan, seen in BIST_STATUS.PATROL and PSECT
  task automatic wait_patrol_scan(input int psect, input int timeout, output logic [31:0] value,
                                  input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(256);
      cbr_tb.trim_read(BIST_STATUS_OFFSET, value, tag);
    end while (!(value[BIST_STATUS_PATROL_LSB] && cbr_tb.rf_field(
        value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == psect)
               && cbr_tb.cycle - start < timeout);
    cbr_tb.check(value[BIST_STATUS_PATROL_LSB] && cbr_tb.rf_field(
                 value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == psect, $sformatf(
                 "%s: patrol scan of physical sector %0d ended", tag, psect));
  endtask

  // As wait_patrol_scan, but an ABORTED result, which can already name the
  // new place of a swapped sector, does not count as the end
  task automatic wait_patrol_result(input int psect, input int timeout,
                                    output logic [31:0] value, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(256);
      cbr_tb.trim_read(BIST_STATUS_OFFSET, value, tag);
    end while (!(value[BIST_STATUS_PATROL_LSB]
                 && cbr_tb.rf_field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == psect
                 && cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB)
                    != BIST_STATUS_STATUS_ABORTED)
               && cbr_tb.cycle - start < timeout);
    cbr_tb.check(value[BIST_STATUS_PATROL_LSB] && cbr_tb.rf_field(
                 value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == psect, $sformatf(
                 "%s: patrol scan of physical sector %0d ended", tag, psect));
  endtask

  task automatic set_range(input int bank, input int first, input int final_sector);
    cbr_tb.trim_write(PATROL_RANGE_OFFSET + 12'(4 * bank), (32'(final_sector) << 16) | 32'(first),
                      1'b0, "PATROL_RANGE");
  endtask

  task automatic patrol_off();
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, 32'd0, 1'b0, "patrol off");
    cbr_tb.wait_cycles(PATROL_START);
  endtask

  // Patrol with five votes on one sector, so that a refresh started under
  // its scan swaps before the scan ends. The votes go back to one for the
  // retry, which takes the votes of its own request.
  task automatic patrol_five_votes(input int lsect, input int final_sector, input string tag);
    logic [31:0] value;
    set_range(BANK, lsect, final_sector);
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK | PATROL_RETRIES
                      | (32'd2 << PATROL_CTRL_VOTES_LSB), 1'b0, {tag, " patrol on, five votes"});
    cbr_tb.wait_cycles(INTO_SCAN);
    read_patrol(value, tag);
    cbr_tb.check(value[PATROL_STATUS_SCANNING_LSB] && patrol_sector(value) == lsect, $sformatf(
                 "%s: patrol scans sector %0d (PATROL_STATUS %h)", tag, lsect, value));
  endtask

  // Polls a refresh under a patrol scan to its end. The aborted scan can
  // end only once its request already presented to the bank has been taken,
  // and the repair engine is ahead of the margin BIST, so that end may come
  // after the refresh. Returns the largest retry count seen.
  task automatic watch_held_retry(input int lsect, output int most, output logic [31:0] result,
                                  output longint unsigned end_seen, input string tag);
    logic [31:0]     value;
    logic [31:0]     scan_before;
    logic [31:0]     scan_now;
    longint unsigned start;
    bit              scanning;
    int              retry;
    most = 0;
    read_patrol(value, tag);
    scanning = value[PATROL_STATUS_SCANNING_LSB];
    cbr_tb.trim_read(BIST_STATUS_OFFSET, scan_before, tag);
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(64);
      cbr_tb.trim_read(REFRESH_STATUS_OFFSET, result, tag);
      end_seen = cbr_tb.cycle;
      read_patrol(value, tag);
      cbr_tb.trim_read(BIST_STATUS_OFFSET, scan_now, tag);
      retry = cbr_tb.rf_field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB);
      if (retry > most) most = retry;
      if (result[REFRESH_STATUS_BUSY_LSB]) begin
        cbr_tb.check(patrol_sector(value) == lsect, $sformatf(
                     "%s: patrol stays on sector %0d while the refresh holds it (PATROL_STATUS %h)",
                     tag, lsect, value));
        if (scanning && !value[PATROL_STATUS_SCANNING_LSB]) begin
          cbr_tb.check(scan_now[BIST_STATUS_PATROL_LSB] && cbr_tb.rf_field(
                       scan_now, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB)
                       == BIST_STATUS_STATUS_ABORTED, $sformatf(
                       "%s: only the aborted scan ends while the sector is held (BIST_STATUS %h)",
                       tag, scan_now));
        end
        cbr_tb.check(!(!scanning && value[PATROL_STATUS_SCANNING_LSB])
                     && cbr_tb.rf_field(scan_now, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB)
                        == cbr_tb.rf_field(scan_before, BIST_STATUS_PSECT_MASK,
                                           BIST_STATUS_PSECT_LSB)
                     && cbr_tb.rf_field(scan_now, BIST_STATUS_LOG_COUNT_MASK,
                                        BIST_STATUS_LOG_COUNT_LSB)
                        >= cbr_tb.rf_field(scan_before, BIST_STATUS_LOG_COUNT_MASK,
                                           BIST_STATUS_LOG_COUNT_LSB), $sformatf(
                     "%s: no patrol scan starts while the refresh holds the sector (BIST_STATUS %h, PATROL_STATUS %h)",
                     tag, scan_now, value));
      end
      scanning    = value[PATROL_STATUS_SCANNING_LSB];
      scan_before = scan_now;
    end while (!result[REFRESH_STATUS_DONE_LSB] && cbr_tb.cycle - start < REFRESH_TIMEOUT);
  endtask

  // PATROL_STATUS once the aborted scan has had its time to end and its retry
  // to be requested, counted from a cycle at or after the release
  task automatic read_after_release(input longint unsigned end_seen, output logic [31:0] value,
                                    input string tag);
    longint unsigned bound;
    bound = SETTLE_SPAN + ABORTED_VOTES * (cbr_tb.ref_model.rd_wait + 1) + cbr_tb.ref_model.rd_wait
            + 8 + 2;
    while (cbr_tb.cycle < end_seen + bound) cbr_tb.wait_cycles(1);
    read_patrol(value, tag);
  endtask

  // Polls PATROL_STATUS until the patrol has gone inactive, after an empty
  // range has been written for the next round
  task automatic wait_patrol_inactive(output int most, input string tag);
    logic [31:0]     value;
    longint unsigned start;
    int              retry;
    most  = 0;
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(64);
      read_patrol(value, tag);
      retry = cbr_tb.rf_field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB);
      if (retry > most) most = retry;
    end while (value[PATROL_STATUS_ACTIVE_LSB] && cbr_tb.cycle - start < SCAN_TIMEOUT);
    cbr_tb.check(!value[PATROL_STATUS_ACTIVE_LSB], $sformatf(
                 "%s: patrol inactive after its last round (PATROL_STATUS %h)", tag, value));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    plan_t              plan;
    plan_t              other_plan;
    log_t               log;
    line_t              expected [LINES];
    line_t              user_data;
    logic  [      31:0] value;
    logic  [      31:0] result;
    logic  [      31:0] count_before;
    logic  [      31:0] previous;
    logic  [      31:0] scan_seen;
    logic  [      31:0] commands[$];
    logic  [       9:0] empty    [SPARES];
    int                 queue    [$];
    int                 pulses;
    int                 wrong;
    bit                 refresh_done;
    bit                 user_done;
    bit                 retry_seen;
    longint unsigned    start;
    longint unsigned    end_seen;
    logic  [CODE_W-1:0] target;
    logic  [CODE_W-1:0] cells;
    int                 found;
    int                 most;

    cbr_tb.begin_test("refresh_meets");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) begin
      entries[spare] = '0;
      empty[spare]   = '0;
    end
    entries[RETRY_SPARE] = {2'd1, 8'(RETRY_SECTOR)};
    entries[ERASE_SPARE] = {2'd1, 8'(ERASE_SECTOR)};
    cbr_tb.rf_preload_log(BANK, PSECT_INFO_BASE, 0, 0, 1, entries);
    cbr_tb.rf_preload_log(OTHER_BANK, PSECT_INFO_BASE, 0, 0, 1, empty);
    for (int lsect = QUEUED_SECTOR; lsect <= PROGRAM_SECTOR; lsect += 10) begin
      cbr_tb.preload_sector_random(BANK, lsect, 32'h3E00 + lsect);
    end
    cbr_tb.preload_sector_random(BANK, WAIT_SECTOR, 32'h3E96);
    cbr_tb.preload_sector_random(BANK, CAND_SECTOR, 32'h3EA0);
    cbr_tb.preload_sector_random(BANK, CAND_NEXT, 32'h3EA1);
    cbr_tb.preload_sector_random(BANK, spare_psect(RETRY_SPARE), 32'h3E6E);
    cbr_tb.preload_sector_random(BANK, spare_psect(ERASE_SPARE), 32'h3E83);
    cbr_tb.preload_sector_random(OTHER_BANK, SCAN_SECTOR + 1, 32'h3E79);
    cbr_tb.preload_sector_random(OTHER_BANK, HOLD_SECTOR, 32'h3E5A);

    // Shorter copies at CI length. The holding refresh of bank 1 keeps more
    // lines, because it must outlast the candidate scan and the queue reads.
    for (int lsect = QUEUED_SECTOR; lsect <= PROGRAM_SECTOR; lsect += 10) begin
      cbr_tb.ci_erase_tail(BANK, lsect, CI_LINES);
    end
    cbr_tb.ci_erase_tail(BANK, spare_psect(RETRY_SPARE), CI_LINES);
    cbr_tb.ci_erase_tail(BANK, WAIT_SECTOR, CI_LINES);
    cbr_tb.ci_erase_tail(BANK, CAND_SECTOR, CI_LINES);
    cbr_tb.ci_erase_tail(BANK, CAND_NEXT, CI_LINES);
    cbr_tb.ci_erase_tail(BANK, spare_psect(ERASE_SPARE), CI_LINES);
    cbr_tb.ci_erase_tail(OTHER_BANK, HOLD_SECTOR, CI_HOLD_LINES);

    preload_double(BANK, DROP_SECTOR, 32'h3E52);
    preload_double(BANK, CANDIDATE_SECTOR, 32'h3E51);
    cbr_tb.u_flash.preload_line(BANK, PROGRAM_SECTOR, PROGRAM_LINE, {CODE_W{1'b1}});
    for (int index = 0; index < 4; index++) begin
      cbr_tb.rf_snapshot(BANK, cbr_tb.rf_psect_of(entries, kept[index]), snapshot[index]);
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    log = read_log(BANK);
    check_log(BANK, log, "after boot");
    if (!$test$plusargs("regress")) cbr_tb.disturb_fast_reads();
    cbr_tb.trim_write(DISTURB_THRESHOLD_OFFSET, THRESHOLD, 1'b0, "DISTURB_THRESHOLD");
    cbr_tb.trim_write(IRQ_RAW_OFFSET, '1, 1'b0, "IRQ_RAW clear");

    // Refresh of the candidate's sector: dropped, candidate kept
    scan_sector(BANK, DROP_SECTOR, value, "candidate to drop");
    cbr_tb.check_eq(cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), 1,
                    "scan of the double error ends UNCORRECTABLE");
    cbr_tb.rf_read_counter(BANK, DROP_SECTOR, count_before, "before the drop");
    cbr_tb.rf_start_refresh(BANK, DROP_SECTOR, 1'b0, "drop");
    cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, "drop");
    cbr_tb.check_eq(cbr_tb.rf_status(result), REFRESH_STATUS_STATUS_DROPPED, "refresh DROPPED");
    cbr_tb.rf_read_counter(BANK, DROP_SECTOR, value, "after the drop");
    cbr_tb.check_eq(value, count_before, "a dropped refresh changes no counter");
    cbr_tb.trim_read(PE_CAND_OFFSET + PE_STRIDE * BANK, value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, "candidate kept");
    cbr_tb.check_eq(value & PE_CAND_LSECT_MASK, DROP_SECTOR, "candidate sector kept");
    cbr_tb.trim_read(IRQ_RAW_OFFSET, value, "IRQ_RAW");
    cbr_tb.check_eq(value & (IRQ_RAW_REFRESH_DONE_MASK | IRQ_RAW_REFRESH_FAILED_MASK), 32'd0,
                    "a dropped refresh raises no interrupt");
    cbr_tb.trim_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
    cbr_tb.check_eq(value, 32'd0, "a dropped refresh is not counted");
    log = read_log(BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, entries) && log.next_slot == 1,
                 "a dropped refresh writes no record");
    cbr_tb.trim_write(PE_CAND_OFFSET + PE_STRIDE * BANK, PE_CAND_VALID_MASK, 1'b0, "PE_CAND clear");

    // An issuable candidate goes before the queue head. A refresh of bank 1
    // holds the engine while both become ready.
    start_planned(OTHER_BANK, HOLD_SECTOR, empty, other_plan, "holding refresh");
    scan_sector(BANK, CANDIDATE_SECTOR, value, "candidate");
    cbr_tb.rf_read_lines(BANK, QUEUED_SECTOR, QUEUED_SECTOR, 0, THRESHOLD + 16, "queue reads");
    cbr_tb.rf_read_queue(BANK, queue, "queue");
    cbr_tb.check(queue.size() >= 1 && queue[0] == QUEUED_SECTOR, $sformatf(
                 "queue head is sector %0d (%p)", QUEUED_SECTOR, queue));
    cbr_tb.trim_read(REFRESH_STATUS_OFFSET, result, "holding refresh");
    cbr_tb.check(result[REFRESH_STATUS_BUSY_LSB], "candidate and head ready while the engine is busy");
    cbr_tb.trim_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, 1'b0, "AUTO_REPAIR on");
    cbr_tb.trim_write(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK, 1'b0, "AUTO_REFRESH on");
    cbr_tb.trim_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
    commands.push_back(value);
    start = cbr_tb.cycle;
    while (commands.size() < 3 && cbr_tb.cycle - start < 3 * REFRESH_TIMEOUT) begin
      cbr_tb.wait_cycles(128);
      cbr_tb.trim_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
      if (value != commands[$]) commands.push_back(value);
    end
    cbr_tb.trim_write(DISTURB_CTRL_OFFSET, 32'd0, 1'b0, "AUTO_REFRESH off");
    cbr_tb.check_eq(commands.size(), 3, "two automatic commands after the holding refresh");
    if (commands.size() == 3) begin
      cbr_tb.check_eq(commands[1], REPAIR_CMD_AUTO_MASK | (32'(BANK) << REPAIR_CMD_BANK_LSB)
                      | (32'(CANDIDATE_SECTOR) << REPAIR_CMD_SECT_LSB)
                      | (32'(REPAIR_CTRL_MODE_COPY) << REPAIR_CMD_MODE_LSB), "candidate first");
      cbr_tb.check_eq(commands[2], REPAIR_CMD_AUTO_MASK | REPAIR_CMD_QUEUED_MASK
                      | (32'(BANK) << REPAIR_CMD_BANK_LSB)
                      | (32'(QUEUED_SECTOR) << REPAIR_CMD_SECT_LSB)
                      | (32'(REPAIR_CTRL_MODE_REFRESH) << REPAIR_CMD_MODE_LSB), "queue head next");
    end
    refreshes++;
    plan = plan_refresh(entries, QUEUED_SECTOR, last[BANK]);
    cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, "queued refresh");
    refreshes++;
    check_result(result, plan, BANK, QUEUED_SECTOR, 1'b1, refreshes, "queued refresh");
    last[OTHER_BANK] = other_plan.last;
    last[BANK]       = plan.last;
    cbr_tb.rf_read_queue(BANK, queue, "queue after the refresh");
    cbr_tb.check(!(spare_psect(plan.spare) inside {queue}) && !(QUEUED_SECTOR inside {queue}),
                 $sformatf("spare %0d freed by the refresh and its source left the queue (%p)",
                           plan.spare, queue));
    cbr_tb.trim_write(REPAIR_CFG_OFFSET, 32'd0, 1'b0, "AUTO_REPAIR off");
    log = read_log(BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, plan.entries), {
                 "table after the candidate and the refresh:", cbr_tb.rf_table_text(log.entries)});
    check_log(BANK, log, "after the candidate and the refresh");
    log = read_log(OTHER_BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, other_plan.entries), "bank 1 after its refresh");

    // The patrol passes over the sector that a refresh holds
    set_range(BANK, SKIP_SECTOR, SKIP_SECTOR + 1);
    set_range(OTHER_BANK, 1, 0);
    start_planned(BANK, SKIP_SECTOR, entries, plan, "held from the patrol");
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK | PATROL_RETRIES,
                      1'b0, "patrol on");
    cbr_tb.wait_cycles(PATROL_START);
    read_patrol(value, "patrol beside the refresh");
    cbr_tb.check(value[PATROL_STATUS_SCANNING_LSB] && patrol_sector(value) == SKIP_SECTOR + 1,
                 $sformatf("patrol scans the sector after the held one (PATROL_STATUS %h)", value));
    wait_patrol_scan(SKIP_SECTOR + 1, SCAN_TIMEOUT, value, "beside the refresh");
    patrol_off();
    finish_planned(BANK, SKIP_SECTOR, plan, "held from the patrol");

    // A swap under a patrol scan aborts it, and the retry reads the new place
    set_range(BANK, RETRY_SECTOR, RETRY_SECTOR);
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK | PATROL_RETRIES
                      | (32'd2 << PATROL_CTRL_VOTES_LSB), 1'b0, "patrol on, five votes");
    cbr_tb.wait_cycles(INTO_SCAN);
    read_patrol(value, "patrol on the mapped sector");
    cbr_tb.check(value[PATROL_STATUS_SCANNING_LSB] && patrol_sector(value) == RETRY_SECTOR,
                 "patrol scans the sector to refresh");
    start_planned(BANK, RETRY_SECTOR, entries, plan, "under the patrol");
    cbr_tb.check_eq(plan.place, cbr_tb.RF_MAPPED, "plan: sector on a mapped spare");
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK | PATROL_RETRIES,
                      1'b0, "patrol votes back to one");
    retry_seen = 1'b0;
    previous   = '0;
    scan_seen  = '0;
    start      = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(128);
      read_patrol(value, "retry");
      if (value != previous) cbr_tb.note($sformatf("PATROL_STATUS %h", value));
      previous = value;
      cbr_tb.trim_read(BIST_STATUS_OFFSET, value, "BIST_STATUS");
      if (value != scan_seen) cbr_tb.note($sformatf("BIST_STATUS %h", value));
      scan_seen = value;
      read_patrol(value, "retry");
      if (cbr_tb.rf_field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB) == 1
          && patrol_sector(value) == RETRY_SECTOR) begin
        retry_seen = 1'b1;
      end
      cbr_tb.trim_read(REFRESH_STATUS_OFFSET, result, "under the patrol");
    end while (!(retry_seen && result[REFRESH_STATUS_DONE_LSB])
               && cbr_tb.cycle - start < REFRESH_TIMEOUT);
    cbr_tb.check(retry_seen, "scan aborted by the swap counts one retry");
    finish_planned(BANK, RETRY_SECTOR, plan, "under the patrol");
    wait_patrol_result(spare_psect(plan.spare), SCAN_TIMEOUT, value, "retry");
    cbr_tb.check_eq(cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), 0,
                    "retry scan ends OK on the new spare");
    patrol_off();

    // A register scan start of the sector under refresh is refused. A scan of
    // the same bank would end ABORTED at the swap, so the scan that runs
    // meanwhile is of the other bank.
    start_planned(BANK, SCAN_SECTOR, entries, plan, "scan refused");
    cbr_tb.wait_cycles(PATROL_START);
    cbr_tb.rf_start_scan(BANK, SCAN_SECTOR, 1'b1, "sector under refresh");
    scan_sector(OTHER_BANK, SCAN_SECTOR + 1, value, "other bank");
    cbr_tb.check_eq(cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), 0,
                    "scan of a sector of the other bank runs");
    finish_planned(BANK, SCAN_SECTOR, plan, "scan refused");
    scan_sector(BANK, SCAN_SECTOR, value, "after the refresh");
    cbr_tb.check_eq(cbr_tb.rf_field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB),
                    SCAN_SECTOR, "scan after the refresh reads the main sector");

    // A user program waits for the refresh and lands on the main sector
    cbr_tb.rf_snapshot(BANK, PROGRAM_SECTOR, expected);
    for (int word = 0; word < 4; word++) user_data[32*word+:32] = $urandom();
    start_planned(BANK, PROGRAM_SECTOR, entries, plan, "program waits");
    start = cbr_tb.cycle;
    while (cbr_tb.rf_prog_starts[BANK][spare_psect(plan.spare)] < 50
           && cbr_tb.cycle - start < REFRESH_TIMEOUT) begin
      cbr_tb.wait_cycles(64);
    end
    cbr_tb.trim_write(PE_ADDR_OFFSET, (32'(PROGRAM_SECTOR) << PE_ADDR_SECT_LSB) | PROGRAM_LINE, 1'b0,
                      "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      cbr_tb.trim_write(PE_DATA_OFFSET + 12'(4 * word), user_data[32*word+:32], 1'b0, "PE_DATA");
    end
    cbr_tb.trim_write(PE_CTRL_OFFSET, PE_CTRL_START_MASK, 1'b0, "user program");
    refresh_done = 1'b0;
    user_done    = 1'b0;
    pulses       = 0;
    wrong        = 0;
    start        = cbr_tb.cycle;
    while (!user_done && cbr_tb.cycle - start < REFRESH_TIMEOUT) begin
      cbr_tb.wait_cycles(64);
      cbr_tb.trim_read(REFRESH_STATUS_OFFSET, result, "program waits");
      if (result[REFRESH_STATUS_DONE_LSB] && !refresh_done) begin
        refresh_done = 1'b1;
        pulses = cbr_tb.rf_prog_starts[BANK][PROGRAM_SECTOR];
        wrong  = cbr_tb.rf_prog_starts[BANK][spare_psect(plan.spare)];
      end
      cbr_tb.trim_read(PE_STATUS_OFFSET, value, "PE_STATUS");
      user_done = value[PE_STATUS_DONE_LSB];
      if (user_done) cbr_tb.check(refresh_done, "user program ends after the refresh");
    end
    cbr_tb.check(user_done, "user program ended");
    cbr_tb.check_eq(cbr_tb.rf_field(value, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB),
                    PE_STATUS_STATUS_OK, "user program status");
    cbr_tb.check(cbr_tb.rf_prog_starts[BANK][PROGRAM_SECTOR] > pulses,
                 "user program pulses the main sector after the refresh");
    cbr_tb.check_eq(cbr_tb.rf_prog_starts[BANK][spare_psect(plan.spare)], wrong,
                    "no program of the borrowed spare after the refresh");
    finish_planned(BANK, PROGRAM_SECTOR, plan, "program waits");
    expected[PROGRAM_LINE] = user_data;
    cbr_tb.rf_check_sector(BANK, PROGRAM_SECTOR, expected, "programmed sector");

    // A user erase waits for the refresh and erases the new spare
    start_planned(BANK, ERASE_SECTOR, entries, plan, "erase waits");
    cbr_tb.check_eq(plan.place, cbr_tb.RF_MAPPED, "plan: sector on a mapped spare");
    start = cbr_tb.cycle;
    while (cbr_tb.rf_prog_starts[BANK][spare_psect(plan.spare)] < 50
           && cbr_tb.cycle - start < REFRESH_TIMEOUT) begin
      cbr_tb.wait_cycles(64);
    end
    cbr_tb.trim_write(PE_ADDR_OFFSET, 32'(ERASE_SECTOR) << PE_ADDR_SECT_LSB, 1'b0, "PE_ADDR");
    cbr_tb.trim_write(PE_CTRL_OFFSET, PE_CTRL_START_MASK | PE_CTRL_OP_MASK, 1'b0, "user erase");
    refresh_done = 1'b0;
    user_done    = 1'b0;
    start        = cbr_tb.cycle;
    while (!user_done && cbr_tb.cycle - start < REFRESH_TIMEOUT) begin
      cbr_tb.wait_cycles(64);
      cbr_tb.trim_read(REFRESH_STATUS_OFFSET, result, "erase waits");
      if (result[REFRESH_STATUS_DONE_LSB] && !refresh_done) begin
        refresh_done = 1'b1;
        pulses = cbr_tb.rf_erase_rises[BANK][spare_psect(plan.spare)];
        wrong  = cbr_tb.rf_erase_rises[BANK][spare_psect(ERASE_SPARE)];
      end
      cbr_tb.trim_read(PE_STATUS_OFFSET, value, "PE_STATUS");
      user_done = value[PE_STATUS_DONE_LSB];
      if (user_done) cbr_tb.check(refresh_done, "user erase ends after the refresh");
    end
    cbr_tb.check(user_done, "user erase ended");
    cbr_tb.check_eq(cbr_tb.rf_field(value, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB),
                    PE_STATUS_STATUS_OK, "user erase status");
    cbr_tb.check(cbr_tb.rf_erase_rises[BANK][spare_psect(plan.spare)] > pulses,
                 "user erase pulses the new spare after the refresh");
    cbr_tb.check_eq(cbr_tb.rf_erase_rises[BANK][spare_psect(ERASE_SPARE)], wrong,
                    "no erase of the old spare after the refresh");
    finish_planned(BANK, ERASE_SECTOR, plan, "erase waits");
    for (int line = 0; line < LINES; line++) expected[line] = '1;
    cbr_tb.rf_check_sector(BANK, ERASE_SECTOR, expected, "erased sector");

    // Data of the other refreshed sectors
    for (int index = 0; index < 4; index++) begin
      cbr_tb.rf_check_sector(BANK, kept[index], snapshot[index], $sformatf("sector %0d",
                                                                           kept[index]));
    end
    cbr_tb.rf_read_lines(OTHER_BANK, HOLD_SECTOR, HOLD_SECTOR, 0, LINES, "bank 1 sector");

    // A main-sector refresh under a patrol scan swaps twice. The first swap
    // aborts the scan, and its counted retry waits until the refresh ends,
    // so the second swap finds no scan to abort. An empty range for the next
    // round stops the patrol after the retry, so that its result stays.
    patrol_five_votes(WAIT_SECTOR, WAIT_SECTOR, "held retry");
    start_planned(BANK, WAIT_SECTOR, entries, plan, "held retry");
    cbr_tb.check_eq(plan.place, cbr_tb.RF_MAIN, "plan: held retry sector on its main sector");
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK | PATROL_RETRIES,
                      1'b0, "held retry, votes back to one");
    watch_held_retry(WAIT_SECTOR, most, result, end_seen, "held retry");
    read_after_release(end_seen, value, "held retry");
    cbr_tb.check(value[PATROL_STATUS_SCANNING_LSB] && patrol_sector(value) == WAIT_SECTOR
                 && cbr_tb.rf_field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB) == 1,
                 $sformatf("held retry: the counted retry runs soon after the release (PATROL_STATUS %h)",
                           value));
    finish_planned(BANK, WAIT_SECTOR, plan, "held retry");
    retry_seen = 1'b0;
    start      = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(64);
      read_patrol(value, "held retry");
      found = cbr_tb.rf_field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB);
      if (found > most) most = found;
      retry_seen = found == 1 && value[PATROL_STATUS_SCANNING_LSB]
                   && patrol_sector(value) == WAIT_SECTOR;
    end while (!retry_seen && cbr_tb.cycle - start < SCAN_TIMEOUT);
    cbr_tb.check(retry_seen, $sformatf(
                 "held retry: the scan after the refresh is one counted retry (PATROL_STATUS %h)",
                 value));
    set_range(BANK, 1, 0);
    wait_patrol_inactive(found, "held retry");
    if (found > most) most = found;
    cbr_tb.check_eq(most, 1, "held retry: the second swap aborts no retry scan");
    cbr_tb.trim_read(BIST_STATUS_OFFSET, value, "held retry");
    cbr_tb.check(value[BIST_STATUS_PATROL_LSB] && cbr_tb.rf_field(
                 value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == WAIT_SECTOR
                 && cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB) == 0,
                 $sformatf("held retry: the retry scans the main sector after the refresh, OK (BIST_STATUS %h)",
                           value));
    cbr_tb.trim_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    cbr_tb.check_eq(value, 32'd0, "held retry: no sector skipped after retries");
    patrol_off();

    // The same refresh with a double error in its copy back leaves the
    // sector on the spare as the repair candidate, with one swap. The retry
    // waiting for the hold is then skipped, and the patrol scans the next
    // sector in its last round.
    cbr_tb.rf_snapshot(BANK, CAND_SECTOR, expected);
    target = cbr_tb.ref_model.encode(expected[DRIFT_LINE]);
    plan   = plan_refresh(entries, CAND_SECTOR, last[BANK]);
    cells  = '0;
    found  = 0;
    for (int index = 0; index < CODE_W && found < 2; index++) begin
      if (!target[index]) begin
        cells[index] = 1'b1;
        found++;
      end
    end
    cbr_tb.u_flash.set_drift(BANK, spare_psect(plan.spare), DRIFT_LINE, cells, 100.0,
                             cbr_tb.ref_model.nominal_code(BANK), 1);
    cbr_tb.trim_read(PE_CAND_OFFSET + PE_STRIDE * BANK, value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b0, "no candidate before the copy back error");
    patrol_five_votes(CAND_SECTOR, CAND_NEXT, "candidate retry");
    start_planned(BANK, CAND_SECTOR, entries, plan, "candidate retry");
    cbr_tb.check_eq(plan.place, cbr_tb.RF_MAIN, "plan: candidate retry sector on its main sector");
    cbr_tb.trim_write(PATROL_CTRL_OFFSET, PATROL_CTRL_ENABLE_MASK | PATROL_CTRL_START_NOW_MASK | PATROL_RETRIES,
                      1'b0, "candidate retry, votes back to one");
    watch_held_retry(CAND_SECTOR, most, result, end_seen, "candidate retry");
    read_after_release(end_seen, value, "candidate retry");
    cbr_tb.check(value[PATROL_STATUS_SCANNING_LSB] && patrol_sector(value) == CAND_NEXT
                 && cbr_tb.rf_field(value, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB) == 0,
                 $sformatf("candidate retry: the candidate is skipped soon after the release (PATROL_STATUS %h)",
                           value));
    set_range(BANK, 1, 0);
    cbr_tb.check_eq(cbr_tb.rf_status(result), REFRESH_STATUS_STATUS_UNCORRECTABLE,
                    "candidate retry: refresh ends UNCORRECTABLE in the copy back");
    cbr_tb.check_eq(cbr_tb.u_flash.drift_fired[BANK], 1, "candidate retry: drift seen by the copy back");
    cbr_tb.trim_read(PE_CAND_OFFSET + PE_STRIDE * BANK, value, "PE_CAND");
    cbr_tb.check(value[PE_CAND_VALID_LSB] && (value & PE_CAND_LSECT_MASK) == CAND_SECTOR,
                 $sformatf("candidate retry: sector is the candidate (PE_CAND %h)", value));
    log = read_log(BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, plan.middle), {
                 "candidate retry: left on the spare in state 3:", cbr_tb.rf_table_text(log.entries)});
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(64);
      read_patrol(previous, "candidate retry");
      found = cbr_tb.rf_field(previous, PATROL_STATUS_RETRY_MASK, PATROL_STATUS_RETRY_LSB);
      if (found > most) most = found;
      cbr_tb.trim_read(BIST_STATUS_OFFSET, value, "candidate retry");
      cbr_tb.check(!(value[BIST_STATUS_PATROL_LSB] && cbr_tb.rf_field(
                   value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == spare_psect(plan.spare)),
                   "candidate retry: no patrol scan of the candidate after the hold");
    end while (previous[PATROL_STATUS_ACTIVE_LSB] && cbr_tb.cycle - start < SCAN_TIMEOUT);
    cbr_tb.check(!previous[PATROL_STATUS_ACTIVE_LSB], $sformatf(
                 "candidate retry: patrol inactive after its last round (PATROL_STATUS %h)", previous));
    cbr_tb.check(most <= 1, $sformatf("candidate retry: no retry scan is aborted (RETRY up to %0d)",
                                      most));
    cbr_tb.check(value[BIST_STATUS_PATROL_LSB]
                 && cbr_tb.rf_field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB) == CAND_NEXT
                 && cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB) == 0,
                 $sformatf("candidate retry: the next sector scans OK (BIST_STATUS %h)", value));
    cbr_tb.trim_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    cbr_tb.check_eq(value, 32'd0, "candidate retry: a candidate skip is no retry skip");
    patrol_off();

    cbr_tb.finish();
  end

endmodule
