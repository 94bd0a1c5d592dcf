// =============================================================================
// host_remap_first.sv : first-cycle read of a remapped sector after reset
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int STATE_MAPPED = 1;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // The read is presented at the first rising edge after reset, before the
  // record load has swapped the CAM. It must wait for the bank and then be
  // served from the spare.
  task automatic first_read(input int bank, input int sector, input int line, input string tag);
    logic                 [31:0] data;
    logic                        resp;
    int                          cycles;
    logic                 [31:0] addr;
    logic                 [31:0] main_word;
    cbr_ref_pkg::decode_t        main_line;
    addr      = line_addr(bank, sector, line, 2);
    main_line = cbr_tb.ref_model.decode(cbr_tb.u_flash.read_ideal(bank, sector, line, 128));
    main_word = main_line.data[95:64];
    void'(cbr_tb.ref_model.host_read(addr));
    cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
    cbr_tb.check(cbr_tb.bank_ready[bank] === 1'b1, {tag, " completed only once the bank is ready"});
    cbr_tb.check_eq(resp, 1'b0, {tag, " OKAY"});
    cbr_tb.check_eq(data, cbr_tb.ref_model.host_word(addr), {tag, " spare data"});
    cbr_tb.check(data !== main_word, {tag, " not the main sector's data"});
    cbr_tb.check_eq(cbr_tb.u_flash.last_read_psect[bank], cbr_tb.ref_model.phys_sector(bank, sector
                    ), {tag, " macro read of the spare"});
    cbr_tb.note($sformatf("%s: held %0d cycles", tag, cycles));
  endtask

  initial begin
    logic [9:0] table0[SPARES];
    logic [9:0] table1[SPARES];

    cbr_tb.begin_test("host_remap_first");

    foreach (table0[spare]) begin
      table0[spare] = '0;
      table1[spare] = '0;
    end
    table0[6] = {2'(STATE_MAPPED), 8'd99};
    table1[4] = {2'(STATE_MAPPED), 8'd33};
    cbr_tb.preload_record(0, 0, 7, table0);
    cbr_tb.preload_record(1, 0, 1, table1);
    cbr_tb.preload_sector_random(0, 99, 32'hB001);
    cbr_tb.preload_sector_random(0, 262, 32'hB002);
    cbr_tb.preload_sector_random(1, 33, 32'hB003);
    cbr_tb.preload_sector_random(1, 260, 32'hB004);

    cbr_tb.reset_dut();
    first_read(1, 33, 10, "bank 1 power-on");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(1, 33), 260, "model maps bank 1 sector 33");

    // again after a reset with the banks ready, and on the other bank
    cbr_tb.wait_bank_ready();
    cbr_tb.reset_dut(2);
    first_read(0, 99, 500, "bank 0 after reset");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(0, 99), 262, "model maps bank 0 sector 99");

    // a burst in the first cycle, crossing into the next line
    cbr_tb.wait_bank_ready();
    cbr_tb.reset_dut(3);
    begin
      logic [31:0] start;
      logic [31:0] expected[4];
      start = line_addr(1, 33, 20, 2);
      cbr_tb.u_ahb.burst_read(start, 3'd3);
      for (int beat = 0; beat < 4; beat++) begin
        expected[beat] =
            cbr_tb.ref_model.host_word(cbr_tb.u_ahb.beat_address(start, 3'd3, 3'd2, beat));
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[beat], 1'b0, $sformatf(
                        "first-cycle burst beat %0d OKAY", beat));
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], expected[beat], $sformatf(
                        "first-cycle burst beat %0d spare data", beat));
      end
    end

    cbr_tb.finish();
  end

endmodule
