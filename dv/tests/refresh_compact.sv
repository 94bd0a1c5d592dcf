// =============================================================================
// refresh_compact.sv : refresh records that compact the log, with resets
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int FILLER_SECTOR = 130;
  localparam int FILLER_LINES = 8;
  localparam int FIRST_SECTOR = 140;
  localparam int SECOND_SECTOR = 141;
  localparam int MAPPED_SECTOR = 150;
  localparam int MAPPED_SPARE = 6;
  localparam int OTHER_SECTOR = 151;
  localparam int OTHER_SPARE = 7;
  localparam int MAX_REFRESHES = 40;
  localparam int CI_REFRESHES = 2;
  localparam int CI_BLANK_SLOTS = 8;
  localparam int CI_WRITTEN_LINES = 64;
  localparam int INTO_PULSE = 200;
  localparam int CUT_TIMEOUT = 3_000_000;
  localparam int REFRESH_TIMEOUT = 3_000_000;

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
  // State of bank 0
  // ---------------------------------------------------------------------------
  int         sectors [5] = '{FILLER_SECTOR, FIRST_SECTOR, SECOND_SECTOR, MAPPED_SECTOR, OTHER_SECTOR};
  line_t      source  [5][LINES];
  logic [9:0] entries [SPARES];
  int         last = SPARES - 1;
  int         count = 0;
  int         compactions = 0;

  task automatic check_data(input string tag);
    for (int index = 0; index < 5; index++) begin
      cbr_tb.rf_check_sector(BANK, sectors[index], source[index], $sformatf("%s sector %0d", tag,
                                                                            sectors[index]));
    end
  endtask

  // Boot after a reset: the log in the cells gives the mapping, which must
  // be one of the allowed tables, and the design shows it
  task automatic boot(input logic [9:0] first[SPARES], input logic [9:0] second[SPARES],
                      output log_t log, input string tag);
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    log = read_log(BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, first)
                 || cbr_tb.rf_same_table(log.entries, second), {
                 tag, ": mapping named by the last committed record:",
                 cbr_tb.rf_table_text(log.entries)});
    check_log(BANK, log, tag);
    check_data(tag);
    entries = log.entries;
    last    = SPARES - 1;
    count   = 0;
  endtask

  // Refresh to its end against its plan and the log
  task automatic refresh(input int lsect, input string tag);
    plan_t       plan;
    log_t        before_log;
    log_t        log;
    logic [31:0] result;
    logic [31:0] value;
    int          written;
    before_log = read_log(BANK);
    plan = plan_refresh(entries, lsect, last);
    cbr_tb.rf_start_refresh(BANK, lsect, 1'b0, tag);
    cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, tag);
    count++;
    check_result(result, plan, BANK, lsect, 1'b0, count, tag);
    cbr_tb.rf_read_counter(BANK, plan.source, value, tag);
    cbr_tb.check_eq(value, 32'd0, {tag, ": counter of the source cleared at the end"});
    cbr_tb.rf_read_counter(BANK, cbr_tb.rf_psect_of(plan.entries, lsect), value, tag);
    cbr_tb.check_eq(value, 32'd0, {tag, ": counter of the sector written cleared at the end"});
    last    = plan.last;
    entries = plan.entries;
    log     = read_log(BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, plan.entries), {
                 tag, ": table after the refresh:", cbr_tb.rf_table_text(log.entries)});
    cbr_tb.check_eq(log.seq, (before_log.seq + plan.records) & 12'hFFF, {tag, ": sequence number"});
    if (log.active != before_log.active) begin
      compactions++;
      written = before_log.next_slot + plan.records - LOG_SLOTS;
      cbr_tb.check_eq(log.next_slot, written, {tag, ": records after the compaction"});
      cbr_tb.note($sformatf("%s compacted into sector %0d", tag, log.active));
    end else begin
      cbr_tb.check_eq(log.next_slot, before_log.next_slot + plan.records, {tag, ": next slot"});
    end
    check_log(BANK, log, tag);
    for (int index = 0; index < 5; index++) begin
      if (sectors[index] == lsect) cbr_tb.rf_check_sector(BANK, lsect, source[index], {tag, " data"});
    end
  endtask

  // At CI length the log is filled after the first refreshes by committed
  // records written through the backdoor, up to a few blank slots before its
  // end, and the design boots from them
  task automatic fill_by_records(input string tag);
    log_t log;
    log = read_log(BANK);
    if (log.next_slot < LOG_SLOTS - CI_BLANK_SLOTS) begin
      cbr_tb.rf_preload_log(BANK, log.active, log.next_slot, LOG_SLOTS - CI_BLANK_SLOTS - 1,
                            log.seq + 1, log.entries);
      cbr_tb.reset_dut();
      boot(entries, entries, log, {tag, " after the backdoor records"});
    end
  endtask

  // Refreshes of the filler sector, two records each, until the active log
  // has exactly one blank slot left or a compaction was made
  task automatic fill_by_refreshes(input bit until_compaction, input string tag);
    int made;
    int compactions_before;
    int errors;
    made               = 0;
    compactions_before = compactions;
    while (made < MAX_REFRESHES && (until_compaction ? compactions == compactions_before
                                                     : read_log(BANK).next_slot < LOG_SLOTS - 2)) begin
      if (made == CI_REFRESHES && !cbr_tb.tb_regress()) fill_by_records(tag);
      errors = cbr_tb.errors;
      refresh(FILLER_SECTOR, $sformatf("%s %0d", tag, made + 1));
      made++;
      if (cbr_tb.errors != errors) break;
    end
    if (!until_compaction) begin
      if (read_log(BANK).next_slot == LOG_SLOTS - 2) refresh(OTHER_SECTOR, {tag, " one record"});
      cbr_tb.check_eq(read_log(BANK).next_slot, LOG_SLOTS - 1, {tag, ": one blank slot left"});
    end
    cbr_tb.note($sformatf("%s: %0d refreshes", tag, made));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic  [9:0] old_table[SPARES];
    plan_t       plan;
    log_t        log;
    int          pulses;
    int          compact_psect;
    longint      start;
    bit          reached;

    cbr_tb.begin_test("refresh_compact");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[MAPPED_SPARE] = {2'd1, 8'(MAPPED_SECTOR)};
    entries[OTHER_SPARE]  = {2'd1, 8'(OTHER_SECTOR)};
    cbr_tb.rf_preload_log(BANK, PSECT_INFO_BASE, 0, 0, 1, entries);
    cbr_tb.preload_sector_random(BANK, FIRST_SECTOR, 32'hC140);
    cbr_tb.preload_sector_random(BANK, SECOND_SECTOR, 32'hC141);
    cbr_tb.preload_sector_random(BANK, spare_psect(MAPPED_SPARE), 32'hC150);
    cbr_tb.preload_sector_random(BANK, spare_psect(OTHER_SPARE), 32'hC151);
    cbr_tb.ci_erase_tail(BANK, FIRST_SECTOR, CI_WRITTEN_LINES);
    cbr_tb.ci_erase_tail(BANK, SECOND_SECTOR, CI_WRITTEN_LINES);
    cbr_tb.ci_erase_tail(BANK, spare_psect(MAPPED_SPARE), CI_WRITTEN_LINES);
    cbr_tb.ci_erase_tail(BANK, spare_psect(OTHER_SPARE), CI_WRITTEN_LINES);

    // A filler sector of few written lines makes a refresh short
    cbr_tb.preload_sector_random(BANK, FILLER_SECTOR, 32'hC130);
    for (int line = FILLER_LINES; line < LINES; line++) begin
      cbr_tb.u_flash.preload_line(BANK, FILLER_SECTOR, line, {CODE_W{1'b1}});
    end
    for (int index = 0; index < 5; index++) begin
      cbr_tb.rf_snapshot(BANK, cbr_tb.rf_psect_of(entries, sectors[index]), source[index]);
    end
    cbr_tb.reset_dut();
    boot(entries, entries, log, "first boot");
    cbr_tb.check_eq(log.next_slot, 1, "first boot: next slot");

    // First compaction by refreshes alone
    fill_by_refreshes(1'b1, "first log");
    cbr_tb.check_eq(compactions, 1, "one compaction into sector 265");

    // Reset in the compaction erase: the old sector stays active
    fill_by_refreshes(1'b0, "second log");
    refresh(MAPPED_SECTOR, "last slot");
    compact_psect = read_log(BANK).active == PSECT_INFO_BASE ? PSECT_INFO_BASE + 1
                                                              : PSECT_INFO_BASE;
    pulses = cbr_tb.rf_erase_rises[BANK][compact_psect];
    cbr_tb.rf_start_refresh(BANK, FIRST_SECTOR, 1'b0, "cut in the erase");
    start = cbr_tb.cycle;
    reached = 1'b0;
    while (!reached && cbr_tb.cycle - start < CUT_TIMEOUT) begin
      cbr_tb.wait_cycles(1);
      reached = cbr_tb.rf_erase_rises[BANK][compact_psect] > pulses;
    end
    cbr_tb.check(reached, "compaction erase reached");
    cbr_tb.wait_cycles(INTO_PULSE);
    cbr_tb.reset_dut();
    boot(entries, entries, log, "after the cut in the compaction erase");
    cbr_tb.check(log.active != compact_psect, "old sector still active");
    cbr_tb.check_eq(log.next_slot, LOG_SLOTS, "old log full");

    // The same refresh again compacts with its first record
    refresh(FIRST_SECTOR, "again");
    cbr_tb.check_eq(compactions, 2, "second compaction");

    // Reset in copy 1 of the compaction record: either table
    fill_by_refreshes(1'b0, "third log");
    refresh(OTHER_SECTOR, "last slot");
    old_table     = entries;
    plan          = plan_refresh(entries, MAPPED_SECTOR, last);
    compact_psect = read_log(BANK).active == PSECT_INFO_BASE ? PSECT_INFO_BASE + 1
                                                              : PSECT_INFO_BASE;
    pulses        = cbr_tb.rf_info_pulses[BANK];
    cbr_tb.rf_start_refresh(BANK, MAPPED_SECTOR, 1'b0, "cut in the compaction record");
    start = cbr_tb.cycle;
    reached = 1'b0;
    while (!reached && cbr_tb.cycle - start < CUT_TIMEOUT) begin
      cbr_tb.wait_cycles(1);
      reached = cbr_tb.rf_info_pulses[BANK] > pulses && cbr_tb.rf_info_psect[BANK] == compact_psect
             && cbr_tb.rf_info_line[BANK] / LOG_SLOTS == 1;
    end
    cbr_tb.check(reached, "copy 1 of the compaction record reached");
    cbr_tb.wait_cycles(20);
    cbr_tb.reset_dut();
    boot(old_table, plan.entries, log, "after the cut in the compaction record");
    if (log.active == compact_psect) compactions++;

    // Later refreshes continue on whichever log the boot kept
    refresh(SECOND_SECTOR, "after the cut");
    cbr_tb.reset_dut();
    boot(entries, entries, log, "last boot");
    cbr_tb.check(compactions >= 3, "three compactions made");
    cbr_tb.measure("refresh_compact_compactions", compactions);

    cbr_tb.finish();
  end

endmodule
