// =============================================================================
// host_settle_retry.sv : host reads retried after settle errors at nominal
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int TIMEOUT = 300;
  localparam int RAW_SECTOR = 14;
  localparam int HOST_SECTOR0 = 20;
  localparam int HOST_SECTOR1 = 21;

  // An ERROR comes at most two settle time-outs after the read, one for a
  // client code still applied and one for the nominal code after it.
  localparam int ERROR_SLACK = 40;

  int settle_errors;

  task automatic raw_start(input int bank, input int code, input string tag);
    reg_write(RAW_ADDR_OFFSET, (32'(bank) << RAW_ADDR_BANK_LSB)
              | (32'(RAW_SECTOR) << RAW_ADDR_SECT_LSB) | 32'd3, tag);
    reg_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'(code), tag);
  endtask

  task automatic raw_wait(output logic [31:0] status, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      reg_read(RAW_STATUS_OFFSET, status, tag);
      if (status[RAW_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(8);
    end while (status[RAW_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < 8 * TIMEOUT);
    cbr_tb.check(status[RAW_STATUS_DONE_LSB] === 1'b1, {tag, " raw read ended"});
  endtask

  // A read that must end with the two-cycle ERROR within the bound
  task automatic error_read(input logic [31:0] addr, input int bound, input string tag);
    logic [31:0] data;
    logic        resp;
    int          cycles;
    cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
    cbr_tb.check_eq(resp, 1'b1, {tag, " ERROR response"});
    cbr_tb.check(cbr_tb.u_ahb.item_error_ok[0], {tag, " two-cycle ERROR"});
    cbr_tb.check(cycles > 2 && cycles <= bound, $sformatf("%s ended after %0d cycles, bound %0d",
                                                          tag, cycles, bound));
    cbr_tb.measure({tag, "_cycles"}, real'(cycles));
    settle_errors++;
  endtask

  task automatic check_settle_log(input logic [31:0] addr, input string tag);
    logic [31:0] value;
    reg_read(SETTLE_ERR_COUNT_OFFSET, value, tag);
    cbr_tb.check_eq(value, 32'(settle_errors), {tag, " SETTLE_ERR_COUNT"});
    reg_read(SETTLE_ERR_ADDR_OFFSET, value, tag);
    cbr_tb.check_eq(value, addr & SETTLE_ERR_ADDR_ADDR_MASK, {tag, " SETTLE_ERR_ADDR"});
    check_irq_bit(IRQ_RAW_HOST_SETTLE_LSB, 1'b1, {tag, " IRQ_RAW.HOST_SETTLE"});
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, {tag, " irq"});
  endtask

  initial begin
    logic [31:0] status;
    logic [31:0] value;
    logic [31:0] last_error;
    int          cycles;

    patrol_bench_start("host_settle_retry");
    cbr_tb.preload_sector_random(0, RAW_SECTOR, 32'hA101);
    cbr_tb.preload_sector_random(0, HOST_SECTOR0, 32'hA102);
    cbr_tb.preload_sector_random(1, HOST_SECTOR1, 32'hA103);
    host_psect[0][HOST_SECTOR0] = 1'b1;
    host_psect[1][HOST_SECTOR1] = 1'b1;
    patrol_bench_ready();
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test mode");
    reg_write(CFG_SETTLE_TIMEOUT_OFFSET, TIMEOUT, "CFG_SETTLE_TIMEOUT");
    reg_write(IRQ_EN_OFFSET, IRQ_EN_HOST_SETTLE_MASK, "IRQ_EN");
    host_read_bounded(host_addr(0, HOST_SECTOR0, 1, 0), "before the fault");

    // Nominal code left unsettled by a raw read that timed out
    cbr_tb.u_flash.set_settle_stuck(0, 1'b1);
    raw_start(0, 170, "raw read");
    raw_wait(status, "raw read");
    cbr_tb.check_eq(field(status, RAW_STATUS_STATUS_MASK, RAW_STATUS_STATUS_LSB),
                    RAW_STATUS_STATUS_SETTLE_TIMEOUT, "raw read status");
    error_read(host_addr(0, HOST_SECTOR0, 2, 1), 2 * TIMEOUT + ERROR_SLACK, "first read");
    last_error = host_addr(0, HOST_SECTOR0, 3, 2);
    error_read(last_error, 2 * TIMEOUT + ERROR_SLACK, "second read");
    check_settle_log(last_error, "after two errors");
    reg_read(ECC_UNCORR_COUNT_OFFSET, value, "ECC_UNCORR_COUNT");
    cbr_tb.check_eq(value, 32'd0, "settle errors are not ECC errors");

    // The other bank is unaffected
    cbr_tb.host_read_check(host_addr(1, HOST_SECTOR1, 4, 3), "other bank", 1'b1, 3'd2, cycles);

    // A host read that arrives while a client code is still unsettled
    reg_write(IRQ_RAW_OFFSET, IRQ_RAW_HOST_SETTLE_MASK, "HOST_SETTLE clear");
    raw_start(0, 60, "raw read with a host read");
    cbr_tb.wait_cycles(20);
    last_error = host_addr(0, HOST_SECTOR0, 5, 0);
    error_read(last_error, 2 * TIMEOUT + ERROR_SLACK, "read during the raw read");
    raw_wait(status, "raw read with a host read");
    check_settle_log(last_error, "during the raw read");

    // Settle-done works again and so do the reads
    cbr_tb.u_flash.set_settle_stuck(0, 1'b0);
    host_read_bounded(host_addr(0, HOST_SECTOR0, 6, 1), "after the release");
    host_read_bounded(host_addr(0, HOST_SECTOR0, 6, 2), "buffer hit after the release");
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(host_addr(0, HOST_SECTOR0, 7, 3), "idle bank", 1'b1, 3'd2, cycles);

    // Log clears
    reg_write(SETTLE_ERR_COUNT_OFFSET, 32'd0, "SETTLE_ERR_COUNT clear");
    reg_read(SETTLE_ERR_COUNT_OFFSET, value, "SETTLE_ERR_COUNT");
    cbr_tb.check_eq(value, 32'd0, "SETTLE_ERR_COUNT cleared by a write");
    reg_write(IRQ_RAW_OFFSET, IRQ_RAW_HOST_SETTLE_MASK, "HOST_SETTLE clear");
    cbr_tb.wait_cycles(2);
    cbr_tb.check_eq(cbr_tb.irq, 1'b0, "irq low after the clear");

    check_host_reads("host_settle_retry");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
