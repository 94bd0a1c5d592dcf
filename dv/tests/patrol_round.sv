// =============================================================================
// patrol_round.sv : one full patrol round over two small ranges
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int FIRST0 = 40;
  localparam int LAST0 = 42;
  localparam int FIRST1 = 50;
  localparam int LAST1 = 51;

  initial begin
    patrol_scan_t    order     [$];
    patrol_scan_t    next_round[$];
    cbr_patrol_ref   lookahead;
    patrol_status_t  status;
    logic     [31:0] value;

    patrol_bench_start("patrol_round");
    for (int sector = FIRST0; sector <= LAST0; sector++) begin
      cbr_tb.preload_sector_random(0, sector, 32'h9100 + sector);
    end
    for (int sector = FIRST1; sector <= LAST1; sector++) begin
      cbr_tb.preload_sector_random(1, sector, 32'h9200 + sector);
    end
    patrol_bench_ready();

    // Idle patrol
    read_patrol(status, "before enable");
    cbr_tb.check(!status.active && !status.scanning, "patrol idle after reset");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_PATROL_ACTIVE_LSB], 1'b0, "STATUS.PATROL_ACTIVE after reset");

    // Round over both ranges
    set_range(0, FIRST0, LAST0);
    set_range(1, FIRST1, LAST1);
    reg_write(IRQ_EN_OFFSET, IRQ_EN_PATROL_DONE_MASK, "IRQ_EN");
    patrol_on(1'b1);
    read_patrol(status, "after enable");
    cbr_tb.check(status.active, "PATROL_STATUS.ACTIVE after enable");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_PATROL_ACTIVE_LSB], 1'b1, "STATUS.PATROL_ACTIVE after enable");

    // Bank 0 goes first after reset
    patrol.predict_round(order);
    foreach (order[index]) cbr_tb.note({"expected ", patrol.describe(order[index])});
    cbr_tb.check_eq(order.size(), (LAST0 - FIRST0 + 1) + (LAST1 - FIRST1 + 1), "scans in a round");

    // Interrupt only at the round end
    wait_segments(order.size(), order.size() * SCAN_TIMEOUT, "round");
    cbr_tb.check_eq(cbr_tb.irq, 1'b0, "no PATROL_DONE before the last scan of the round");
    reg_read(PATROL_ROUNDS_OFFSET, value, "PATROL_ROUNDS");
    cbr_tb.check_eq(value, 32'd0, "no round counted before its last scan");
    lookahead = new patrol;
    lookahead.predict_round(next_round);
    wait_segments(order.size() + 1, SCAN_TIMEOUT, "next round");
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, "PATROL_DONE raised irq");
    check_irq_bit(IRQ_RAW_PATROL_DONE_LSB, 1'b1, "IRQ_RAW.PATROL_DONE");
    check_patrol_registers("after one round");
    foreach (order[index]) check_segment(index, order[index], "round 1");
    next_round[0].strobes = -1;
    check_segment(order.size(), next_round[0], "round 2 under way");

    // Disable ends the scan of round 2
    patrol_off();
    wait_scan_quiet(2000, 50_000, "after disable");
    read_patrol(status, "after disable");
    cbr_tb.check(!status.active && !status.scanning, "patrol idle after disable");
    check_patrol_registers("after disable");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
