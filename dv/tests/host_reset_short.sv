// =============================================================================
// host_reset_short.sv : short resets at random points, first-cycle reads
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int STATE_MAPPED = 1;
  localparam int ROUNDS = 30;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  initial begin
    logic [  9:0] entries  [SPARES];
    logic [136:0] codeword;
    logic [ 31:0] addr;
    logic [ 31:0] data;
    logic         resp;
    int           cycles;
    int           length;

    cbr_tb.begin_test("host_reset_short");

    // bank 0 maps sector 12 to spare 5; copy 1 of its record has one cell
    // flipped, so the slot is not clean and every boot may rewrite it
    foreach (entries[spare]) entries[spare] = '0;
    entries[5] = {2'(STATE_MAPPED), 8'd12};
    cbr_tb.preload_record(0, 0, 4, entries);
    codeword = cbr_tb.ref_model.record_codeword(4, entries);
    codeword[40] = ~codeword[40];
    cbr_tb.u_flash.preload_line(0, PSECT_INFO_BASE, LOG_SLOTS + 0, codeword);
    cbr_tb.preload_sector_random(0, 12, 32'hF001);
    cbr_tb.preload_sector_random(0, 261, 32'hF002);
    cbr_tb.preload_sector_random(1, 12, 32'hF003);

    cbr_tb.reset_dut();
    for (int round = 0; round < ROUNDS; round++) begin
      // the first-cycle read alternates between the remapped and the other bank
      addr = line_addr(round % 2, 12, $urandom_range(511), $urandom_range(3));
      void'(cbr_tb.ref_model.host_read(addr));
      fork
        cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
        begin
          // a reset that may land in the record load, the rewrite, the held
          // read or after it
          cbr_tb.wait_cycles($urandom_range(4000, 1));
          length = $urandom_range(3, 1);
          cbr_tb.reset_dut(length);
        end
      join
      if (!cbr_tb.u_ahb.aborted) begin
        cbr_tb.check_eq(resp, 1'b0, $sformatf("round %0d OKAY", round));
        cbr_tb.check_eq(data, cbr_tb.ref_model.host_word(addr), $sformatf(
                        "round %0d data @%h", round, addr));
      end
    end

    // after the last reset: the mapping is the recorded one
    addr = line_addr(0, 12, 100, 0);
    void'(cbr_tb.ref_model.host_read(addr));
    cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(0, 12), 261, "model keeps sector 12 on spare 5");
    cbr_tb.check_eq(data, cbr_tb.ref_model.host_word(addr), "final read from the spare");
    cbr_tb.check_eq(cbr_tb.u_flash.last_read_psect[0], 261, "final read strobed the spare");

    cbr_tb.finish();
  end

endmodule
