// =============================================================================
// refresh_rec_error.sv : queued refreshes beside a bank with its record error
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int ERROR_BANK = 0;
  localparam int OPEN_BANK = 1;
  localparam int CANDIDATE_SECTOR = 50;
  localparam int BAD_LINE = 300;
  localparam int READ_SECTOR = 20;
  localparam int FIRST_SECTOR = 60;
  localparam int SECOND_SECTOR = 61;
  localparam int THRESHOLD = 64;
  localparam int READS = 80;
  localparam int STUCK_LINE = 300;
  localparam int STUCK_BIT = 5;
  localparam int SCAN_TIMEOUT = 2_000_000;
  localparam int REFRESH_TIMEOUT = 6_000_000;
  localparam int QUIET_CYCLES = 300_000;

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

  function automatic int queue_count(input logic [31:0] value, input int bank);
    return bank == 0 ? cbr_tb.rf_field(value, DISTURB_QUEUE_COUNT0_MASK, DISTURB_QUEUE_COUNT0_LSB)
                     : cbr_tb.rf_field(value, DISTURB_QUEUE_COUNT1_MASK, DISTURB_QUEUE_COUNT1_LSB);
  endfunction

  function automatic int pulses(input int bank);
    int total;
    total = 0;
    for (int psect = 0; psect <= PSECT_LAST; psect++) begin
      total += cbr_tb.rf_prog_starts[bank][psect] + cbr_tb.rf_erase_rises[bank][psect];
    end
    return total;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic  [       9:0] empty         [SPARES];
    logic  [DATA_W-1:0] junk;
    logic  [CODE_W-1:0] codeword;
    logic  [CODE_W-1:0] cells;
    line_t              first_data    [ LINES];
    line_t              second_data   [ LINES];
    log_t               error_log;
    log_t               log;
    plan_t              first_plan;
    plan_t              second_plan;
    logic  [      31:0] value;
    logic  [      31:0] result;
    int                 error_queue   [$];
    int                 queue         [$];
    int                 error_pulses;
    int                 ended;
    int                 freed;
    int                 spare_reads   [2];
    longint unsigned    start;

    cbr_tb.begin_test("refresh_rec_error");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) empty[spare] = '0;

    // Bank 0: full log whose top slot holds no record, so the boot rewrite
    // compacts, and a stuck cell of sector 265 fails the compaction erase
    cbr_tb.rf_preload_log(ERROR_BANK, PSECT_INFO_BASE, 0, LOG_SLOTS - 2, 1, empty);
    for (int word = 0; word < 4; word++) junk[32*word+:32] = $urandom();
    codeword = cbr_tb.ref_model.encode(junk);
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      cbr_tb.u_flash.preload_line(ERROR_BANK, PSECT_INFO_BASE, LOG_SLOTS * copy + LOG_SLOTS - 1,
                                  codeword);
    end
    cbr_tb.u_flash.stick_cell(ERROR_BANK, PSECT_INFO_BASE + 1, STUCK_LINE, STUCK_BIT, 200.0);
    cbr_tb.preload_sector_random(ERROR_BANK, CANDIDATE_SECTOR, 32'h6E50);
    cbr_tb.ci_erase_tail(ERROR_BANK, CANDIDATE_SECTOR, 320);
    codeword = cbr_tb.u_flash.read_ideal(ERROR_BANK, CANDIDATE_SECTOR, BAD_LINE, 128);
    codeword[3] = ~codeword[3];
    codeword[70] = ~codeword[70];
    cbr_tb.u_flash.preload_line(ERROR_BANK, CANDIDATE_SECTOR, BAD_LINE, codeword);
    cbr_tb.preload_sector_random(ERROR_BANK, READ_SECTOR, 32'h6E20);
    cbr_tb.ci_erase_tail(ERROR_BANK, READ_SECTOR, 64);

    // Bank 1: one record, two sectors to refresh
    cbr_tb.rf_preload_log(OPEN_BANK, PSECT_INFO_BASE, 0, 0, 1, empty);
    cbr_tb.preload_sector_random(OPEN_BANK, FIRST_SECTOR, 32'h6E60);
    cbr_tb.ci_erase_tail(OPEN_BANK, FIRST_SECTOR, 64);
    cbr_tb.preload_sector_random(OPEN_BANK, SECOND_SECTOR, 32'h6E61);
    cbr_tb.ci_erase_tail(OPEN_BANK, SECOND_SECTOR, 64);
    cbr_tb.rf_snapshot(OPEN_BANK, FIRST_SECTOR, first_data);
    cbr_tb.rf_snapshot(OPEN_BANK, SECOND_SECTOR, second_data);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cells = cbr_tb.ref_model.read_cells(ERROR_BANK, PSECT_INFO_BASE + 1, STUCK_LINE,
                                        cbr_tb.ref_model.ev_code(ERROR_BANK));
    cbr_tb.check_eq(cells[STUCK_BIT], 1'b0, "model: stuck cell fails the erase verify");
    cbr_tb.trim_read(REC_STATE_OFFSET, value, "REC_STATE bank 0");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b1, "bank 0 boots with its record error");
    cbr_tb.check_eq(value[REC_STATE_ACTIVE_LSB], 1'b0, "bank 0 keeps sector 264");
    error_log = read_log(ERROR_BANK);
    cbr_tb.check_eq(error_log.next_slot, LOG_SLOTS, "model: bank 0 log full");
    log = read_log(OPEN_BANK);
    check_log(OPEN_BANK, log, "bank 1 after boot");
    cbr_tb.trim_read(REC_STATE_OFFSET + REC_STRIDE, value, "REC_STATE bank 1");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b0, "bank 1 without a record error");

    // Settings, and a manual refresh of the error bank is refused
    cbr_tb.trim_write(DISTURB_THRESHOLD_OFFSET, THRESHOLD, 1'b0, "DISTURB_THRESHOLD");
    cbr_tb.trim_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, 1'b0, "AUTO_REPAIR on");
    cbr_tb.rf_start_refresh(ERROR_BANK, READ_SECTOR, 1'b1, "bank 0 manual");

    // A candidate of bank 0 that can never issue
    cbr_tb.rf_start_scan(ERROR_BANK, CANDIDATE_SECTOR, 1'b0, "candidate");
    cbr_tb.rf_wait_scan(SCAN_TIMEOUT, value, "candidate");
    cbr_tb.check_eq(cbr_tb.rf_field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), 1,
                    "scan of the double error ends UNCORRECTABLE");
    cbr_tb.trim_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, 1'b0, "scan release");
    cbr_tb.trim_read(PE_CAND_OFFSET + PE_STRIDE * ERROR_BANK, value, "PE_CAND bank 0");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, "bank 0 candidate valid");
    cbr_tb.check_eq(value & PE_CAND_LSECT_MASK, CANDIDATE_SECTOR, "bank 0 candidate sector");
    cbr_tb.check_eq(cbr_tb.rf_field(value, PE_CAND_KIND_MASK, PE_CAND_KIND_LSB),
                    PE_CAND_KIND_SCAN_UNCORRECTABLE, "bank 0 candidate kind");

    // Counts past the threshold in both banks
    cbr_tb.rf_read_lines(ERROR_BANK, READ_SECTOR, READ_SECTOR, 0, READS, "bank 0 reads");
    cbr_tb.rf_read_lines(OPEN_BANK, FIRST_SECTOR, FIRST_SECTOR, 0, READS, "bank 1 first reads");
    cbr_tb.rf_read_lines(OPEN_BANK, SECOND_SECTOR, SECOND_SECTOR, 0, READS, "bank 1 second reads");
    cbr_tb.rf_read_counter(OPEN_BANK, FIRST_SECTOR, value, "first sector");
    cbr_tb.check_eq(value, DISTURB_COUNT_PENDING_MASK | READS, "first sector count and pending");
    cbr_tb.rf_read_counter(ERROR_BANK, READ_SECTOR, value, "bank 0 sector");
    cbr_tb.check_eq(value, DISTURB_COUNT_PENDING_MASK | READS, "bank 0 sector count and pending");
    cbr_tb.rf_read_queue(OPEN_BANK, queue, "bank 1 queue");
    cbr_tb.check(queue.size() == 2 && queue[0] == FIRST_SECTOR && queue[1] == SECOND_SECTOR,
                 $sformatf("bank 1 queue holds both sectors in order (%p)", queue));
    cbr_tb.rf_read_queue(ERROR_BANK, error_queue, "bank 0 queue");
    cbr_tb.check(READ_SECTOR inside {error_queue}, $sformatf("bank 0 queue holds sector %0d (%p)",
                                                            READ_SECTOR, error_queue));
    cbr_tb.trim_read(REPAIR_STATUS_OFFSET, value, "REPAIR_STATUS");
    cbr_tb.check_eq(value, 32'd0, "the candidate of bank 0 was never issued");

    // Automatic refresh: bank 1 runs both, bank 0 nothing
    first_plan  = plan_refresh(log.entries, FIRST_SECTOR, SPARES - 1);
    second_plan = plan_refresh(first_plan.entries, SECOND_SECTOR, first_plan.last);
    error_pulses = pulses(ERROR_BANK);
    cbr_tb.trim_write(DISTURB_CTRL_OFFSET, DISTURB_CTRL_AUTO_REFRESH_MASK, 1'b0, "AUTO_REFRESH on");
    start = cbr_tb.cycle;
    ended = 0;
    do begin
      cbr_tb.wait_cycles(256);
      cbr_tb.trim_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
      if (value > ended) begin
        ended = int'(value);
        cbr_tb.rf_read_queue(OPEN_BANK, queue, "bank 1 queue after a refresh");
        freed = ended == 1 ? first_plan.spare : second_plan.spare;
        cbr_tb.check(!(spare_psect(freed) inside {queue}), $sformatf(
                     "refresh %0d: spare %0d that it freed left the queue (%p)", ended, freed,
                     queue));
        spare_reads[ended-1] = cbr_tb.rf_strobes[OPEN_BANK][spare_psect(freed)];
      end
    end while (value < 2 && cbr_tb.cycle - start < REFRESH_TIMEOUT);
    cbr_tb.check_eq(value, 32'd2, "two refreshes of bank 1 ended OK");
    cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, "second refresh");
    cbr_tb.rf_check_result(result, second_plan.status, second_plan.spare, second_plan.retired,
                           second_plan.source, OPEN_BANK, SECOND_SECTOR, 1'b1, 2, "second refresh");
    cbr_tb.trim_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
    cbr_tb.check_eq(value, REPAIR_CMD_AUTO_MASK | REPAIR_CMD_QUEUED_MASK
                    | (32'(OPEN_BANK) << REPAIR_CMD_BANK_LSB)
                    | (32'(SECOND_SECTOR) << REPAIR_CMD_SECT_LSB)
                    | (32'(REPAIR_CMD_MODE_REFRESH) << REPAIR_CMD_MODE_LSB), "REPAIR_CMD");
    for (int index = 0; index < 2; index++) begin
      freed = index == 0 ? first_plan.spare : second_plan.spare;
      cbr_tb.check_eq(cbr_tb.rf_strobes[OPEN_BANK][spare_psect(freed)], spare_reads[index],
                      $sformatf("no read of freed spare %0d after its refresh", freed));
    end
    cbr_tb.trim_read(DISTURB_QUEUE_OFFSET, value, "DISTURB_QUEUE");
    cbr_tb.check_eq(queue_count(value, OPEN_BANK), 0, "bank 1 queue empty");

    // Bank 0 stays untouched while bank 1 is idle
    cbr_tb.wait_cycles(QUIET_CYCLES);
    cbr_tb.check_eq(pulses(ERROR_BANK), error_pulses, "no pulse in bank 0");
    cbr_tb.rf_read_queue(ERROR_BANK, queue, "bank 0 queue after");
    cbr_tb.check(queue == error_queue, $sformatf("bank 0 queue unchanged (%p)", queue));
    cbr_tb.trim_read(PE_CAND_OFFSET + PE_STRIDE * ERROR_BANK, value, "PE_CAND bank 0");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, "bank 0 candidate still valid");
    cbr_tb.trim_read(REFRESH_LAST_OFFSET, value, "REFRESH_LAST");
    cbr_tb.check_eq(value[REFRESH_LAST_BANK_LSB], OPEN_BANK != 0, "no refresh of bank 0 ended");
    cbr_tb.trim_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
    cbr_tb.check_eq(value, 32'd2, "no further refresh");
    log = read_log(ERROR_BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, error_log.entries) && log.seq == error_log.seq,
                 "bank 0 log unchanged");
    cbr_tb.trim_read(REC_STATE_OFFSET, value, "REC_STATE bank 0");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b1, "bank 0 record error stays");

    // Bank 1 after its two refreshes
    log = read_log(OPEN_BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, second_plan.entries), {
                 "bank 1 table after the refreshes:", cbr_tb.rf_table_text(log.entries)});
    cbr_tb.check_eq(log.next_slot, 5, "bank 1: four records");
    check_log(OPEN_BANK, log, "bank 1 after the refreshes");
    cbr_tb.rf_check_sector(OPEN_BANK, FIRST_SECTOR, first_data, "first sector data");
    cbr_tb.rf_check_sector(OPEN_BANK, SECOND_SECTOR, second_data, "second sector data");

    cbr_tb.finish();
  end

endmodule
