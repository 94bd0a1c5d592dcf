// =============================================================================
// patrol_abort.sv : register scan start and ABORT during a patrol scan
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int FIRST = 90;
  localparam int LAST = 91;
  localparam int HOST_SECTOR = 92;
  localparam int USER_SECTOR = 95;
  localparam int THRESHOLD = 2000;
  localparam int INTO_SCAN = 20_000;

  bit hold_patrol;

  // Host reads of bank 0 more often than the threshold keep the patrol from
  // starting its retry until the register scan results have been read.
  task automatic keep_busy();
    while (hold_patrol) begin
      host_read_bounded(host_addr(0, HOST_SECTOR, $urandom_range(LINES - 1), $urandom_range(3)),
                        "host");
      cbr_tb.wait_cycles(THRESHOLD / 4);
    end
  endtask

  initial begin
    patrol_scan_t   order[$];
    patrol_scan_t   aborted;
    patrol_status_t status;
    scan_seen_t     seen;
    cbr_scan_ref    user_scan;
    logic    [31:0] value;
    longint unsigned start;
    int              reads_at_abort;

    patrol_bench_start("patrol_abort");
    for (int sector = FIRST; sector <= LAST; sector++) begin
      cbr_tb.preload_sector_random(0, sector, 32'h9500 + sector);
    end
    cbr_tb.preload_sector_random(0, HOST_SECTOR, 32'h9510);
    cbr_tb.preload_sector_random(1, USER_SECTOR, 32'h9511);
    host_psect[0][HOST_SECTOR] = 1'b1;
    patrol_bench_ready();
    user_scan = new(cbr_tb.ref_model);
    user_scan.predict(1, USER_SECTOR, cbr_tb.ref_model.nominal_ref);

    set_range(0, FIRST, LAST);
    set_range(1, 1, 0);
    reg_write(PATROL_IDLE_OFFSET, THRESHOLD, "PATROL_IDLE");
    patrol_on(1'b0);
    wait_segments(1, 4 * THRESHOLD, "first patrol scan");
    aborted = patrol.predict(0);

    // Register ABORT leaves the patrol scan running
    cbr_tb.wait_cycles(INTO_SCAN);
    reg_write(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, "ABORT during the patrol scan");
    reads_at_abort = segments[0].strobes;
    cbr_tb.wait_cycles(INTO_SCAN);
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_SCAN_BUSY_LSB], 1'b1, "scan engine still busy after ABORT");
    read_patrol(status, "after ABORT");
    cbr_tb.check(status.scanning && status.sect == FIRST && status.retry == 0,
                 "patrol scan still running after ABORT");
    cbr_tb.check_eq(segments.size(), 1, "no other scan after ABORT");
    cbr_tb.check(segments[0].strobes > reads_at_abort, "patrol scan reads go on after ABORT");

    // Register scan start preempts the patrol scan
    reg_write(IRQ_EN_OFFSET, IRQ_EN_SCAN_DONE_MASK, "IRQ_EN");
    hold_patrol = 1'b1;
    start       = cbr_tb.cycle;
    fork
      keep_busy();
      begin
        reg_write(BIST_CTRL_OFFSET, scan_word(1, USER_SECTOR), "register scan start");
        while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT) cbr_tb.wait_cycles(16);
        cbr_tb.check_eq(cbr_tb.irq, 1'b1, "register scan ended");
        read_scan(seen, "register scan");
        cbr_tb.check_eq(seen.status, SCAN_OK, "register scan status");
        cbr_tb.check_eq(seen.from_patrol, 1'b0, "register scan results not marked PATROL");
        cbr_tb.check_eq(seen.psect, USER_SECTOR, "register scan sector");
        cbr_tb.check_eq(seen.weak_sector, user_scan.weak_sector, "register scan weak");
        check_scan_log(user_scan, seen.log_count, "register scan");
        read_patrol(status, "during the register scan");
        cbr_tb.check(status.active && status.bank == 0 && status.sect == FIRST,
                     "patrol cursor still on the preempted sector");
        cbr_tb.check_eq(status.retry, 0, "preemption is not counted as a retry");
        // the register scan holds its results until SCAN_DONE is cleared
        cbr_tb.check(status.held && !status.scanning, "patrol held by the register scan");
        reg_write(IRQ_RAW_OFFSET, IRQ_RAW_SCAN_DONE_MASK, "release through IRQ_RAW.SCAN_DONE");
        hold_patrol = 1'b0;
      end
    join

    // The preempted sector again, then the rest of the round
    patrol.scan_ended(0, aborted, 1'b1);
    patrol.predict_round(order);
    wait_segments(3 + order.size(), (order.size() + 1) * SCAN_TIMEOUT, "retry and round");
    patrol_off();
    cbr_tb.check(segments.size() >= 2 && segments[0].psect == FIRST && segments[1].bank == 1
                 && segments[1].psect == USER_SECTOR, "patrol scan, then the register scan");
    cbr_tb.check_eq(segments.size() > 1 ? segments[1].strobes : 0, LINES * user_scan.log_count(),
                    "register scan reads");
    foreach (order[index]) check_segment(2 + index, order[index], "after the preemption");
    check_patrol_registers("after the round");
    check_host_reads("patrol_abort");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
