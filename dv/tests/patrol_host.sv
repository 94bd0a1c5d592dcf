// =============================================================================
// patrol_host.sv : host reads served during a patrol scan
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int FIRST = 80;
  localparam int LAST = 81;
  localparam int HOST_SECTOR = 82;
  localparam int OTHER_SECTOR = 83;

  bit scan_over;

  task automatic reader();
    int bank;
    int sector;
    while (!scan_over) begin
      bank   = ($urandom_range(3) == 0) ? 1 : 0;
      sector = bank == 1 ? OTHER_SECTOR : HOST_SECTOR;
      host_read_bounded(host_addr(bank, sector, $urandom_range(LINES - 1), $urandom_range(3)),
                        "host read during the patrol scan");
      cbr_tb.wait_cycles($urandom_range(300));
    end
  endtask

  initial begin
    patrol_scan_t order[$];

    patrol_bench_start("patrol_host");
    for (int sector = FIRST; sector <= LAST; sector++) begin
      cbr_tb.preload_sector_random(0, sector, 32'h9400 + sector);
    end
    cbr_tb.preload_sector_random(0, HOST_SECTOR, 32'h9410);
    cbr_tb.preload_sector_random(1, OTHER_SECTOR, 32'h9411);
    host_psect[0][HOST_SECTOR]  = 1'b1;
    host_psect[1][OTHER_SECTOR] = 1'b1;
    patrol_bench_ready();

    set_range(0, FIRST, LAST);
    set_range(1, 1, 0);
    patrol_on(1'b1);
    patrol.predict_round(order);

    // Reads of both banks until the first scan has ended
    scan_over = 1'b0;
    fork
      reader();
      begin
        wait_segments(2, 3 * SCAN_TIMEOUT, "first scan ended");
        scan_over = 1'b1;
      end
    join
    patrol_off();
    check_segment(0, order[0], "under host reads");
    check_host_reads("patrol_host");
    cbr_tb.check(host_reads > 100, "host reads were served during the scan");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
