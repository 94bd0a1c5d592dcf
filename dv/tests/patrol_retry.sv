// =============================================================================
// patrol_retry.sv : retries after settle time-outs and a program pulse
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int FAILING = 120;
  localparam int LAST = 121;
  localparam int TIMEOUT = 300;
  localparam int PROGRAMMED = 122;
  localparam int INTO_SCAN = 20_000;

  // While never_settle is set, settle-done never rises for a code other
  // than nominal, so every search pass of a scan ends in a settle time-out.
  bit never_settle;

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (never_settle && cbr_tb.u_flash.settling[bank]
          && cbr_tb.u_flash.last_code[bank] !== 8'(cbr_tb.ref_model.nominal_ref)) begin
        cbr_tb.u_flash.rise_at[bank] = $realtime + 1ms;
      end
    end
  end

  initial begin
    patrol_scan_t    failing;
    patrol_scan_t    order[$];
    patrol_status_t  status;
    logic     [31:0] value;
    int              most_retries;
    longint unsigned start;
    line_t           data;

    patrol_bench_start("patrol_retry");
    for (int sector = FAILING; sector <= LAST; sector++) begin
      cbr_tb.preload_sector_random(1, sector, 32'h9700 + sector);
    end
    for (int line = 0; line < LINES - 1; line++) begin
      for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom();
      cbr_tb.u_flash.preload_line(1, PROGRAMMED, line, cbr_tb.ref_model.encode(data));
    end
    patrol_bench_ready();
    reg_write(CFG_SETTLE_TIMEOUT_OFFSET, TIMEOUT, "CFG_SETTLE_TIMEOUT");

    set_range(0, 1, 0);
    set_range(1, FAILING, LAST);
    never_settle = 1'b1;
    patrol_on(1'b1);

    // Each attempt ends at its first code change
    failing        = patrol.predict(1);
    failing.status = SCAN_SETTLE_TIMEOUT;
    for (int attempt = 0; attempt <= patrol.retries; attempt++) patrol.scan_ended(1, failing, 1'b0);
    cbr_tb.check_eq(patrol.skip_count, 1, "model: sector skipped after its retries");

    most_retries = 0;
    start        = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(200);
      read_patrol(status, "retrying");
      if (status.bank == 1 && status.sect == FAILING && status.retry > most_retries) begin
        most_retries = status.retry;
      end
      reg_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    end while (field(value, PATROL_SKIP_COUNT_MASK, PATROL_SKIP_COUNT_LSB) == 0
               && cbr_tb.cycle - start < 4 * SCAN_TIMEOUT);
    never_settle = 1'b0;
    cbr_tb.check_eq(most_retries, patrol.retries, "PATROL_STATUS.RETRY reached RETRIES");
    cbr_tb.measure("patrol_retry_cycles", real'(cbr_tb.cycle - start));

    // The patrol moves on to the next sector
    patrol.predict_round(order);
    wait_segments(3, 2 * SCAN_TIMEOUT, "next sector and the next round");
    patrol_off();
    cbr_tb.check(segments.size() > 0 && segments[0].psect == FAILING
                 && segments[0].off_nominal == 0, "failing attempts read only at nominal");
    cbr_tb.check_eq(segments.size() > 0 ? segments[0].strobes : 0, (patrol.retries + 1) * LINES,
                    "one golden pass for each attempt");
    check_segment(1, order[0], "after the skip");
    check_patrol_registers("after the skip");
    check_irq_bit(IRQ_RAW_PATROL_DONE_LSB, 1'b1, "IRQ_RAW.PATROL_DONE after the round");

    // A program pulse on the scanned sector ends the scan as a counted retry
    wait_scan_quiet(2000, 100_000, "after disable");
    set_range(1, PROGRAMMED, PROGRAMMED);
    patrol_on(1'b1);
    start = cbr_tb.cycle;
    while (!(segments.size() > 0 && segments[$].psect == PROGRAMMED)
           && cbr_tb.cycle - start < SCAN_TIMEOUT) begin
      cbr_tb.wait_cycles(64);
    end
    cbr_tb.wait_cycles(INTO_SCAN);
    for (int word = 0; word < DATA_W / 32; word++) data[32*word+:32] = $urandom();
    cbr_tb.check(cbr_tb.ref_model.program_blank_ok(1, PROGRAMMED, LINES - 1, data),
                 "last line of the sector is blank");
    reg_write(pe_reg(PE_ADDR_OFFSET, 1), (32'(PROGRAMMED) << PE_ADDR_SECT_LSB) | 32'(LINES - 1),
              "PE_ADDR");
    for (int word = 0; word < DATA_W / 32; word++) begin
      reg_write(pe_reg(PE_DATA_OFFSET, 1) + 12'(4 * word), data[32*word+:32], "PE_DATA");
    end
    reg_write(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK, "program under the scan");
    start = cbr_tb.cycle;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, 1), value, "PE_STATUS");
      if (value[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
    end while (value[PE_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT);
    cbr_tb.check_eq(field(value, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB), PE_STATUS_STATUS_OK,
                    "program status");
    read_patrol(status, "after the program");
    cbr_tb.check(status.scanning && status.bank == 1 && status.sect == PROGRAMMED
                 && status.retry == 1, "scan of the programmed sector again, one retry counted");
    failing        = patrol.predict(1);
    failing.status = SCAN_ABORTED;
    patrol.scan_ended(1, failing, 1'b0);

    // The retry runs to its end and the round closes
    patrol.predict_round(order);
    start = cbr_tb.cycle;
    do begin
      cbr_tb.wait_cycles(1000);
      reg_read(PATROL_ROUNDS_OFFSET, value, "PATROL_ROUNDS");
    end while (value < 32'(patrol.rounds) && cbr_tb.cycle - start < 2 * SCAN_TIMEOUT);
    patrol_off();
    check_patrol_registers("after the program");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
