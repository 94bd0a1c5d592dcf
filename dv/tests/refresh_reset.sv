// =============================================================================
// refresh_reset.sv : system reset in every phase of a main-sector refresh
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 40;
  localparam int FREE_SPARE = 2;
  localparam int PHASES = 13;
  localparam int INTO_PULSE = 200;
  localparam int READS_IN = 200;
  localparam int PHASE_TIMEOUT = 3_000_000;
  localparam int REFRESH_TIMEOUT = 3_000_000;

  localparam int PHASE_SPARE_ERASE = 0;
  localparam int PHASE_COPY = 1;
  localparam int PHASE_READ_BACK = 2;
  localparam int PHASE_FIRST_RECORD = 3;
  localparam int PHASE_BETWEEN = 6;
  localparam int PHASE_MAIN_ERASE = 7;
  localparam int PHASE_COPY_BACK = 8;
  localparam int PHASE_SECOND_READ_BACK = 9;
  localparam int PHASE_SECOND_RECORD = 10;

  string phase_name[PHASES] = '{
      "spare erase",
      "copy to the spare",
      "read-back of the spare",
      "copy 0 of the first record",
      "copy 1 of the first record",
      "copy 2 of the first record",
      "between the records",
      "main erase",
      "copy back",
      "second read-back",
      "copy 0 of the second record",
      "copy 1 of the second record",
      "copy 2 of the second record"
  };

  // The full length copies 128 written lines, the CI length 16, and the
  // copy cuts come after a fixed share of the copy's pulses.
  int written_lines;
  int pulses_in;

  line_t      source       [LINES];
  logic [9:0] start_table  [SPARES];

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
  // Start state
  // ---------------------------------------------------------------------------
  // Spare 2 is the only free spare, so a refresh that is left in state 3
  // finds no free spare for its next attempt.
  function automatic void build_table();
    for (int spare = 0; spare < SPARES; spare++) start_table[spare] = {2'd2, 8'd0};
    start_table[0]          = {2'd1, 8'd100};
    start_table[1]          = {2'd1, 8'd101};
    start_table[FREE_SPARE] = {2'd0, 8'd0};
    start_table[4]          = {2'd1, 8'd102};
  endfunction

  // Lines above the written ones stay erased, which keeps each copy short
  function automatic void preload_source();
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h4E00);
    for (int line = written_lines; line < LINES; line++) begin
      cbr_tb.u_flash.preload_line(BANK, SECTOR, line, {CODE_W{1'b1}});
    end
  endfunction

  task automatic fresh_start(input string tag);
    cbr_tb.u_flash.preload_sector_erased(BANK, PSECT_INFO_BASE);
    cbr_tb.u_flash.preload_sector_erased(BANK, PSECT_INFO_BASE + 1);
    cbr_tb.rf_preload_log(BANK, PSECT_INFO_BASE, 0, 0, 1, start_table);
    preload_source();
    cbr_tb.preload_sector_random(BANK, spare_psect(FREE_SPARE), 32'h4E77);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.note(tag);
  endtask

  // Boot result against the allowed tables, then whole data of the sector
  task automatic check_boot(input bit allow_start, input bit allow_home, input bit allow_final,
                            input logic [9:0] home[SPARES], input logic [9:0] final_table[SPARES],
                            output log_t log, input string tag);
    logic [31:0] value;
    bit          allowed;
    log = read_log(BANK);
    allowed = (allow_start && cbr_tb.rf_same_table(log.entries, start_table))
           || (allow_home && cbr_tb.rf_same_table(log.entries, home))
           || (allow_final && cbr_tb.rf_same_table(log.entries, final_table));
    cbr_tb.check(allowed, $sformatf("%s: log names an allowed mapping:%s", tag,
                                    cbr_tb.rf_table_text(log.entries)));
    check_log(BANK, log, tag);
    cbr_tb.trim_read(REFRESH_STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(value, 32'd0, {tag, ": REFRESH_STATUS clear after the reset"});
    cbr_tb.rf_read_counter(BANK, SECTOR, value, tag);
    cbr_tb.check_eq(value, 32'd0, {tag, ": counter of the main sector cleared by the reset"});
    cbr_tb.rf_read_counter(BANK, spare_psect(FREE_SPARE), value, tag);
    cbr_tb.check_eq(value, 32'd0, {tag, ": counter of the spare cleared by the reset"});
    cbr_tb.rf_check_sector(BANK, SECTOR, source, {tag, " data"});
  endtask

  // ---------------------------------------------------------------------------
  // Cut points
  // ---------------------------------------------------------------------------
  // Copy of a record that a phase cuts, -1 outside the records
  function automatic int record_copy(input int phase);
    if (phase >= PHASE_FIRST_RECORD && phase < PHASE_FIRST_RECORD + 3) begin
      return phase - PHASE_FIRST_RECORD;
    end
    if (phase >= PHASE_SECOND_RECORD && phase < PHASE_SECOND_RECORD + 3) begin
      return phase - PHASE_SECOND_RECORD;
    end
    return -1;
  endfunction

  // Mappings a boot may find after a cut. A cut in copy 0 of a record
  // keeps the old one, and a cut in copy 1 or 2 may resolve either way.
  function automatic bit allow_start(input int phase);
    return phase < PHASE_BETWEEN;
  endfunction

  function automatic bit allow_home(input int phase);
    return phase > PHASE_FIRST_RECORD && phase <= PHASE_SECOND_RECORD + 2;
  endfunction

  function automatic bit allow_final(input int phase);
    return phase > PHASE_SECOND_RECORD;
  endfunction

  // Waits for the event that places the cut inside the phase, from counts
  // taken when the refresh started. Returns 0 when the refresh ended or the
  // time ran out first.
  task automatic wait_phase(input int phase, output bit reached);
    int              spare_psect_k;
    int              erase_spare;
    int              prog_spare;
    int              erase_main;
    int              prog_main;
    int              copy2;
    int              hv_erase;
    int              info;
    longint unsigned start;
    logic     [31:0] value;
    bit              done;
    spare_psect_k = spare_psect(FREE_SPARE);
    erase_spare   = cbr_tb.rf_erase_rises[BANK][spare_psect_k];
    prog_spare    = cbr_tb.rf_prog_starts[BANK][spare_psect_k];
    erase_main    = cbr_tb.rf_erase_rises[BANK][SECTOR];
    prog_main     = cbr_tb.rf_prog_starts[BANK][SECTOR];
    copy2         = cbr_tb.rf_copy2_writes[BANK];
    hv_erase      = cbr_tb.rf_hv_erase[BANK];
    info          = cbr_tb.rf_info_pulses[BANK];
    start         = cbr_tb.cycle;
    reached       = 1'b0;
    done          = 1'b0;
    while (!reached && !done && cbr_tb.cycle - start < PHASE_TIMEOUT) begin
      cbr_tb.wait_cycles(1);
      case (phase)
        PHASE_SPARE_ERASE: reached = cbr_tb.rf_erase_rises[BANK][spare_psect_k] > erase_spare;
        PHASE_COPY: reached = cbr_tb.rf_prog_starts[BANK][spare_psect_k] - prog_spare >= pulses_in;
        PHASE_READ_BACK: begin
          reached = cbr_tb.rf_prog_starts[BANK][spare_psect_k] > prog_spare
                 && cbr_tb.rf_since_prog[BANK][spare_psect_k] >= READS_IN;
        end
        PHASE_BETWEEN: begin
          reached = cbr_tb.rf_copy2_writes[BANK] > copy2 && cbr_tb.rf_hv_erase[BANK] - hv_erase >= 2;
        end
        PHASE_MAIN_ERASE: reached = cbr_tb.rf_erase_rises[BANK][SECTOR] > erase_main;
        PHASE_COPY_BACK: reached = cbr_tb.rf_prog_starts[BANK][SECTOR] - prog_main >= pulses_in;
        PHASE_SECOND_READ_BACK: begin
          reached = cbr_tb.rf_prog_starts[BANK][SECTOR] > prog_main
                 && cbr_tb.rf_since_prog[BANK][SECTOR] >= READS_IN;
        end
        PHASE_FIRST_RECORD, PHASE_FIRST_RECORD + 1, PHASE_FIRST_RECORD + 2,
        PHASE_SECOND_RECORD, PHASE_SECOND_RECORD + 1, PHASE_SECOND_RECORD + 2: begin
          reached = cbr_tb.rf_info_pulses[BANK] > info
                 && cbr_tb.rf_info_line[BANK] / LOG_SLOTS == record_copy(phase)
                 && cbr_tb.rf_copy2_writes[BANK] - copy2
                    == (phase >= PHASE_SECOND_RECORD ? 1 : 0) + (record_copy(phase) == 2 ? 1 : 0)
                 && (cbr_tb.rf_erase_rises[BANK][SECTOR] > erase_main)
                    == (phase >= PHASE_SECOND_RECORD);
        end
        default: reached = 1'b0;
      endcase
      if (!reached && (cbr_tb.cycle - start) % 512 == 0) begin
        cbr_tb.trim_read(REFRESH_STATUS_OFFSET, value, "REFRESH_STATUS");
        done = value[REFRESH_STATUS_DONE_LSB];
      end
    end
    if (reached) begin
      if (phase == PHASE_SPARE_ERASE || phase == PHASE_MAIN_ERASE) cbr_tb.wait_cycles(INTO_PULSE);
      if (record_copy(phase) >= 0) cbr_tb.wait_cycles(20);
    end
    cbr_tb.note($sformatf({"%s after %0d cycles: spare erases %0d, spare programs %0d, main ",
                           "erases %0d, main programs %0d, main reads since a program %0d, ",
                           "copy 2 writes %0d, HV erase requests %0d, refresh done %0d"},
                          phase_name[phase], cbr_tb.cycle - start,
                          cbr_tb.rf_erase_rises[BANK][spare_psect_k] - erase_spare,
                          cbr_tb.rf_prog_starts[BANK][spare_psect_k] - prog_spare,
                          cbr_tb.rf_erase_rises[BANK][SECTOR] - erase_main,
                          cbr_tb.rf_prog_starts[BANK][SECTOR] - prog_main,
                          cbr_tb.rf_since_prog[BANK][SECTOR], cbr_tb.rf_copy2_writes[BANK] - copy2,
                          cbr_tb.rf_hv_erase[BANK] - hv_erase, done));
    cbr_tb.check(reached, $sformatf("cut point in the %s reached", phase_name[phase]));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    plan_t        plan;
    plan_t        home_plan;
    log_t         log;
    logic  [31:0] result;
    logic  [31:0] value;
    int           spare_erases;
    int           main_erases;
    bit           reached;
    longint       start;

    cbr_tb.begin_test("refresh_reset");
    written_lines = $test$plusargs("regress") ? 128 : 16;
    pulses_in     = $test$plusargs("regress") ? 100 : 12;
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    build_table();
    preload_source();
    cbr_tb.rf_snapshot(BANK, SECTOR, source);
    plan = plan_refresh(start_table, SECTOR, SPARES - 1);
    cbr_tb.check_eq(plan.place, cbr_tb.RF_MAIN, "plan: sector on its main sector");
    cbr_tb.check_eq(plan.spare, FREE_SPARE, "plan: the one free spare is borrowed");
    home_plan = plan_refresh(plan.middle, SECTOR, SPARES - 1);
    cbr_tb.check_eq(home_plan.place, cbr_tb.RF_HOME, "plan: state 3 goes home");
    cbr_tb.check(cbr_tb.rf_same_table(home_plan.entries, plan.entries),
                 "plan: going home ends on the table of a whole refresh");

    // Whole refresh, the reference for the cut points
    fresh_start("whole refresh");
    check_boot(1'b1, 1'b0, 1'b0, plan.middle, plan.entries, log, "before the whole refresh");
    start = cbr_tb.cycle;
    cbr_tb.rf_start_refresh(BANK, SECTOR, 1'b0, "whole");
    cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, "whole");
    cbr_tb.note($sformatf("whole refresh in %0d cycles", cbr_tb.cycle - start));
    check_result(result, plan, BANK, SECTOR, 1'b0, 1, "whole");
    cbr_tb.rf_read_counter(BANK, SECTOR, value, "whole");
    cbr_tb.check_eq(value, 32'd0, "whole: counter of the source cleared at the end");
    log = read_log(BANK);
    cbr_tb.check(cbr_tb.rf_same_table(log.entries, plan.entries), {
                 "whole: final record frees the spare:", cbr_tb.rf_table_text(log.entries)});
    cbr_tb.check_eq(log.next_slot, 3, "whole: two records written");
    cbr_tb.check_eq(log.seq, 3, "whole: sequence of the second record");
    check_log(BANK, log, "whole");
    cbr_tb.rf_check_sector(BANK, SECTOR, source, "whole data");

    // One cut in each phase
    for (int phase = 0; phase < PHASES; phase++) begin
      fresh_start($sformatf("cut: %s", phase_name[phase]));
      cbr_tb.rf_start_refresh(BANK, SECTOR, 1'b0, phase_name[phase]);
      wait_phase(phase, reached);
      if (!reached) continue;
      cbr_tb.note($sformatf("system reset: %s", phase_name[phase]));
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      cbr_tb.wait_banks_idle();
      check_boot(allow_start(phase), allow_home(phase), allow_final(phase), plan.middle,
                 plan.entries, log, $sformatf("after the cut in the %s", phase_name[phase]));
      if (!cbr_tb.rf_same_table(log.entries, plan.middle)) continue;

      // Left on the spare in state 3: home without a free spare
      spare_erases = cbr_tb.rf_spare_erases(BANK);
      main_erases  = cbr_tb.rf_erase_rises[BANK][SECTOR];
      cbr_tb.rf_start_refresh(BANK, SECTOR, 1'b0, "home");
      cbr_tb.rf_wait_refresh(REFRESH_TIMEOUT, result, "home");
      check_result(result, home_plan, BANK, SECTOR, 1'b0, 1, $sformatf(
                             "home after the %s", phase_name[phase]));
      cbr_tb.check_eq(cbr_tb.rf_spare_erases(BANK), spare_erases, "home: no spare erased");
      cbr_tb.check(cbr_tb.rf_erase_rises[BANK][SECTOR] > main_erases,
                   "home: the main sector is erased first");
      log = read_log(BANK);
      cbr_tb.check(cbr_tb.rf_same_table(log.entries, home_plan.entries), {
                   "home: record frees the spare:", cbr_tb.rf_table_text(log.entries)});
      check_log(BANK, log, "home");
      cbr_tb.rf_check_sector(BANK, SECTOR, source, "home data");
    end

    cbr_tb.finish();
  end

endmodule
