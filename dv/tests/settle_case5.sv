// =============================================================================
// settle_case5.sv : host read against a raw-read code change
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Longest host wait allowed around one client code change, made of a settle
  // at the client code, its vote group, a settle at nominal and the miss.
  function automatic int host_wait_bound();
    int settle;
    settle = int'(cbr_tb.u_flash.settle_time / (cbr_tb.CLK_HIGH + cbr_tb.CLK_LOW)) + 2 + SETTLE_BLANK
           + int'(CFG_RESET.settle_min);
    return 2 * settle + 6 * (cbr_tb.ref_model.rd_wait + 1) + cbr_tb.ref_model.rd_wait + 3;
  endfunction

  int longest_wait;

  // A host read checked against the model, with the wait bound.
  task automatic bounded_read(input logic [31:0] addr, input string tag);
    int cycles;
    cbr_tb.host_read_check(addr, tag, 1'b0, 3'd2, cycles);
    cbr_tb.check(cycles <= host_wait_bound(), $sformatf(
                 "%s waited %0d cycles, bound %0d", tag, cycles, host_wait_bound()));
    if (cycles > longest_wait) longest_wait = cycles;
  endtask

  // ---------------------------------------------------------------------------
  // Strobes against the model's own settling state
  // ---------------------------------------------------------------------------
  // A strobe counts as settled only when the model has seen the strobe's code
  // and finished settling it. A strobe of a main sector other than the raw
  // read's is a host read and must also use the nominal code.
  int unsigned strobe_faults;
  int unsigned host_strobes;
  int          raw_psect;

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[bank] === 1'b1) begin
        if (cbr_tb.u_flash.settling[bank]
            || cbr_tb.u_flash.last_code[bank] !== cbr_tb.fm_ref_code[bank]) begin
          strobe_faults++;
          cbr_tb.note(
              $sformatf(
              "strobe bank %0d code %0d before the macro settled", bank, cbr_tb.fm_ref_code[bank]));
        end
        if (int'(cbr_tb.fm_addr[bank][MADDR_W-1-:PSECT_W]) != raw_psect
            && cbr_tb.fm_addr[bank][MADDR_W-1-:PSECT_W] < PSECT_SPARE_BASE) begin
          host_strobes++;
          if (cbr_tb.fm_ref_code[bank] !== 8'(cbr_tb.ref_model.nominal_ref)) begin
            strobe_faults++;
            cbr_tb.note($sformatf("host strobe bank %0d at code %0d", bank, cbr_tb.fm_ref_code[bank]
                        ));
          end
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Late settle-done rise
  // ---------------------------------------------------------------------------
  // When the code returns to nominal before the old code settled, settle-done
  // rises at once for the old change and drops again when the model drops it
  // for the new one, one to three cycles later. The model does not do this
  // by itself.
  bit                      late_rise;
  int unsigned             late_rises;
  logic        [REF_W-1:0] code_seen  [NUM_BANKS];

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (late_rise && cbr_tb.rst_n === 1'b1 && code_seen[bank] !== cbr_tb.fm_ref_code[bank]
          && code_seen[bank] !== 8'(cbr_tb.ref_model.nominal_ref)
          && cbr_tb.fm_ref_code[bank] === 8'(cbr_tb.ref_model.nominal_ref)
          && cbr_tb.fm_settle_done[bank] === 1'b0) begin
        cbr_tb.u_flash.settle_q[bank] = 1'b1;
        late_rises++;
      end
      code_seen[bank] = cbr_tb.fm_ref_code[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Raw reads
  // ---------------------------------------------------------------------------
  task automatic raw_start(input int bank, input int psect, input int line, input int code,
                           input int votes, input string tag);
    reg_write(cbr_regs_pkg::RAW_ADDR_OFFSET,
              (32'(bank) << cbr_regs_pkg::RAW_ADDR_BANK_LSB)
              | (32'(psect) << cbr_regs_pkg::RAW_ADDR_SECT_LSB) | 32'(line),
              tag);
    reg_write(cbr_regs_pkg::RAW_CTRL_OFFSET,
              cbr_regs_pkg::RAW_CTRL_START_MASK
              | (32'(votes) << cbr_regs_pkg::RAW_CTRL_VOTES_LSB) | 32'(code),
              tag);
  endtask

  task automatic raw_wait(input int timeout, output logic [31:0] status, input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(cbr_regs_pkg::RAW_STATUS_OFFSET, status, tag);
      waited += 2;
      if (status[cbr_regs_pkg::RAW_STATUS_DONE_LSB] !== 1'b1) begin
        cbr_tb.wait_cycles(8);
        waited += 8;
      end
    end while (status[cbr_regs_pkg::RAW_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::RAW_STATUS_DONE_LSB] === 1'b1, {tag, " raw read ended"});
  endtask

  // Codeword, corrected data and flags of a finished raw read against the
  // cells, noise off.
  task automatic raw_check(input int bank, input int psect, input int line, input int code,
                           input logic [31:0] status, input string tag);
    logic                 [CODE_W-1:0] cells;
    cbr_ref_pkg::decode_t              decoded;
    logic                 [      31:0] value;
    cells   = cbr_tb.ref_model.read_cells(bank, psect, line, code);
    decoded = cbr_tb.ref_model.decode(cells);
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_STATUS_LSB+:2],
                    cbr_regs_pkg::RAW_STATUS_STATUS_OK, {tag, " raw status"});
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_SINGLE_LSB], decoded.single, {
                    tag, " raw single flag"});
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_DOUBLE_LSB], decoded.double_error, {
                    tag, " raw double flag"});
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_SYNDROME_LSB+:SYND_W], decoded.syndrome, {
                    tag, " raw syndrome"});
    for (int word = 0; word < 5; word++) begin
      reg_read(cbr_regs_pkg::RAW_DATA_OFFSET + 12'(4 * word), value, tag);
      cbr_tb.check_eq(value, word < 4 ? cells[32*word+:32] : 32'(cells[CODE_W-1:DATA_W]), $sformatf(
                      "%s RAW_DATA%0d at code %0d", tag, word, code));
    end
    for (int word = 0; word < 4; word++) begin
      reg_read(cbr_regs_pkg::RAW_CORR_OFFSET + 12'(4 * word), value, tag);
      cbr_tb.check_eq(value, decoded.data[32*word+:32], $sformatf("%s RAW_CORR%0d", tag, word));
    end
  endtask

  task automatic wait_code(input int bank, input int code, input int timeout, input string tag);
    int waited;
    waited = 0;
    while (cbr_tb.fm_ref_code[bank] !== 8'(code) && waited < timeout) begin
      cbr_tb.wait_cycles(1);
      waited++;
    end
    cbr_tb.check(cbr_tb.fm_ref_code[bank] === 8'(code), $sformatf("%s code %0d applied", tag, code
                 ));
  endtask

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  // A raw read moves the code to 160. A host read arrives delay cycles after
  // the new code is on the pins, while settle-done still belongs to the old
  // code or is low for the new one.
  task automatic case_five(input int bank, input int delay, input int line);
    logic  [31:0] status;
    string        tag;
    tag = $sformatf("bank %0d delay %0d", bank, delay);
    cbr_tb.wait_banks_idle();
    raw_start(bank, raw_psect, line, 160, 0, tag);
    wait_code(bank, 160, 400, tag);
    cbr_tb.wait_cycles(delay);
    bounded_read(line_addr(bank, 20 + bank, line, delay % 4), {tag, " host read"});
    raw_wait(5_000, status, tag);
    raw_check(bank, raw_psect, line, 160, status, tag);
  endtask

  initial begin
    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("settle_case5");
    raw_psect = 10;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, raw_psect, 32'h5C00 + bank);
      cbr_tb.preload_sector_random(bank, 20 + bank, 32'h5C10 + bank);
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");

    // with the model's own settle-done, then with the late rise
    for (int pass = 0; pass < 2; pass++) begin
      late_rise = pass == 1;
      for (int delay = 0; delay < 24; delay++) case_five(delay % 2, delay, 24 * pass + delay);
    end

    cbr_tb.check(late_rises > 0, "late settle-done rises were made");
    cbr_tb.check(host_strobes > 0, "host strobes seen");
    cbr_tb.check_eq(strobe_faults, 0, "every strobe after the macro settled");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.measure("settle_case5_longest_host_wait", real'(longest_wait));
    cbr_tb.finish();
  end

endmodule
