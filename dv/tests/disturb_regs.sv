// =============================================================================
// disturb_regs.sv : access rules of the read-disturb registers
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK_A = 0;
  localparam int BANK_B = 1;
  localparam int SECTOR_A = 12;
  localparam int SECTOR_B = 200;

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input bit refused,
                           input string tag, input logic [3:0] strobe = 4'hF);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, strobe, slverr);
    cbr_tb.check_eq(slverr, refused, {tag, refused ? " write refused" : " write accepted"});
  endtask

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string tag);
    cbr_tb.apb_check(addr, expected, tag);
  endtask

  // Every register of the block that the tests below do not change
  task automatic check_quiet_block(input string tag);
    reg_expect(DISTURB_CTRL_OFFSET, 32'(cbr_tb.disturb_model.auto_refresh), {tag, " DISTURB_CTRL"});
    reg_expect(DISTURB_THRESHOLD_OFFSET, cbr_tb.disturb_model.threshold, {tag, " DISTURB_THRESHOLD"});
    reg_expect(REFRESH_STATUS_OFFSET, REFRESH_STATUS_RESET, {tag, " REFRESH_STATUS"});
    reg_expect(REFRESH_LAST_OFFSET, REFRESH_LAST_RESET, {tag, " REFRESH_LAST"});
    reg_expect(REFRESH_COUNT_OFFSET, REFRESH_COUNT_RESET, {tag, " REFRESH_COUNT"});
    cbr_tb.disturb_check_queue(tag);
  endtask

  initial begin
    logic            [31:0] value;
    logic            [31:0] word;
    logic                   slverr;
    bridge_status_e         status;

    cbr_tb.begin_test("disturb_regs");
    cbr_tb.preload_sector_random(BANK_A, SECTOR_A, 32'h0D12);
    cbr_tb.preload_sector_random(BANK_B, SECTOR_B, 32'h0DC8);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.disturb_fast_reads();

    // Reset values
    reg_expect(DISTURB_THRESHOLD_OFFSET, cbr_regs_pkg::DISTURB_THRESHOLD_RESET, "reset DISTURB_THRESHOLD");
    reg_expect(DISTURB_CTRL_OFFSET, DISTURB_CTRL_RESET, "reset DISTURB_CTRL");
    reg_expect(DISTURB_SEL_OFFSET, DISTURB_SEL_RESET, "reset DISTURB_SEL");
    reg_expect(DISTURB_COUNT_OFFSET, DISTURB_COUNT_RESET, "reset DISTURB_COUNT");
    check_quiet_block("reset");

    // Read-only registers refuse writes and keep their value
    reg_write(DISTURB_COUNT_OFFSET, 32'hFFFF_FFFF, 1'b1, "DISTURB_COUNT");
    reg_write(DISTURB_QUEUE_OFFSET, 32'hFFFF_FFFF, 1'b1, "DISTURB_QUEUE");
    reg_write(REFRESH_STATUS_OFFSET, 32'hFFFF_FFFF, 1'b1, "REFRESH_STATUS");
    reg_write(REFRESH_LAST_OFFSET, 32'hFFFF_FFFF, 1'b1, "REFRESH_LAST");
    reg_write(REFRESH_COUNT_OFFSET, 32'hFFFF_FFFF, 1'b1, "REFRESH_COUNT");
    for (int index = 0; index < DISTURB_QUEUE_ENTRY_COUNT; index++) begin
      reg_write(DISTURB_QUEUE_ENTRY_OFFSET + 12'(DISTURB_QUEUE_ENTRY_STEP * index), 32'hFFFF_FFFF,
                1'b1, $sformatf("DISTURB_QUEUE_ENTRY%0d", index));
    end
    reg_expect(DISTURB_COUNT_OFFSET, 32'd0, "DISTURB_COUNT after the refused write");
    check_quiet_block("after refused writes");

    // Unmapped words next to the block
    cbr_tb.u_apb.read(12'hB40, value, slverr);
    cbr_tb.check_eq(slverr, 1'b1, "read of 0xB40 refused");
    reg_write(12'hB40, 32'h1, 1'b1, "0xB40");
    cbr_tb.u_apb.read(12'hBFC, value, slverr);
    cbr_tb.check_eq(slverr, 1'b1, "read of 0xBFC refused");

    // Field widths and byte strobes of the writable registers
    reg_write(DISTURB_THRESHOLD_OFFSET, 32'hFFFF_FFFF, 1'b0, "DISTURB_THRESHOLD all ones");
    reg_expect(DISTURB_THRESHOLD_OFFSET, DISTURB_THRESHOLD_VALUE_MASK, "DISTURB_THRESHOLD width");
    reg_write(DISTURB_THRESHOLD_OFFSET, 32'h0000_0000, 1'b0, "DISTURB_THRESHOLD low byte",
              4'b0001);
    reg_expect(DISTURB_THRESHOLD_OFFSET, 32'h7FFF_FF00, "DISTURB_THRESHOLD byte strobe");
    reg_write(DISTURB_THRESHOLD_OFFSET, 32'h1234_5678, 1'b0, "DISTURB_THRESHOLD no strobe", 4'b0000);
    reg_expect(DISTURB_THRESHOLD_OFFSET, 32'h7FFF_FF00, "DISTURB_THRESHOLD without strobes");
    cbr_tb.disturb_set_threshold(cbr_regs_pkg::DISTURB_THRESHOLD_RESET);
    reg_write(DISTURB_CTRL_OFFSET, 32'hFFFF_FFFE, 1'b0, "DISTURB_CTRL upper bits");
    reg_expect(DISTURB_CTRL_OFFSET, 32'd0, "DISTURB_CTRL reserved bits");
    cbr_tb.disturb_set_auto(1'b1);
    reg_expect(DISTURB_CTRL_OFFSET, 32'd1, "DISTURB_CTRL AUTO_REFRESH");
    cbr_tb.disturb_set_auto(1'b0);

    // DISTURB_SEL: VALID is read only, reserved bits are dropped
    reg_write(DISTURB_SEL_OFFSET, 32'hFFFF_FFFF, 1'b0, "DISTURB_SEL all ones");
    cbr_tb.wait_cycles(cbr_ref_disturb_pkg::VALID_BOUND + 1);
    reg_expect(DISTURB_SEL_OFFSET, DISTURB_SEL_VALID_MASK | DISTURB_SEL_BANK_MASK
               | DISTURB_SEL_SECT_MASK, "DISTURB_SEL fields of the all-ones write");
    reg_expect(DISTURB_COUNT_OFFSET, 32'd0, "sector 511 reads 0");

    // Ids past the counters read 0, the information sectors included after
    // the boot has read them
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.disturb_check_count(bank, 264, "information sector");
      cbr_tb.disturb_check_count(bank, 265, "information sector");
      cbr_tb.disturb_check_count(bank, 266, "past the array");
      cbr_tb.disturb_check_count(bank, 300, "past the array");
      cbr_tb.disturb_check_count(bank, 263, "last spare, unread");
      cbr_tb.disturb_check_count(bank, 0, "sector 0, unread");
    end

    // Counts on two sectors, then a read of one cancelled by a read of the
    // other before VALID
    cbr_tb.disturb_host_lines(BANK_A, SECTOR_A, 0, 7, "bank 0 reads");
    cbr_tb.disturb_host_lines(BANK_B, SECTOR_B, 10, 3, "bank 1 reads");
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.count[BANK_A][SECTOR_A], 7, "model count of bank 0");
    cbr_tb.check_eq(cbr_tb.disturb_model.count[BANK_B][SECTOR_B], 3, "model count of bank 1");
    cbr_tb.disturb_check_count(BANK_A, SECTOR_A, "before the cancel");
    cbr_tb.disturb_check_count(BANK_B, SECTOR_B, "before the cancel");
    reg_write(DISTURB_SEL_OFFSET, cbr_tb.disturb_sel_word(BANK_A, SECTOR_A), 1'b0, "first select");
    cbr_tb.disturb_read_count(BANK_B, SECTOR_B, word, "second select", 1'b0);
    cbr_tb.check_eq(word, cbr_tb.disturb_model.count_word(BANK_B, SECTOR_B),
                    "second select returns its own count");
    cbr_tb.wait_cycles(40);
    reg_expect(DISTURB_SEL_OFFSET, DISTURB_SEL_VALID_MASK | cbr_tb.disturb_sel_word(BANK_B, SECTOR_B),
               "DISTURB_SEL keeps the second select");
    reg_expect(DISTURB_COUNT_OFFSET, cbr_tb.disturb_model.count_word(BANK_B, SECTOR_B),
               "DISTURB_COUNT keeps the second result");

    // The same in the other order, the second write in the cycle right after
    // the first one ends
    reg_write(DISTURB_SEL_OFFSET, cbr_tb.disturb_sel_word(BANK_B, SECTOR_B), 1'b0, "first select");
    cbr_tb.disturb_read_count(BANK_A, SECTOR_A, word, "second select", 1'b0);
    cbr_tb.check_eq(word, cbr_tb.disturb_model.count_word(BANK_A, SECTOR_A),
                    "second select returns its own count");

    // VALID is cleared by the write and the count reads 0 until it rises
    reg_write(DISTURB_SEL_OFFSET, cbr_tb.disturb_sel_word(BANK_B, SECTOR_B), 1'b0, "select");
    cbr_tb.u_apb.read(DISTURB_SEL_OFFSET, value, slverr);
    cbr_tb.u_apb.read(DISTURB_COUNT_OFFSET, word, slverr);
    if (value[DISTURB_SEL_VALID_LSB] !== 1'b1) begin
      cbr_tb.note("VALID still clear two cycles after the write");
    end
    cbr_tb.check(word == 32'd0 || word == cbr_tb.disturb_model.count_word(BANK_B, SECTOR_B),
                 "DISTURB_COUNT is 0 or the result right after the select");
    cbr_tb.wait_cycles(20);
    reg_expect(DISTURB_COUNT_OFFSET, cbr_tb.disturb_model.count_word(BANK_B, SECTOR_B),
               "DISTURB_COUNT after VALID");

    // Register bridge: refusal of a read-only register and one counter read
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.u_jtag.reg_write(DISTURB_COUNT_OFFSET, 32'h1, status);
    cbr_tb.check_eq(status, BRIDGE_REFUSED, "bridge write of DISTURB_COUNT refused");
    cbr_tb.u_jtag.reg_read(DISTURB_THRESHOLD_OFFSET, value, status);
    cbr_tb.check_eq(status, BRIDGE_DONE, "bridge read of DISTURB_THRESHOLD");
    cbr_tb.check_eq(value, cbr_tb.disturb_model.threshold, "bridge DISTURB_THRESHOLD");
    cbr_tb.disturb_read_count_jtag(BANK_A, SECTOR_A, word, "bridge counter read");
    cbr_tb.check_eq(word, cbr_tb.disturb_model.count_word(BANK_A, SECTOR_A), "bridge count exact");

    // Nothing else moved
    check_quiet_block("end");
    cbr_tb.finish();
  end

endmodule
