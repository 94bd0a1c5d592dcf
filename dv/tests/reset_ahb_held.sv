// =============================================================================
// reset_ahb_held.sv : system reset while a host read is held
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
  // Line-buffer model on pulse starts
  // ---------------------------------------------------------------------------
  // The bench clears the model's buffers at the rising edge, in a race with
  // the macro model that Verilator loses. They are cleared here again in the
  // low phase of the first pulse cycle, which is harmless when both run.
  bit pulse_high[NUM_BANKS];

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if ((cbr_tb.fm_prog_en[bank] === 1'b1 || cbr_tb.fm_erase_en[bank] === 1'b1)
          && !pulse_high[bank]) begin
        cbr_tb.ref_model.buffer_invalidate(bank);
      end
      pulse_high[bank] = cbr_tb.fm_prog_en[bank] === 1'b1 || cbr_tb.fm_erase_en[bank] === 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic start_program(input int bank, input int sector, input int line,
                               input logic [DATA_W-1:0] data, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
    end
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank), cbr_regs_pkg::PE_CTRL_START_MASK, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  task automatic wait_pin_high(input int bank, input bit on_program, input int timeout,
                               input string tag);
    int waited;
    waited = 0;
    while ((on_program ? cbr_tb.fm_prog_en[bank] : cbr_tb.fm_ref_code[bank] != 8'd160) !== 1'b1
           && waited < timeout) begin
      cbr_tb.wait_cycles(1);
      waited++;
    end
    cbr_tb.check(waited < timeout, {tag, " pin seen"});
  endtask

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
  endtask

  // A held read is cut by reset after cut cycles of its data phase.
  task automatic cut_held(input logic [31:0] addr, input int cut, input string tag);
    logic [31:0] data;
    logic        resp;
    int          cycles;
    fork
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      begin
        cbr_tb.wait_cycles(cut);
        cbr_tb.reset_dut($urandom_range(4, 2));
      end
    join
    cbr_tb.check(cbr_tb.u_ahb.aborted, {tag, " held read cut by reset"});
  endtask

  initial begin
    logic [DATA_W-1:0] data;
    int                cut;

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("reset_ahb_held");
    cbr_tb.preload_sector_random(0, 3, 32'hB201);
    cbr_tb.preload_sector_random(1, 9, 32'hB202);
    cbr_tb.reset_dut();

    // held by the record load
    for (int round = 0; round < 4; round++) begin
      cut = round == 0 ? 2 : $urandom_range(2000, 3);
      cut_held(line_addr(round % 2, round % 2 ? 9 : 3, 30 + round, round), cut, $sformatf(
               "record load round %0d cut %0d", round, cut));
    end
    first_cycle_read(line_addr(0, 3, 30, 0), "after record load cuts");

    // held by a program pulse on an erased sector
    for (int round = 0; round < 4; round++) begin
      cbr_tb.wait_bank_ready();
      cbr_tb.wait_banks_idle();
      data = {$urandom, $urandom, $urandom, $urandom};
      start_program(0, 60, round, data, $sformatf("program round %0d", round));
      wait_pin_high(0, 1'b1, 20_000, $sformatf("program round %0d", round));
      cut = $urandom_range(40, 2);
      cut_held(line_addr(0, 3, 40 + round, 1), cut, $sformatf(
               "program pulse round %0d cut %0d", round, cut));
      first_cycle_read(line_addr(0, 3, 40 + round, 2), $sformatf("after pulse round %0d", round));
    end

    // held by a raw read away from the nominal code
    for (int round = 0; round < 4; round++) begin
      cbr_tb.wait_bank_ready();
      cbr_tb.wait_banks_idle();
      reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");
      reg_write(cbr_regs_pkg::RAW_ADDR_OFFSET,
                (32'd1 << cbr_regs_pkg::RAW_ADDR_BANK_LSB)
                | (32'd9 << cbr_regs_pkg::RAW_ADDR_SECT_LSB) | 32'(round),
                "raw address");
      reg_write(cbr_regs_pkg::RAW_CTRL_OFFSET, cbr_regs_pkg::RAW_CTRL_START_MASK | 32'd160,
                "raw start");
      wait_pin_high(1, 1'b0, 2_000, $sformatf("raw round %0d", round));
      cut = $urandom_range(60, 1);
      cut_held(line_addr(1, 9, 50 + round, 3), cut, $sformatf(
               "raw read round %0d cut %0d", round, cut));
      first_cycle_read(line_addr(1, 9, 50 + round, 0), $sformatf("after raw round %0d", round));
    end

    cbr_tb.check_eq(pin_faults, 0, "AHB and macro pins idle on every reset edge");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
