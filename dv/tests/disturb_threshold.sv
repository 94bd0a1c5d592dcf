// =============================================================================
// disturb_threshold.sv : threshold writes against queued and counted sectors
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int RELOCATE_BANK = 1;
  localparam int RELOCATE_SECTOR = 30;
  localparam int SECTOR_X = 60;
  localparam int SECTOR_Y = 61;
  localparam int SECTOR_Z = 62;
  localparam int SCAN_SECTOR = 63;
  localparam int LOW_THRESHOLD = 6;

  // Above the reads that a relocation copy leaves on its spare (about 4,400
  // here), so the spare of the relocation does not cross it. A lower value
  // would queue the spare and AUTO_REFRESH would refresh it.
  localparam int AUTO_THRESHOLD = 100_000;

  int line_cursor[NUM_BANKS][256];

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

  task automatic hammer(input int bank, input int lsect, input int reads, input string tag);
    cbr_tb.disturb_host_lines(bank, lsect, line_cursor[bank][lsect] % LINES, reads, tag);
    line_cursor[bank][lsect] += reads;
    cbr_tb.wait_bank_idle(bank);
  endtask

  task automatic check_sectors(input int psects[$], input string tag);
    cbr_tb.disturb_check_queue(tag);
    foreach (psects[index]) cbr_tb.disturb_check_count(BANK, psects[index], tag);
  endtask

  // Polls the entry count of bank 0 after a threshold write until it
  // reaches the model's count. Returns the offset of the first read that
  // showed it, counted in edges from the setup edge of the write.
  task automatic threshold_and_watch(input int unsigned value, input int bound, input string tag);
    logic            [31:0] word;
    longint unsigned        write_edge;
    longint unsigned        offset;
    int                     expected;
    int                     seen;
    write_edge = cbr_tb.cycle + 1;
    cbr_tb.disturb_set_threshold(value);
    expected = cbr_tb.disturb_model.queue[BANK].size();
    @(negedge cbr_tb.clk);
    do begin
      offset = cbr_tb.cycle + 1 - write_edge;
      reg_read(DISTURB_QUEUE_OFFSET, word, tag);
      seen = int'(word & DISTURB_QUEUE_COUNT0_MASK);
    end while (seen != expected && offset < 4 * bound);
    cbr_tb.check(seen == expected && offset <= longint'(bound + 1), $sformatf(
                 "%s: %0d entries %0d cycles after the write (model %0d within %0d)", tag, seen,
                 offset - 1, expected, bound));
    cbr_tb.measure($sformatf("disturb_threshold_drop_cycles_%0d", value), offset - 1);
  endtask

  // REFRESH_STATUS, REFRESH_LAST and REFRESH_COUNT untouched since reset
  task automatic check_no_refresh(input string tag);
    cbr_tb.apb_check(REFRESH_STATUS_OFFSET, 32'd0, {tag, " REFRESH_STATUS"});
    cbr_tb.apb_check(REFRESH_LAST_OFFSET, 32'd0, {tag, " REFRESH_LAST"});
    cbr_tb.apb_check(REFRESH_COUNT_OFFSET, 32'd0, {tag, " REFRESH_COUNT"});
  endtask

  initial begin
    logic [31:0] status;
    logic [31:0] value;
    logic        slverr;
    int          watched[$];
    int          scan_count;
    int          refresh_erases;

    cbr_tb.begin_test("disturb_threshold");
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    watched = '{SECTOR_X, SECTOR_Y, SECTOR_Z, SCAN_SECTOR};
    foreach (watched[index]) cbr_tb.preload_sector_random(BANK, watched[index], 32'hF0 + 32'(index));
    cbr_tb.preload_sector_random(RELOCATE_BANK, RELOCATE_SECTOR, 32'hF1F1);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.disturb_fast_reads();

    // Threshold 0 queues nothing, however often a sector is read
    cbr_tb.disturb_set_threshold(0);
    hammer(BANK, SECTOR_X, 10, "threshold 0");
    hammer(BANK, SECTOR_Y, 20, "threshold 0");
    hammer(BANK, SECTOR_Z, 30, "threshold 0");
    cbr_tb.check_eq(cbr_tb.disturb_model.queue[BANK].size(), 0, "model queue at threshold 0");
    check_sectors(watched, "threshold 0");

    // A lowered threshold queues a sector only at its next read
    cbr_tb.disturb_set_threshold(LOW_THRESHOLD);
    cbr_tb.wait_cycles(2 * cbr_ref_disturb_pkg::DROP_BOUND);
    check_sectors(watched, "lowered threshold, no read yet");
    hammer(BANK, SECTOR_X, 1, "lowered threshold, X read");
    hammer(BANK, SECTOR_Y, 1, "lowered threshold, Y read");
    hammer(BANK, SECTOR_Z, 1, "lowered threshold, Z read");
    cbr_tb.check_eq(cbr_tb.disturb_model.queue[BANK].size(), 3, "model queue of X, Y and Z");
    check_sectors(watched, "lowered threshold, read");

    // Threshold 0 leaves queued entries alone, since no count lies below it
    cbr_tb.disturb_set_threshold(0);
    cbr_tb.wait_cycles(2 * cbr_ref_disturb_pkg::DROP_BOUND);
    check_sectors(watched, "threshold 0 with entries");
    cbr_tb.disturb_set_threshold(LOW_THRESHOLD);

    // Raised above the head only: X leaves within the bound, Y stays head
    threshold_and_watch(16, cbr_ref_disturb_pkg::DROP_BOUND, "head X below the threshold");
    check_sectors(watched, "head X dropped");

    // Raised above every entry: Y and Z leave one after the other
    threshold_and_watch(1000, 2 * cbr_ref_disturb_pkg::DROP_BOUND, "every head below");
    check_sectors(watched, "every entry dropped");
    check_no_refresh("drops without AUTO_REFRESH");

    // With AUTO_REFRESH set, a relocation in the other bank keeps the engine
    // busy, so heads queue and wait. A raised threshold drops them without
    // a refresh, also after the engine becomes free.
    cbr_tb.disturb_set_threshold(LOW_THRESHOLD);
    cbr_tb.disturb_set_auto(1'b1);
    refresh_erases = cbr_tb.u_flash.erase_pulses[BANK];
    cbr_tb.disturb_repair_start(RELOCATE_BANK, RELOCATE_SECTOR, REPAIR_CTRL_MODE_COPY,
                                "relocation in bank 1", 1'b0, slverr);
    hammer(BANK, SECTOR_X, 1, "X while the engine is busy");
    hammer(BANK, SECTOR_Y, 1, "Y while the engine is busy");
    reg_read(REPAIR_STATUS_OFFSET, value, "REPAIR_STATUS");
    cbr_tb.check_eq(value[REPAIR_STATUS_BUSY_LSB], 1'b1, "relocation still running");
    check_sectors('{SECTOR_X, SECTOR_Y}, "queued behind the relocation");
    threshold_and_watch(AUTO_THRESHOLD, 2 * cbr_ref_disturb_pkg::DROP_BOUND,
                        "heads below with AUTO_REFRESH");
    cbr_tb.disturb_repair_wait(status, "relocation in bank 1");
    cbr_tb.check_eq((status & REPAIR_STATUS_STATUS_MASK) >> REPAIR_STATUS_STATUS_LSB,
                    REPAIR_STATUS_STATUS_OK, "relocation status");
    cbr_tb.ref_model.boot_load(RELOCATE_BANK);
    cbr_tb.ref_model.buffer_invalidate(RELOCATE_BANK);
    cbr_tb.disturb_release(RELOCATE_BANK, RELOCATE_SECTOR);
    cbr_tb.wait_cycles(200);
    cbr_tb.wait_banks_idle();
    check_sectors(watched, "after the relocation");
    check_no_refresh("drops with AUTO_REFRESH");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[BANK], refresh_erases, "no erase in bank 0");
    cbr_tb.disturb_set_auto(1'b0);

    // Near a large threshold: a margin scan leaves thousands of reads, and
    // a threshold one above the count queues the sector at its next read
    reg_write(BIST_CTRL_OFFSET, BIST_CTRL_START_MASK | (32'(BANK) << BIST_CTRL_BANK_LSB)
              | 32'(SCAN_SECTOR), "scan start");
    do begin
      reg_read(BIST_STATUS_OFFSET, value, "BIST_STATUS");
      if (value[BIST_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(256);
    end while (value[BIST_STATUS_DONE_LSB] !== 1'b1);
    reg_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, "scan release");
    cbr_tb.wait_banks_idle();
    scan_count = int'(cbr_tb.disturb_model.count[BANK][SCAN_SECTOR]);
    cbr_tb.check(scan_count > 4 * LINES, $sformatf("model: scan read the sector %0d times",
                                                   scan_count));
    cbr_tb.disturb_set_threshold(scan_count + 1);
    cbr_tb.wait_cycles(2 * cbr_ref_disturb_pkg::DROP_BOUND);
    check_sectors('{SCAN_SECTOR}, "threshold one above the count");
    hammer(BANK, SCAN_SECTOR, 1, "one more read");
    cbr_tb.check(cbr_tb.disturb_model.pending(BANK, SCAN_SECTOR), "model: scanned sector queued");
    check_sectors('{SCAN_SECTOR}, "threshold reached");

    // The largest threshold drops it again and queues nothing
    threshold_and_watch(cbr_ref_disturb_pkg::COUNT_MAX, cbr_ref_disturb_pkg::DROP_BOUND,
                        "largest threshold");
    hammer(BANK, SCAN_SECTOR, 2, "read at the largest threshold");
    check_sectors(watched, "largest threshold");
    cbr_tb.apb_check(DISTURB_THRESHOLD_OFFSET, cbr_ref_disturb_pkg::COUNT_MAX, "largest threshold");

    cbr_tb.finish();
  end

endmodule
