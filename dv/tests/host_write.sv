// =============================================================================
// host_write.sv : AHB writes get the two-cycle ERROR and change nothing
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam logic [1:0] TRANS_NONSEQ = 2'b10;

  initial begin
    int          cycles;
    logic        resp;
    logic [31:0] addr;
    logic [31:0] original;
    int          pulses;

    cbr_tb.begin_test("host_write");
    cbr_tb.preload_sector_random(0, 6, 32'h5001);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    addr = {10'd0, 1'b0, 8'd6, 9'd44, 2'd1, 2'b00};
    cbr_tb.wait_bank_idle(0);
    cbr_tb.host_read_check(addr, "before writes", 1'b1, 3'd2, cycles);
    original = cbr_tb.ref_model.host_word(addr);
    pulses   = cbr_tb.u_flash.prog_pulses[0] + cbr_tb.u_flash.erase_pulses[0];

    // every size, to a buffered line, an unbuffered line and the other bank
    for (int size = 0; size < 3; size++) begin
      cbr_tb.u_ahb.write(addr, 3'(size), 32'h1234_5678, resp, cycles);
      cbr_tb.check_eq(resp, 1'b1, $sformatf("write size %0d ERROR", size));
      cbr_tb.check_eq(cycles, 2, $sformatf("write size %0d two cycles", size));
      cbr_tb.check(cbr_tb.u_ahb.item_error_ok[0], $sformatf("write size %0d ERROR then ready", size
                   ));
    end
    cbr_tb.u_ahb.write({10'd0, 1'b0, 8'd6, 9'd300, 4'd0}, 3'd2, '0, resp, cycles);
    cbr_tb.check(resp === 1'b1 && cycles == 2, "write to an unbuffered line");
    cbr_tb.u_ahb.write({10'd0, 1'b1, 8'd6, 9'd3, 4'd0}, 3'd2, '1, resp, cycles);
    cbr_tb.check(resp === 1'b1 && cycles == 2, "write to bank 1");

    // the buffered line is still there and unchanged
    cbr_tb.host_read_check(addr, "after writes", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, 1, "write did not invalidate the buffer");
    cbr_tb.check_eq(cbr_tb.ref_model.host_word(addr), original, "cells unchanged");

    // write and read back to back in one pipeline
    cbr_tb.u_ahb.clear_plan();
    cbr_tb.u_ahb.add_item(addr, TRANS_NONSEQ, 3'd2, 3'd0, 1'b1, 32'hDEAD_BEEF);
    cbr_tb.u_ahb.add_item(addr, TRANS_NONSEQ);
    cbr_tb.u_ahb.add_item(addr + 32'd4, TRANS_NONSEQ, 3'd2, 3'd0, 1'b1, 32'hDEAD_BEEF);
    cbr_tb.u_ahb.add_item(addr + 32'd4, TRANS_NONSEQ);
    cbr_tb.u_ahb.execute();
    cbr_tb.check(
        cbr_tb.u_ahb.item_resp[0] === 1'b1 && cbr_tb.u_ahb.item_cycles[0] == 2
                 && cbr_tb.u_ahb.item_error_ok[0],
        "pipelined write ERROR");
    cbr_tb.check(
        cbr_tb.u_ahb.item_resp[2] === 1'b1 && cbr_tb.u_ahb.item_cycles[2] == 2
                 && cbr_tb.u_ahb.item_error_ok[2],
        "second pipelined write ERROR");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_resp[1], 1'b0, "read after write OKAY");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_data[1], original, "read after write data");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_cycles[1], 1, "read after write hits");
    cbr_tb.check_eq(cbr_tb.u_ahb.item_data[3], cbr_tb.ref_model.host_word(addr + 32'd4),
                    "second read after write data");
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[0] + cbr_tb.u_flash.erase_pulses[0], pulses,
                    "no pulse from a write");

    cbr_tb.finish();
  end

endmodule
