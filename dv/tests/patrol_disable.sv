// =============================================================================
// patrol_disable.sv : ENABLE cleared during a patrol scan
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int FIRST = 130;
  localparam int LAST = 131;
  localparam int INTO_SCAN = 20_000;
  localparam int QUIET = 30_000;

  initial begin
    patrol_status_t status;
    scan_seen_t     seen;
    patrol_scan_t   order[$];
    logic    [31:0] value;
    int             reads_before;

    patrol_bench_start("patrol_disable");
    for (int sector = FIRST; sector <= LAST; sector++) begin
      cbr_tb.preload_sector_random(1, sector, 32'h9800 + sector);
    end
    patrol_bench_ready();

    set_range(0, 1, 0);
    set_range(1, FIRST, LAST);
    patrol_on(1'b1);
    wait_segments(1, SCAN_TIMEOUT, "first scan");
    cbr_tb.wait_cycles(INTO_SCAN);

    // The running scan ends ABORTED and nothing follows
    patrol_off();
    wait_scan_quiet(2000, 50_000, "after disable");
    read_scan(seen, "after disable");
    cbr_tb.check(!seen.done && !seen.busy, "BUSY and DONE left to register scans");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_SCAN_BUSY_LSB], 1'b0, "scan engine idle after disable");
    read_patrol(status, "after disable");
    cbr_tb.check(!status.active && !status.scanning && status.retry == 0, "patrol idle, no retry");
    reads_before = cbr_tb.u_flash.reads[1];
    cbr_tb.wait_cycles(QUIET);
    cbr_tb.check_eq(cbr_tb.u_flash.reads[1], reads_before, "no macro read while disabled");
    check_patrol_registers("after disable");

    // Enable starts again at the first sector of the range
    segments.delete();
    patrol_on(1'b1);
    patrol.predict_round(order);
    wait_segments(order.size() + 1, (order.size() + 1) * SCAN_TIMEOUT, "new round");
    patrol_off();
    foreach (order[index]) check_segment(index, order[index], "after enable");
    check_patrol_registers("after the new round");
    cbr_tb.finish();
  end

endmodule
