// =============================================================================
// settle_timeout.sv : raw read at a code that never settles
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
  // Settle-done that never comes
  // ---------------------------------------------------------------------------
  // While never_settle is set, the model's settle-done rise for a non-nominal
  // code is pushed out of reach, which the model does not do by itself.
  bit never_settle;

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (never_settle && cbr_tb.u_flash.settling[bank]
          && cbr_tb.u_flash.last_code[bank] !== 8'(cbr_tb.ref_model.nominal_ref)) begin
        cbr_tb.u_flash.rise_at[bank] = $realtime + 1ms;
      end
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
  // A raw read at a code that never settles, with no host read on that bank.
  // The code must return to nominal after SETTLE_TIMEOUT cycles, the raw
  // read must end with the time-out status, and the other bank must serve
  // host reads at full speed meanwhile.
  task automatic quiet_timeout(input int bank, input int timeout, input string tag);
    logic   [31:0] status;
    longint        start;
    longint        waited;
    int            cycles;

    cbr_tb.wait_banks_idle();
    never_settle = 1'b1;
    raw_start(bank, raw_psect, 3, 170, 0, tag);
    wait_code(bank, 170, 400, tag);
    start = cbr_tb.cycle;
    fork
      begin
        for (int index = 0; index < 8; index++) begin
          cbr_tb.host_read_check(line_addr(1 - bank, 21 - bank, index, index % 4), {
                                 tag, " other bank"}, 1'b1, 3'd2, cycles);
        end
      end
      wait_code(bank, cbr_tb.ref_model.nominal_ref, 4 * timeout, {tag, " back"});
    join
    waited = cbr_tb.cycle - start;
    never_settle = 1'b0;
    cbr_tb.measure($sformatf("%s_code_held", tag), real'(waited));
    cbr_tb.check(waited >= timeout && waited <= timeout + 8, $sformatf(
                 "%s code held %0d cycles for a time-out of %0d", tag, waited, timeout));
    raw_wait(1_000, status, tag);
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_STATUS_LSB+:2],
                    cbr_regs_pkg::RAW_STATUS_STATUS_SETTLE_TIMEOUT, {tag, " raw status"});

    // host reads of the bank work again, then a raw read that settles
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(line_addr(bank, 20 + bank, 100, 1), {tag, " after"}, 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(line_addr(bank, 20 + bank, 100, 2), {tag, " after"}, 1'b1, 3'd2, cycles);
    raw_start(bank, raw_psect, 4, 170, 0, {tag, " settles"});
    raw_wait(5_000, status, {tag, " settles"});
    raw_check(bank, raw_psect, 4, 170, status, {tag, " settles"});
  endtask

  // The same with host reads of that bank arriving during the wait. Each is
  // served at nominal, and the raw read still ends with the time-out status.
  // Once the raw read has been preempted PREEMPT_LIMIT times it goes first,
  // so its settle, which ends only by the time-out, is added to the bound.
  task automatic busy_timeout(input int bank, input int timeout, input string tag);
    logic [31:0] status;
    int          cycles;
    cbr_tb.wait_banks_idle();
    never_settle = 1'b1;
    raw_start(bank, raw_psect, 5, 60, 0, tag);
    wait_code(bank, 60, 400, tag);
    for (int index = 0; index < 3; index++) begin
      cbr_tb.wait_cycles($urandom_range(timeout / 2, 1));
      cbr_tb.host_read_check(line_addr(bank, 20 + bank, 200 + index, index), $sformatf(
                             "%s host %0d", tag, index), 1'b0, 3'd2, cycles);
      cbr_tb.check(cycles <= timeout + host_wait_bound(), $sformatf(
                   "%s host %0d waited %0d cycles, bound %0d",
                   tag,
                   index,
                   cycles,
                   timeout + host_wait_bound()
                   ));
      if (cycles > longest_wait) longest_wait = cycles;
    end
    raw_wait(8 * timeout, status, tag);
    never_settle = 1'b0;
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_STATUS_LSB+:2],
                    cbr_regs_pkg::RAW_STATUS_STATUS_SETTLE_TIMEOUT, {tag, " raw status"});
    cbr_tb.wait_banks_idle();
    bounded_read(line_addr(bank, 20 + bank, 210, 3), {tag, " after"});
  endtask

  initial begin
    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("settle_timeout");
    raw_psect = 14;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, raw_psect, 32'h7100 + bank);
      cbr_tb.preload_sector_random(bank, 20 + bank, 32'h7110 + bank);
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");

    quiet_timeout(0, int'(SETTLE_TIMEOUT_RESET), "reset_timeout_bank0");
    busy_timeout(1, int'(SETTLE_TIMEOUT_RESET), "reset timeout bank 1 with host");
    reg_write(cbr_regs_pkg::CFG_SETTLE_TIMEOUT_OFFSET, 32'd300, "short time-out");
    quiet_timeout(1, 300, "short_timeout_bank1");
    busy_timeout(0, 300, "short time-out bank 0 with host");

    cbr_tb.check(host_strobes > 0, "host strobes seen");
    cbr_tb.check_eq(strobe_faults, 0, "every strobe after the macro settled");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.measure("settle_timeout_longest_host_wait", real'(longest_wait));
    cbr_tb.finish();
  end

endmodule
