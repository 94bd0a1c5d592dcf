// =============================================================================
// reset_ahb_burst.sv : system reset in the middle of host bursts
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  int unsigned pin_faults;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Pins after every edge with rst_n low
  // ---------------------------------------------------------------------------
  bit reset_edge;

  always @(posedge cbr_tb.clk) reset_edge <= (cbr_tb.rst_n !== 1'b1);

  always @(negedge cbr_tb.clk) begin
    if (reset_edge) begin
      if (cbr_tb.hreadyout !== 1'b1 || cbr_tb.hresp !== 1'b0 || cbr_tb.hexokay !== 1'b0
          || cbr_tb.fm_rd_strobe !== '0 || cbr_tb.fm_prog_en !== '0
          || cbr_tb.fm_erase_en !== '0 || cbr_tb.fm_hv_req !== '0) begin
        pin_faults++;
        if (pin_faults <= 10) begin
          cbr_tb.note($sformatf(
                      "reset pins: hreadyout=%b hresp=%b strobe=%b prog=%b erase=%b hv=%b",
                      cbr_tb.hreadyout,
                      cbr_tb.hresp,
                      cbr_tb.fm_rd_strobe,
                      cbr_tb.fm_prog_en,
                      cbr_tb.fm_erase_en,
                      cbr_tb.fm_hv_req
                      ));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  function automatic void rewrite_line(input int bank, input int sector, input int line);
    logic [DATA_W-1:0] data;
    data = {$urandom, $urandom, $urandom, $urandom};
    cbr_tb.u_flash.preload_line(bank, cbr_tb.ref_model.phys_sector(bank, sector), line,
                                cbr_tb.ref_model.encode(data));
  endfunction

  // Runs one burst and checks every beat against the model. Latency is
  // checked from the given beat on.
  task automatic checked_burst(input logic [31:0] addr, input logic [2:0] burst,
                               input int first_timed_beat, input string tag);
    cbr_ref_pkg::host_result_t expected[$];
    int beats;
    beats = cbr_tb.u_ahb.burst_beats(burst, 4);
    for (int beat = 0; beat < beats; beat++) begin
      expected.push_back(cbr_tb.ref_model.host_read(
                         cbr_tb.u_ahb.beat_address(addr, burst, 3'd2, beat)));
    end
    cbr_tb.u_ahb.burst_read(addr, burst);
    cbr_tb.check(!cbr_tb.u_ahb.aborted, {tag, " burst taken"});
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp.size(), beats, {tag, " beat count"});
    foreach (expected[beat]) begin
      if (beat >= cbr_tb.u_ahb.rd_resp.size()) break;
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[beat], expected[beat].resp, $sformatf(
                      "%s beat %0d resp", tag, beat));
      if (expected[beat].resp === 1'b0) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], expected[beat].data, $sformatf(
                        "%s beat %0d data @%h", tag, beat, cbr_tb.u_ahb.rd_addr[beat]));
      end
      if (beat >= first_timed_beat) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[beat], expected[beat].latency, $sformatf(
                        "%s beat %0d cycles", tag, beat));
      end
    end
    if (first_timed_beat > 0 && cbr_tb.u_ahb.rd_cycles.size() > 0) begin
      cbr_tb.check(cbr_tb.u_ahb.rd_cycles[0] >= cbr_tb.ref_model.rd_wait + 3, $sformatf(
                   "%s first beat held (%0d cycles)", tag, cbr_tb.u_ahb.rd_cycles[0]));
    end
  endtask

  // A burst over two lines is cut by a reset after cut cycles. The lines
  // change during the reset, and a burst in the first cycle after it must
  // see the new data.
  task automatic cut_burst(input int bank, input int sector, input int line, input int cut,
                           input logic [2:0] burst, input string tag);
    logic [31:0] start;
    start = line_addr(bank, sector, line, 0);
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    checked_burst(line_addr(bank, sector, line + 1, 2), 3'd2, 0, {tag, " fill"});
    fork
      cbr_tb.u_ahb.burst_read(start, burst);
      begin
        cbr_tb.wait_cycles(cut);
        rewrite_line(bank, sector, line);
        rewrite_line(bank, sector, line + 1);
        cbr_tb.reset_dut($urandom_range(4, 2));
      end
    join
    cbr_tb.check(cbr_tb.u_ahb.aborted, {tag, " burst cut by reset"});
    foreach (cbr_tb.u_ahb.item_aborted[item]) begin
      if (cbr_tb.u_ahb.item_aborted[item]) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.item_cycles[item], -1, $sformatf(
                        "%s item %0d aborted", tag, item));
      end else begin
        cbr_tb.check_eq(cbr_tb.u_ahb.item_resp[item], 1'b0, $sformatf(
                        "%s item %0d before reset", tag, item));
      end
    end

    // WRAP4 on the second line from the first cycle, then INCR4 on the first
    checked_burst(line_addr(bank, sector, line + 1, 2), 3'd2, 1, {tag, " first-cycle WRAP4"});
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    checked_burst(start, 3'd3, 0, {tag, " INCR4 after reset"});
  endtask

  initial begin
    int bank;
    int sector;
    int longest;

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("reset_ahb_burst");
    cbr_tb.preload_sector_random(0, 40, 32'hB101);
    cbr_tb.preload_sector_random(1, 41, 32'hB102);
    cbr_tb.reset_dut();

    // The second line of each INCR8 is buffered first, so the burst is one
    // miss and seven hits, and its last beat ends in cycle longest.
    longest = cbr_tb.ref_model.rd_wait + 3 + 7;
    for (int round = 0; round < 12; round++) begin
      bank   = round % 2;
      sector = 40 + bank;
      cut_burst(bank, sector, 20 * round + 2, round == 0 ? 1 : $urandom_range(longest, 1), 3'd5,
                $sformatf("INCR8 round %0d", round));
    end
    for (int round = 0; round < 4; round++) begin
      cut_burst(round % 2, 40 + round % 2, 300 + 20 * round, $urandom_range(12, 1), 3'd1, $sformatf(
                "INCR round %0d", round));
    end

    cbr_tb.check_eq(pin_faults, 0, "AHB and macro pins idle on every reset edge");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
