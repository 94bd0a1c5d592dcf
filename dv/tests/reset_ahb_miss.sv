// =============================================================================
// reset_ahb_miss.sv : system reset at every cycle of a host miss
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int SECTOR_BANK0 = 3;
  localparam int SECTOR_BANK1 = 200;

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
  function automatic void rewrite_line(input logic [31:0] addr);
    logic [DATA_W-1:0] data;
    int                bank;
    data = {$urandom, $urandom, $urandom, $urandom};
    bank = int'(addr[21]);
    cbr_tb.u_flash.preload_line(bank, cbr_tb.ref_model.phys_sector(bank, int'(addr[20:13])),
                                int'(addr[12:4]), cbr_tb.ref_model.encode(data));
  endfunction

  // The read must be taken in the first cycle, held through the record load
  // and return the data written during the reset.
  task automatic first_cycle_read(input logic [31:0] addr, input string tag);
    cbr_ref_pkg::host_result_t        expected;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    expected = cbr_tb.ref_model.host_read(addr);
    cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
    cbr_tb.check(!cbr_tb.u_ahb.aborted, {tag, " first-cycle read taken"});
    cbr_tb.check_eq(resp, expected.resp, {tag, " first-cycle resp"});
    if (expected.resp === 1'b0) cbr_tb.check_eq(data, expected.data, {tag, " first-cycle data"});
    cbr_tb.check(cycles >= cbr_tb.ref_model.rd_wait + 3, $sformatf(
                 "%s first-cycle read held for the record load (%0d cycles)", tag, cycles));
  endtask

  task automatic cut_miss(input int offset);
    cbr_ref_pkg::host_result_t        expected;
    logic                      [31:0] target;
    logic                      [31:0] old_first;
    logic                      [31:0] old_second;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    int                               bank;
    int                               sector;
    string                            tag;

    bank       = offset % 2;
    sector     = bank == 0 ? SECTOR_BANK0 : SECTOR_BANK1;
    target     = line_addr(bank, sector, 10 + offset, offset % 4);
    old_first  = line_addr(bank, sector, 100 + offset, 0);
    old_second = line_addr(bank, sector, 200 + offset, 1);
    tag        = $sformatf("offset %0d", offset);

    // both buffer entries of the bank hold lines that change under reset
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(old_first, {tag, " fill"}, 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(old_second, {tag, " fill"}, 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(old_first, {tag, " buffered"}, 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, 1, {tag, " line buffered before reset"});

    // The reset lands in data-phase cycle offset, and offset 0 is the
    // address phase.
    expected = cbr_tb.ref_model.host_read(target);
    fork
      cbr_tb.u_ahb.read(target, 3'd2, data, resp, cycles);
      begin
        cbr_tb.wait_cycles(offset);
        rewrite_line(target);
        rewrite_line(old_first);
        rewrite_line(old_second);
        cbr_tb.reset_dut($urandom_range(4, 1));
      end
    join
    if (offset <= cbr_tb.ref_model.rd_wait + 3) begin
      cbr_tb.check(cbr_tb.u_ahb.aborted, {tag, " read cut by reset"});
    end else begin
      cbr_tb.check(!cbr_tb.u_ahb.aborted, {tag, " read ended before reset"});
      cbr_tb.check_eq(resp, expected.resp, {tag, " read before reset resp"});
      cbr_tb.check_eq(data, expected.data, {tag, " read before reset data"});
    end

    first_cycle_read(target, tag);

    // no stale hit on lines buffered before the reset
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(old_first, {tag, " after reset"}, 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, cbr_tb.ref_model.rd_wait + 3, {tag, " old line misses after reset"});
    cbr_tb.host_read_check(old_second, {tag, " after reset"}, 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cycles, cbr_tb.ref_model.rd_wait + 3, {tag, " old line misses after reset"});
    cbr_tb.host_read_check(target, {tag, " target again"}, 1'b1, 3'd2, cycles);
  endtask

  initial begin
    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("reset_ahb_miss");
    cbr_tb.preload_sector_random(0, SECTOR_BANK0, 32'hB001);
    cbr_tb.preload_sector_random(1, SECTOR_BANK1, 32'hB002);
    cbr_tb.reset_dut();

    for (int offset = 0; offset <= cbr_tb.ref_model.rd_wait + 4; offset++) cut_miss(offset);

    cbr_tb.check_eq(pin_faults, 0, "AHB and macro pins idle on every reset edge");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
