// =============================================================================
// host_idle_busy.sv : IDLE, BUSY, deselected cycles and other-slave stalls
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_BUSY = 2'b01;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam logic [1:0] TRANS_SEQ = 2'b11;
  localparam logic [2:0] BURST_INCR = 3'd1;

  function automatic logic [31:0] line_addr(input int bank, input int line, input int word);
    return {10'd0, 1'(bank), 8'd21, 9'(line), 2'(word), 2'b00};
  endfunction

  initial begin
    bit               ok;
    int               cycles;
    logic      [31:0] expected;
    static int        zero_wait[5] = '{1, 4, 5, 8, 10};

    cbr_tb.begin_test("host_idle_busy");
    cbr_tb.preload_sector_random(0, 21, 32'h6001);
    cbr_tb.preload_sector_random(1, 21, 32'h6002);
    cbr_tb.reset_dut();

    // IDLE while the banks load, then after
    cbr_tb.u_ahb.idle(5, ok);
    cbr_tb.check(ok, "IDLE during record load gets zero-wait OKAY");
    cbr_tb.wait_bank_ready();
    cbr_tb.u_ahb.idle(5, ok);
    cbr_tb.check(ok, "IDLE gets zero-wait OKAY");

    // a read whose address phase waits behind another slave's long data phase
    cbr_tb.wait_banks_idle();
    expected = cbr_tb.ref_model.host_word(line_addr(0, 3, 1));
    void'(cbr_tb.ref_model.host_read(line_addr(0, 3, 1)));
    cbr_tb.u_ahb.clear_plan();
    cbr_tb.u_ahb.add_item(32'h0, TRANS_NONSEQ, 3'd2, 3'd0, 1'b0, '0, 1'b0, 6);
    cbr_tb.u_ahb.add_item(line_addr(0, 3, 1), TRANS_NONSEQ);
    cbr_tb.u_ahb.add_item(32'h0, TRANS_NONSEQ, 3'd2, 3'd0, 1'b0, '0, 1'b0, 3);
    cbr_tb.u_ahb.add_item(line_addr(0, 3, 2), TRANS_NONSEQ);
    cbr_tb.u_ahb.execute();
    cbr_tb.check_eq(cbr_tb.u_ahb.item_cycles[0], 7, "other slave stall");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_data[1], expected, "read after other-slave stall");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_resp[1], 1'b0, "read after stall OKAY");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_cycles[1], cbr_tb.ref_model.rd_wait + 3,
                    "miss after other-slave stall");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_data[3], cbr_tb.ref_model.host_word(line_addr(0, 3, 2)),
                    "hit after other-slave stall");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_cycles[3], 1, "hit after stall");

    // deselected NONSEQ to this slave's address range must be ignored
    cbr_tb.u_ahb.clear_plan();
    cbr_tb.u_ahb.add_item(line_addr(1, 9, 0), TRANS_NONSEQ, 3'd2, 3'd0, 1'b0, '0, 1'b0, 0);
    cbr_tb.u_ahb.add_item(line_addr(1, 9, 0), TRANS_IDLE);
    cbr_tb.u_ahb.execute();
    cbr_tb.wait_cycles(20);
    cbr_tb.check_eq(
        cbr_tb.u_flash.last_read_line[1] == 9 && cbr_tb.u_flash.last_read_psect[1] == 21, 1'b0,
        "deselected transfer made no macro read");

    // BUSY and IDLE between the beats of an undefined-length burst
    cbr_tb.wait_banks_idle();
    for (int beat = 0; beat < 6; beat++) begin
      void'(cbr_tb.ref_model.host_read(line_addr(1, 30 + beat / 4, beat % 4)));
    end
    cbr_tb.u_ahb.clear_plan();
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 0), TRANS_NONSEQ, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 1), TRANS_BUSY, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 1), TRANS_SEQ, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 2), TRANS_SEQ, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 3), TRANS_BUSY, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 3), TRANS_BUSY, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 30, 3), TRANS_SEQ, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 31, 0), TRANS_SEQ, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 31, 1), TRANS_BUSY, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(line_addr(1, 31, 1), TRANS_SEQ, 3'd2, BURST_INCR);
    cbr_tb.u_ahb.add_item(32'h0, TRANS_IDLE);
    cbr_tb.u_ahb.execute();
    foreach (cbr_tb.u_ahb.item_resp[item]) begin
      cbr_tb.check_eq(cbr_tb.u_ahb.item_resp[item], 1'b0, $sformatf("burst item %0d OKAY", item));
    end
    foreach (zero_wait[index]) begin
      automatic int item = zero_wait[index];
      cbr_tb.check_eq(cbr_tb.u_ahb.item_cycles[item], 1, $sformatf(
                      "BUSY/IDLE item %0d zero wait", item));
    end
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data.size(), 6, "six data beats");
    for (int beat = 0; beat < 6 && beat < cbr_tb.u_ahb.rd_data.size(); beat++) begin
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], cbr_tb.ref_model.host_word(
                      line_addr(1, 30 + beat / 4, beat % 4)), $sformatf("beat %0d data", beat));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[beat],
                      beat % 4 == 0 ? cbr_tb.ref_model.rd_wait + 3 : 1, $sformatf(
                      "beat %0d cycles", beat));
    end

    cbr_tb.u_ahb.idle(3, ok);
    cbr_tb.check(ok, "IDLE after burst");
    cbr_tb.finish();
  end

endmodule
