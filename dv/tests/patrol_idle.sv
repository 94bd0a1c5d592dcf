// =============================================================================
// patrol_idle.sv : idle threshold and START_NOW of the patrol
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int SECTOR = 60;
  localparam int HOST_SECTOR = 70;
  localparam int THRESHOLD = 3000;
  localparam int HOST_GAP = 1000;
  localparam int BUSY_CYCLES = 15_000;

  // The engine takes the scan within 8 cycles of the threshold or of the
  // enable. Its first strobe follows by a delay that the specification
  // leaves open, so the allowance for the strobe is the test's own.
  localparam int START_SLACK = 64;

  longint unsigned last_call;
  longint unsigned last_end;

  task automatic host_traffic(input int cycles, input int gap);
    longint unsigned start;
    start = cbr_tb.cycle;
    while (cbr_tb.cycle - start < cycles) begin
      last_call = cbr_tb.cycle;
      host_read_bounded(host_addr(0, HOST_SECTOR, $urandom_range(LINES - 1), $urandom_range(3)),
                        "host");
      last_end = cbr_tb.cycle;
      cbr_tb.wait_cycles(gap);
    end
  endtask

  initial begin
    patrol_status_t  status;
    longint unsigned enabled_at;
    longint unsigned began;

    patrol_bench_start("patrol_idle");
    cbr_tb.preload_sector_random(0, SECTOR, 32'h9301);
    cbr_tb.preload_sector_random(0, HOST_SECTOR, 32'h9302);
    host_psect[0][HOST_SECTOR] = 1'b1;
    patrol_bench_ready();

    set_range(0, SECTOR, SECTOR);
    set_range(1, 1, 0);
    reg_write(PATROL_IDLE_OFFSET, THRESHOLD, "PATROL_IDLE");

    // No scan while the host keeps the bank busy. The bank has been idle
    // since reset, so a host read must come before the enable.
    host_read_bounded(host_addr(0, HOST_SECTOR, 0, 0), "host before the enable");
    patrol_on(1'b0);
    host_traffic(BUSY_CYCLES, HOST_GAP);
    cbr_tb.check_eq(segments.size(), 0, "no patrol scan while the host reads more often than the threshold");
    read_patrol(status, "busy host");
    cbr_tb.check(status.active && !status.scanning, "patrol waits for the idle bank");

    // A scan once the bank has been idle for the threshold
    wait_segments(1, 4 * THRESHOLD, "idle bank");
    if (segments.size() > 0) begin
      began = segments[0].first_cycle;
      cbr_tb.measure("patrol_idle_start_after_last_read", real'(began - last_end));
      cbr_tb.check(began >= last_call + THRESHOLD, $sformatf(
                   "scan began %0d cycles after the last host read, threshold %0d",
                   began - last_call, THRESHOLD));
      cbr_tb.check(began <= last_end + THRESHOLD + START_SLACK, $sformatf(
                   "scan began %0d cycles after the end of the last host read", began - last_end));
      cbr_tb.check_eq(segments[0].bank, 0, "idle scan bank");
      cbr_tb.check_eq(segments[0].psect, cbr_tb.ref_model.phys_sector(0, SECTOR), "idle scan sector");
    end
    read_patrol(status, "idle scan");
    cbr_tb.check(status.scanning && status.bank == 0 && status.sect == SECTOR, "PATROL_STATUS of the idle scan");

    // START_NOW starts at once under host traffic
    patrol_off();
    wait_scan_quiet(2000, 50_000, "after disable");
    segments.delete();
    fork
      host_traffic(BUSY_CYCLES, HOST_GAP / 4);
      begin
        cbr_tb.wait_cycles(HOST_GAP);
        enabled_at = cbr_tb.cycle;
        patrol_on(1'b1);
      end
    join
    cbr_tb.check_eq(segments.size() > 0, 1'b1, "START_NOW scan under host traffic");
    if (segments.size() > 0) begin
      cbr_tb.measure("patrol_start_now_delay", real'(segments[0].first_cycle - enabled_at));
      cbr_tb.check(segments[0].first_cycle <= enabled_at + START_SLACK, $sformatf(
                   "START_NOW scan began %0d cycles after the enable",
                   segments[0].first_cycle - enabled_at));
    end
    patrol_off();

    check_host_reads("patrol_idle");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
