// =============================================================================
// host_ecc.sv : single and double errors on data and check cells
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 33;

  // Moves one cell across the nominal code, so it reads the other value.
  function automatic void flip_cell(input int line, input int bit_index);
    real threshold;
    threshold = cbr_tb.u_flash.peek_threshold(BANK, SECTOR, line, bit_index);
    cbr_tb.u_flash.force_threshold(BANK, SECTOR, line, bit_index,
                                   threshold < real'(cbr_tb.ref_model.nominal_ref) ? 170.0 : 90.0);
  endfunction

  function automatic logic [31:0] line_addr(input int line, input int word);
    return {10'd0, 1'(BANK), 8'(SECTOR), 9'(line), 2'(word), 2'b00};
  endfunction

  // First read of a line is a miss that goes through the decoder; a second
  // read of another word either hits or, for an uncorrectable line, misses
  // again because nothing was filled.
  task automatic read_twice(input int line, input int word, input string tag);
    int cycles;
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(line, word), {tag, " first"}, 1'b1, 3'd2, cycles);
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(line, (word + 1) % 4), {tag, " second"}, 1'b1, 3'd2, cycles);
    cbr_tb.check_ecc_log(tag);
  endtask

  task automatic check_irq(input logic [31:0] expected, input string tag);
    logic [31:0] data;
    logic        slverr;
    cbr_tb.u_apb.read(cbr_regs_pkg::IRQ_RAW_OFFSET, data, slverr);
    cbr_tb.check_eq(data & 32'h3, expected, {tag, " IRQ_RAW ECC bits"});
    cbr_tb.u_apb.write(cbr_regs_pkg::IRQ_RAW_OFFSET, 32'h3, 4'hF, slverr);
  endtask

  initial begin
    cbr_tb.begin_test("host_ecc");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 18.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h4001);

    // single errors
    flip_cell(1, 5);
    flip_cell(2, 130);
    flip_cell(3, 136);
    flip_cell(4, 127);
    flip_cell(5, 128);

    // double errors
    flip_cell(10, 3);
    flip_cell(10, 77);
    flip_cell(11, 128);
    flip_cell(11, 135);
    flip_cell(12, 64);
    flip_cell(12, 133);
    flip_cell(13, 0);
    flip_cell(13, 136);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    read_twice(0, 0, "clean line");
    check_irq(32'h0, "clean line");

    read_twice(1, 0, "single data bit 5");
    check_irq(32'h1, "single");
    read_twice(2, 1, "single check bit 130");
    read_twice(3, 2, "single parity bit 136");
    read_twice(4, 3, "single data bit 127");
    read_twice(5, 0, "single check bit 128");
    check_irq(32'h1, "single");

    read_twice(10, 0, "double data bits");
    check_irq(32'h2, "double");
    read_twice(11, 2, "double check bits");
    read_twice(12, 1, "double data and check");
    read_twice(13, 3, "double data and parity");
    check_irq(32'h2, "double");

    // the counters clear on any write
    begin
      logic slverr;
      cbr_tb.u_apb.write(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, 32'd0, 4'hF, slverr);
      cbr_tb.u_apb.write(cbr_regs_pkg::ECC_UNCORR_COUNT_OFFSET, 32'd0, 4'hF, slverr);
      cbr_tb.ref_model.corr_count   = 0;
      cbr_tb.ref_model.uncorr_count = 0;
    end
    read_twice(20, 0, "after clear");
    read_twice(10, 1, "double again");

    cbr_tb.finish();
  end

endmodule
