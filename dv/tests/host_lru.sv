// =============================================================================
// host_lru.sv : line-buffer replacement over three lines of a bank
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  initial begin
    int               cycles;
    logic      [31:0] lines  [3];
    // A, B, A, C, A, B, C, C, B: hits and misses follow from LRU order
    static int        order  [9] = '{0, 1, 0, 2, 0, 1, 2, 2, 1};
    static bit        hit    [9] = '{0, 0, 1, 0, 1, 0, 0, 1, 1};

    cbr_tb.begin_test("host_lru");
    cbr_tb.preload_sector_random(0, 12, 32'h3001);
    cbr_tb.preload_sector_random(1, 12, 32'h3002);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      lines[0] = line_addr(bank, 12, 100, 0);
      lines[1] = line_addr(bank, 12, 101, 1);
      lines[2] = line_addr(bank, 13, 100, 2);
      foreach (order[step]) begin
        cbr_tb.wait_bank_idle(bank);
        cbr_tb.host_read_check(lines[order[step]] + 32'(4 * (step % 2)), $sformatf(
                               "bank %0d step %0d", bank, step), 1'b1, 3'd2, cycles);
        cbr_tb.check_eq(cycles, hit[step] ? 1 : cbr_tb.ref_model.rd_wait + 3, $sformatf(
                        "bank %0d step %0d LRU outcome", bank, step));
      end
    end

    // the other bank's buffers are untouched: lines of bank 0 still hit
    cbr_tb.host_read_check(line_addr(0, 12, 101, 0), "bank 0 after bank 1", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, 1, "buffers are per bank");

    cbr_tb.finish();
  end

endmodule
