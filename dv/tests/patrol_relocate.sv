// =============================================================================
// patrol_relocate.sv : relocation of a sector under its patrol scan
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int BANK = 0;
  localparam int FIRST = 140;
  localparam int SECOND = 141;
  localparam int THIRD = 142;
  localparam int INTO_SCAN = 5000;
  localparam int SKIP_CYCLES = 100;

  task automatic start_repair(input int sector, input string tag);
    reg_write(REPAIR_CTRL_OFFSET, REPAIR_CTRL_START_MASK | (32'(BANK) << REPAIR_CTRL_BANK_LSB)
              | (32'(sector) << REPAIR_CTRL_SECT_LSB)
              | (32'(REPAIR_COPY) << REPAIR_CTRL_MODE_LSB), tag);
  endtask

  // First read of the watched spare at the nominal code once its record
  // write has begun. The relocation reads the spare no more by then, so it
  // is the first read of the retry.
  longint unsigned rescan_cycle;

  always @(negedge cbr_tb.clk) begin
    maddr_t address;
    if (cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[watch_bank] === 1'b1 && rescan_cycle == 0
        && !$isunknown(cbr_tb.fm_addr[watch_bank])) begin
      address = maddr_t'(cbr_tb.fm_addr[watch_bank]);
      if (int'(address.psect) == watch_psect && last_info_strobe[watch_bank] > watch_since
          && cbr_tb.fm_ref_code[watch_bank] === 8'(cbr_tb.ref_model.nominal_ref)) begin
        rescan_cycle = cbr_tb.cycle;
      end
    end
  end

  task automatic wait_sector_scan(input int psect, input int timeout, input string tag);
    longint unsigned start;
    bit              seen;
    start = cbr_tb.cycle;
    seen  = 1'b0;
    while (!seen && cbr_tb.cycle - start < timeout) begin
      cbr_tb.wait_cycles(64);
      foreach (segments[index]) if (segments[index].psect == psect) seen = 1'b1;
    end
    cbr_tb.check(seen, $sformatf("%s: scan of physical sector %0d began", tag, psect));
  endtask

  initial begin
    patrol_scan_t          rescan;
    patrol_scan_t          aborted;
    longint unsigned       busy_cycle;
    patrol_scan_t          order[$];
    patrol_status_t        status;
    repair_seen_t          repair;
    logic           [ 9:0] table_after[SPARES];
    logic           [31:0] value;
    int                    spare;
    int                    first_new;
    int                    drain_bound;
    longint unsigned       start;
    bit                    record_written;

    patrol_bench_start("patrol_relocate");
    for (int sector = FIRST; sector <= THIRD; sector++) begin
      cbr_tb.preload_sector_random(BANK, sector, 32'h9A00 + sector);
    end
    patrol_bench_ready();
    for (int index = 0; index < SPARES; index++) ignored_psect[BANK][spare_psect(index)] = 1'b1;

    // Votes of three make the scan outlast the relocation, so the swap
    // falls inside it.
    patrol.votes       = 3;
    patrol.auto_repair = 1'b1;
    reg_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, "AUTO_REPAIR on");
    set_range(BANK, FIRST, SECOND);
    set_range(1 - BANK, 1, 0);
    patrol_on(1'b1);
    wait_segments(1, SCAN_TIMEOUT, "first scan");
    cbr_tb.wait_cycles(INTO_SCAN);

    // Relocation committed under the scan
    void'(cbr_tb.ref_model.repair_predict(BANK, FIRST, REPAIR_COPY, '0, 1'b0, table_after, spare,
                                          record_written));
    watch_bank  = BANK;
    watch_psect = spare_psect(spare);
    watch_since = cbr_tb.cycle;
    watch_reads = 0;
    rescan_cycle = 0;
    aborted = patrol.predict(BANK);
    start_repair(FIRST, "relocation under the scan");
    patrol.held[BANK][FIRST] = 1'b1;
    start = cbr_tb.cycle;
    do begin
      busy_cycle = cbr_tb.cycle;
      read_repair(repair, "relocation under the scan");
    end while (!repair.done && cbr_tb.cycle - start < REPAIR_TIMEOUT);
    cbr_tb.check(repair.done && !repair.busy, "relocation under the scan ended");
    cbr_tb.check_eq(repair.status, REPAIR_OK, "relocation status");
    cbr_tb.check_eq(repair.spare, spare, "relocation spare");
    model_commit(BANK);

    // The swap ends the scan as a counted retry, which waits for the hold
    patrol.swap_aborted(BANK, aborted);
    cbr_tb.check(patrol.requested[BANK] && patrol.cursor[BANK] == FIRST,
                 "model: relocated sector waits for its retry");
    cbr_tb.check(rescan_cycle == 0 || rescan_cycle > busy_cycle, $sformatf(
                 "retry reads the spare from cycle %0d, after the relocation busy at cycle %0d",
                 rescan_cycle, busy_cycle));
    patrol.hold_ended(BANK, FIRST, 1'b0);

    // The aborted scan drains its reads after the swap, and its retry is
    // counted within E + V(R + 1) + R + 8 cycles of the release
    drain_bound = settle_span() + patrol.votes * (cbr_tb.ref_model.rd_wait + 1)
                  + cbr_tb.ref_model.rd_wait + 8;
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(8);
      read_patrol(status, "after the swap");
    end while (status.retry == 0 && cbr_tb.cycle - start < drain_bound);
    cbr_tb.check(status.scanning && status.bank == BANK && status.sect == FIRST,
                 "patrol still on the relocated sector after the swap");
    cbr_tb.check_eq(status.retry, patrol.retry_count[BANK], "scan ended by the swap counts as a retry");

    // The retry reads the spare, and the patrol moves on
    rescan = patrol.predict(BANK);
    cbr_tb.check_eq(rescan.psect, spare_psect(spare), "model: retry reads the spare");
    first_new = segments.size();
    wait_sector_scan(SECOND, 3 * SCAN_TIMEOUT, "after the retry");
    cbr_tb.check_eq(watch_reads, rescan.strobes, "retry on the spare reads as a whole scan");
    cbr_tb.check_eq(segments.size(), first_new + 1, "next sector right after the retry");
    cbr_tb.check(rescan_cycle > busy_cycle, $sformatf(
                 "retry began at cycle %0d, after the hold (relocation busy at cycle %0d)",
                 rescan_cycle, busy_cycle));
    patrol.scan_ended(BANK, rescan, 1'b0);
    cbr_tb.check_eq(patrol.cursor[BANK], SECOND, "model: cursor on the next sector after the retry");
    watch_psect = -1;
    read_repair(repair, "no further relocation");
    reg_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
    cbr_tb.check_eq(value[REPAIR_CMD_AUTO_LSB], 1'b0, "no automatic relocation after the retry");
    check_table(BANK, table_after, "one spare used");
    reg_read(PATROL_WEAK_OFFSET, value, "PATROL_WEAK");
    cbr_tb.check_eq(value[PATROL_WEAK_VALID_LSB], 1'b0, "no weak sector reported");
    reg_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    cbr_tb.check_eq(value, 32'd0, "no sector skipped");

    // A sector held by a relocation is passed over
    patrol_off();
    wait_scan_quiet(2000, 100_000, "after disable");
    ignored_psect[BANK][SECOND] = 1'b1;
    segments.delete();
    set_range(BANK, SECOND, THIRD);
    void'(cbr_tb.ref_model.repair_predict(BANK, SECOND, REPAIR_COPY, '0, 1'b0, table_after, spare,
                                          record_written));
    start_repair(SECOND, "relocation before the patrol");
    patrol.held[BANK][SECOND] = 1'b1;
    patrol_on(1'b1);
    patrol.predict_round(order);
    cbr_tb.check(order.size() == 1 && order[0].lsect == THIRD, "model: held sector passed over");
    cbr_tb.wait_cycles(SKIP_CYCLES);
    read_patrol(status, "after the enable");
    cbr_tb.check(status.scanning && status.bank == BANK && status.sect == THIRD,
                 "patrol passed over the held sector at once");

    // The relocation goes first in the bank, so the scan reads mostly after it
    wait_repair(REPAIR_TIMEOUT, repair, "relocation before the patrol");
    cbr_tb.check_eq(repair.status, REPAIR_OK, "second relocation status");
    wait_segments(1, SCAN_TIMEOUT, "scan after the held sector");
    cbr_tb.check(segments.size() > 0 && segments[0].psect == THIRD,
                 "first scan is the sector after the held one");
    patrol_off();
    wait_scan_quiet(2000, 100_000, "after disable");
    model_commit(BANK);
    check_table(BANK, table_after, "two spares used");
    cbr_tb.wait_banks_idle();
    check_lines(BANK, FIRST, "first relocated sector");
    check_lines(BANK, SECOND, "second relocated sector");
    check_host_reads("patrol_relocate");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
