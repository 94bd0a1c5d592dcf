// =============================================================================
// host_burst.sv : INCR4, INCR8 and WRAP4 bursts within and across lines
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam logic [2:0] BURST_WRAP4 = 3'd2;
  localparam logic [2:0] BURST_INCR4 = 3'd3;
  localparam logic [2:0] BURST_INCR8 = 3'd5;
  localparam logic [2:0] BURST_INCR = 3'd1;

  // Runs one burst and checks every beat against the model in bus order.
  task automatic burst_check(input logic [31:0] addr, input logic [2:0] burst, input string tag,
                             input int busy_after = -1, input int busy_cycles = 0,
                             input int incr_beats = 4);
    cbr_ref_pkg::host_result_t expected[$];
    int                        beats;
    beats = cbr_tb.u_ahb.burst_beats(burst, incr_beats);
    cbr_tb.wait_banks_idle();
    for (int beat = 0; beat < beats; beat++) begin
      expected.push_back(cbr_tb.ref_model.host_read(
                         cbr_tb.u_ahb.beat_address(addr, burst, 3'd2, beat)));
    end
    cbr_tb.u_ahb.burst_read(addr, burst, 3'd2, incr_beats, busy_after, busy_cycles);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data.size(), beats, {tag, " beat count"});
    for (int beat = 0; beat < beats && beat < cbr_tb.u_ahb.rd_data.size(); beat++) begin
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_addr[beat], cbr_tb.u_ahb.beat_address(addr, burst, 3'd2, beat
                      ), $sformatf("%s beat %0d address", tag, beat));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[beat], expected[beat].resp, $sformatf(
                      "%s beat %0d resp", tag, beat));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], expected[beat].data, $sformatf(
                      "%s beat %0d data", tag, beat));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[beat], expected[beat].latency, $sformatf(
                      "%s beat %0d cycles (hit=%0d)", tag, beat, expected[beat].hit));
    end
    // BUSY transfers get a zero-wait OKAY
    foreach (cbr_tb.u_ahb.item_resp[item]) begin
      cbr_tb.check(cbr_tb.u_ahb.item_resp[item] === 1'b0 || expected.size() == 0, $sformatf(
                   "%s item %0d OKAY", tag, item));
      cbr_tb.check(cbr_tb.u_ahb.item_cycles[item] >= 1, $sformatf("%s item %0d done", tag, item));
    end
  endtask

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  initial begin
    cbr_tb.begin_test("host_burst");
    cbr_tb.preload_sector_random(0, 9, 32'h2001);
    cbr_tb.preload_sector_random(1, 77, 32'h2002);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // within one line
    burst_check(line_addr(0, 9, 10, 0), BURST_INCR4, "INCR4 aligned");
    burst_check(line_addr(0, 9, 11, 2), BURST_WRAP4, "WRAP4 from word 2");
    burst_check(line_addr(1, 77, 4, 3), BURST_WRAP4, "WRAP4 from word 3");

    // across lines
    burst_check(line_addr(0, 9, 20, 0), BURST_INCR8, "INCR8 two lines");
    burst_check(line_addr(0, 9, 30, 2), BURST_INCR4, "INCR4 across a line");
    burst_check(line_addr(1, 77, 40, 1), BURST_INCR8, "INCR8 three lines");
    burst_check(line_addr(0, 9, 511, 2), BURST_INCR4, "INCR4 across a sector");

    // a line already buffered, then a new one
    burst_check(line_addr(0, 9, 10, 0), BURST_INCR8, "INCR8 hit then miss");

    // BUSY cycles inside bursts
    burst_check(line_addr(0, 9, 50, 0), BURST_INCR4, "INCR4 with BUSY", 1, 2);
    burst_check(line_addr(1, 77, 60, 2), BURST_WRAP4, "WRAP4 with BUSY", 0, 3);
    burst_check(line_addr(0, 9, 70, 2), BURST_INCR8, "INCR8 with BUSY at line end", 1, 1);
    burst_check(line_addr(0, 9, 80, 0), BURST_INCR, "INCR of six", -1, 0, 6);

    cbr_tb.finish();
  end

endmodule
