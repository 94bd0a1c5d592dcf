// =============================================================================
// host_erased.sv : erased lines read as all ones with nothing logged
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  initial begin
    int          cycles;
    logic [31:0] addr;
    logic [31:0] data;
    logic        resp;

    cbr_tb.begin_test("host_erased");

    // no weak tails, so no erased cell reaches the nominal code
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 18.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    for (int index = 0; index < 24; index++) begin
      addr = {10'd0, 1'(index % 2), 8'(index * 11), 9'(index * 37), 2'(index % 4), 2'b00};
      cbr_tb.wait_bank_idle(index % 2);
      cbr_tb.host_read_check(addr, "erased", 1'b1, 3'd2, cycles);
      cbr_tb.u_ahb.read(addr ^ 32'hC, 3'd2, data, resp, cycles);
      cbr_tb.check_eq(data, 32'hFFFF_FFFF, "erased word is all ones");
      cbr_tb.check_eq(resp, 1'b0, "erased word OKAY");
    end

    // a line with every check cell erased too is a codeword
    cbr_tb.check_eq(cbr_tb.ref_model.encode('1), {CODE_W{1'b1}}, "all-ones codeword");

    cbr_tb.check_eq(cbr_tb.ref_model.corr_count, 0, "model logs nothing");
    cbr_tb.check_ecc_log("erased");
    cbr_tb.apb_check(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, 32'd0, "no correction logged");
    cbr_tb.apb_check(cbr_regs_pkg::ECC_UNCORR_COUNT_OFFSET, 32'd0, "no uncorrectable logged");

    cbr_tb.finish();
  end

endmodule
