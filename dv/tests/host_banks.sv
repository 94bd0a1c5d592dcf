// =============================================================================
// host_banks.sv : reads to both banks interleaved back to back
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Streams the addresses with no idle cycle and checks each beat.
  task automatic stream_check(input logic [31:0] addrs[$], input string tag);
    cbr_ref_pkg::host_result_t expected[$];
    cbr_tb.wait_banks_idle();
    foreach (addrs[index]) expected.push_back(cbr_tb.ref_model.host_read(addrs[index]));
    cbr_tb.u_ahb.read_stream(addrs);
    foreach (addrs[index]) begin
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[index], expected[index].resp, $sformatf(
                      "%s beat %0d resp", tag, index));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[index], expected[index].data, $sformatf(
                      "%s beat %0d data @%h", tag, index, addrs[index]));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[index], expected[index].latency, $sformatf(
                      "%s beat %0d cycles (hit=%0d)", tag, index, expected[index].hit));
    end
  endtask

  initial begin
    logic [31:0] addrs[$];

    cbr_tb.begin_test("host_banks");
    cbr_tb.preload_sector_random(0, 40, 32'h8001);
    cbr_tb.preload_sector_random(1, 40, 32'h8002);
    cbr_tb.preload_sector_random(1, 41, 32'h8003);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // same logical line number in both banks, alternating
    addrs.delete();
    for (int beat = 0; beat < 8; beat++) addrs.push_back(line_addr(beat % 2, 40, 5, beat / 2));
    stream_check(addrs, "alternate same line");

    // each bank keeps its own two lines
    addrs.delete();
    for (int beat = 0; beat < 12; beat++) begin
      addrs.push_back(line_addr(beat % 2, 40, 6 + (beat / 2) % 2, beat % 4));
    end
    stream_check(addrs, "two lines per bank");

    // hits in bank 0 between misses in bank 1
    addrs.delete();
    addrs.push_back(line_addr(1, 41, 100, 0));
    addrs.push_back(line_addr(0, 40, 5, 3));
    addrs.push_back(line_addr(1, 41, 200, 1));
    addrs.push_back(line_addr(0, 40, 6, 2));
    addrs.push_back(line_addr(1, 41, 300, 2));
    addrs.push_back(line_addr(0, 40, 7, 1));
    stream_check(addrs, "bank 0 hits, bank 1 misses");

    // the same addresses through the other bank bit must never alias
    addrs.delete();
    for (int beat = 0; beat < 4; beat++) addrs.push_back(line_addr(beat % 2, 40, 400, 0));
    stream_check(addrs, "bank bit");

    cbr_tb.finish();
  end

endmodule
