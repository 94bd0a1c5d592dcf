// =============================================================================
// host_single.sv : single host reads of erased and programmed sectors
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  initial begin
    int               cycles;
    logic      [31:0] addr;
    static int        sectors[5][2] = '{'{0, 0}, '{0, 17}, '{0, 255}, '{1, 3}, '{1, 128}};

    cbr_tb.begin_test("host_single");

    // programmed sectors in both banks, sector 42 of each bank left erased
    foreach (sectors[index]) begin
      cbr_tb.preload_sector_random(sectors[index][0], sectors[index][1], 32'h1000 + index);
    end

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // a miss then a hit on each word of one line per sector
    foreach (sectors[index]) begin
      for (int line = 0; line < 3; line++) begin
        cbr_tb.wait_banks_idle();
        for (int word = 0; word < 4; word++) begin
          addr = {
            10'd0, 1'(sectors[index][0]), 8'(sectors[index][1]), 9'(line * 97 + 5), 2'(word), 2'b00
          };
          cbr_tb.host_read_check(addr, "programmed", 1'b1, 3'd2, cycles);
        end
      end
    end

    // erased sector
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int line = 0; line < 4; line++) begin
        cbr_tb.wait_banks_idle();
        addr = {10'd0, 1'(bank), 8'd42, 9'(line * 131), 2'(line), 2'b00};
        cbr_tb.host_read_check(addr, "erased", 1'b1, 3'd2, cycles);
      end
    end

    // byte and halfword reads return the aligned word
    cbr_tb.wait_banks_idle();
    addr = {10'd0, 1'b0, 8'd17, 9'd300, 2'd1, 2'b00};
    cbr_tb.host_read_check(addr | 32'd3, "byte", 1'b1, 3'd0, cycles);
    cbr_tb.host_read_check(addr | 32'd2, "halfword", 1'b1, 3'd1, cycles);
    cbr_tb.host_read_check(addr | 32'd1, "byte", 1'b1, 3'd0, cycles);

    // address bits above the 4 MB window alias
    cbr_tb.host_read_check(addr | 32'hFFC0_0000, "alias", 1'b1, 3'd2, cycles);

    cbr_tb.finish();
  end

endmodule
