// =============================================================================
// host_first_cycle.sv : transfers in the first cycle after each reset
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // The read is presented at the first rising edge with rst_n high, is held
  // while the bank loads its records, and must then return the model's data.
  task automatic first_cycle_read(input logic [31:0] addr, input string tag);
    logic [31:0] data;
    logic        resp;
    int          cycles;
    void'(cbr_tb.ref_model.host_read(addr));
    cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
    cbr_tb.check_eq(resp, 1'b0, {tag, " OKAY"});
    cbr_tb.check_eq(data, cbr_tb.ref_model.host_word(addr), {tag, " data"});
    cbr_tb.check(cycles >= cbr_tb.ref_model.rd_wait + 3, $sformatf(
                 "%s held (%0d cycles)", tag, cycles));
    cbr_tb.check(!cbr_tb.u_ahb.aborted, {tag, " not lost"});
    cbr_tb.note($sformatf("%s: data phase %0d cycles from reset release", tag, cycles));
  endtask

  initial begin
    logic [31:0] data;
    logic        slverr;
    logic        resp;
    int          cycles;

    cbr_tb.begin_test("host_first_cycle");
    cbr_tb.preload_sector_random(0, 2, 32'h7001);
    cbr_tb.preload_sector_random(1, 250, 32'h7002);

    // AHB read in the first cycle after the power-on reset
    cbr_tb.reset_dut();
    first_cycle_read(line_addr(0, 2, 7, 1), "power-on");
    cbr_tb.wait_bank_ready();

    // APB read and write in the first cycle after a reset
    cbr_tb.reset_dut(3);
    cbr_tb.u_apb.read(cbr_regs_pkg::ID_OFFSET, data, slverr);
    cbr_tb.check_eq(data, cbr_regs_pkg::ID_RESET, "APB read in the first cycle");
    cbr_tb.check_eq(slverr, 1'b0, "APB read in the first cycle OKAY");
    cbr_tb.reset_dut(3);
    cbr_tb.u_apb.write(cbr_regs_pkg::IRQ_EN_OFFSET, 32'h0000_0003, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "APB write in the first cycle OKAY");
    cbr_tb.apb_check(cbr_regs_pkg::IRQ_EN_OFFSET, 32'h0000_0003, "APB write in the first cycle");
    cbr_tb.wait_bank_ready();

    // reset in the middle of a miss, then a read in the first cycle after it
    cbr_tb.wait_banks_idle();
    fork
      cbr_tb.u_ahb.read(line_addr(1, 250, 100, 0), 3'd2, data, resp, cycles);
      begin
        cbr_tb.wait_cycles(6);
        cbr_tb.reset_dut(2);
      end
    join
    cbr_tb.check(cbr_tb.u_ahb.aborted, "read cut by reset is aborted");
    first_cycle_read(line_addr(1, 250, 100, 2), "after mid-read reset");
    cbr_tb.wait_bank_ready();

    // reset during the record load, then again a first-cycle read
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(line_addr(0, 2, 9, 0), "buffered before reset", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(line_addr(0, 2, 9, 1), "buffered before reset", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, 1, "line buffered before reset");
    cbr_tb.reset_dut(4);
    cbr_tb.wait_cycles(40);
    cbr_tb.check(cbr_tb.bank_ready !== 2'b11, "banks still loading");
    cbr_tb.reset_dut(1);
    first_cycle_read(line_addr(0, 2, 8, 3), "after reset during load");

    // a buffered line is gone after reset
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(line_addr(0, 2, 9, 2), "buffers cleared by reset", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, cbr_tb.ref_model.rd_wait + 3, "miss after reset");

    cbr_tb.finish();
  end

endmodule
