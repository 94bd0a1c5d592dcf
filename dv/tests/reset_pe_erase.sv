// =============================================================================
// reset_pe_erase.sv : system reset during an erase pulse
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

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic start_erase(input int bank, input int sector, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), 32'(sector) << 16, tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
              cbr_regs_pkg::PE_CTRL_START_MASK | 32'(cbr_regs_pkg::PE_CTRL_OP_ERASE), tag);
  endtask

  // Polls PE_STATUS until DONE and returns the whole register.
  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
      waited += 66;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  // ---------------------------------------------------------------------------
  // Pulse lengths as the macro counts them
  // ---------------------------------------------------------------------------
  int pulse_length[NUM_BANKS];
  int last_length [NUM_BANKS];
  int rises       [NUM_BANKS];
  bit pulse_on    [NUM_BANKS];
  int enabled     [NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.fm_prog_en[bank] === 1'b1 || cbr_tb.fm_erase_en[bank] === 1'b1) begin
        if (!pulse_on[bank]) rises[bank]++;
        enabled[bank]++;
        pulse_length[bank] = pulse_on[bank] ? pulse_length[bank] + 1 : 1;
        pulse_on[bank] = 1'b1;
      end else begin
        if (pulse_on[bank]) last_length[bank] = pulse_length[bank];
        pulse_on[bank] = 1'b0;
      end
    end
  end

  // Returns in the low phase after the first edge at which pulse number
  // count of the bank is counted.
  task automatic wait_pulse(input int bank, input int count, input int timeout, input string tag);
    int waited;
    waited = 0;
    while (rises[bank] < count && waited < timeout) begin
      cbr_tb.wait_cycles(1);
      waited++;
    end
    cbr_tb.check(rises[bank] == count && pulse_on[bank], $sformatf("%s pulse %0d starts", tag, count
                 ));
  endtask

  // Pulses the model will have counted once the enables drop. A pulse
  // raised on the edge before the reset is counted by the model only on the
  // reset edge itself.
  task automatic count_pulses(input int bank, output int prog_pulses, output int erase_pulses);
    prog_pulses  = cbr_tb.u_flash.prog_pulses[bank];
    erase_pulses = cbr_tb.u_flash.erase_pulses[bank];
    if (!pulse_on[bank] && cbr_tb.fm_prog_en[bank] === 1'b1) prog_pulses++;
    if (!pulse_on[bank] && cbr_tb.fm_erase_en[bank] === 1'b1) erase_pulses++;
  endtask

  // The record store must come up clean and the command slot idle.
  task automatic check_clean_boot(input int bank, input string tag);
    logic [31:0] value;
    cbr_tb.wait_bank_ready();
    for (int other = 0; other < NUM_BANKS; other++) begin
      reg_read(cbr_regs_pkg::REC_STATE_OFFSET + 12'(other) * 12'h080, value, tag);
      cbr_tb.check_eq(
          value & (cbr_regs_pkg::REC_STATE_READY_MASK
                               | cbr_regs_pkg::REC_STATE_BUSY_MASK
                               | cbr_regs_pkg::REC_STATE_REC_ERROR_MASK
                               | cbr_regs_pkg::REC_STATE_BOOT_REWRITE_MASK
                               | cbr_regs_pkg::REC_STATE_SEQ_MASK),
          cbr_regs_pkg::REC_STATE_READY_MASK, $sformatf(
          "%s REC_STATE[%0d] ready, no record", tag, other));
    end
    reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value, 32'd0, {tag, " PE_STATUS back to reset"});
    reg_read(cbr_regs_pkg::STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(
        value & (cbr_regs_pkg::STATUS_PE_BUSY_MASK | cbr_regs_pkg::STATUS_BANK_READY_MASK),
        cbr_regs_pkg::STATUS_BANK_READY_MASK, {tag, " STATUS engines idle"});
  endtask

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  // Every erase step moves a cell down by exactly ERASE_STEP, never below its
  // own erased threshold, and no erased threshold lies above ERASED_CAP.
  localparam real PROG_STEP = 24.0;
  localparam real ERASE_STEP = 40.0;
  localparam real ERASED_CAP = 111.5;
  localparam real SHIFT_TOLERANCE = 1.0e-6;
  localparam int SAMPLED_LINES = 4;

  // With suspend set, a host read of another sector of the bank suspends
  // the pulse and the reset lands near the suspend, so the cells move by the
  // enabled cycles of both parts of the pulse.
  task automatic cut_erase(input int round, input bit suspend);
    logic                      [31:0] status;
    real                              start_value  [SAMPLED_LINES] [CODE_W];
    real                              end_value;
    real                              shift;
    int                               lines        [SAMPLED_LINES];
    int                               bank;
    int                               sector;
    int                               pulse;
    int                               counted;
    int                               base;
    logic                      [31:0] data;
    logic                             resp;
    logic                      [31:0] other;
    cbr_ref_pkg::host_result_t        expected;
    int                               prog_pulses;
    int                               erase_pulses;
    int                               cycles;
    string                            tag;

    bank     = round % 2;
    sector   = 80 + round;
    pulse    = $urandom_range(2, 1);
    tag      = $sformatf("erase round %0d", round);
    lines[0] = 0;
    lines[1] = $urandom_range(LINES - 2, 1);
    lines[2] = $urandom_range(LINES - 2, 1);
    lines[3] = LINES - 1;
    cbr_tb.preload_sector_random(bank, sector, 32'hE000 + round);

    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    start_erase(bank, sector, tag);
    wait_pulse(bank, rises[bank] + pulse, 100_000, tag);
    for (int index = 0; index < SAMPLED_LINES; index++) begin
      for (int position = 0; position < CODE_W; position++) begin
        start_value[index][position] =
            cbr_tb.u_flash.peek_threshold(bank, sector, lines[index], position);
      end
    end
    base = enabled[bank] - pulse_length[bank];
    if (suspend) begin
      cbr_tb.wait_cycles($urandom_range(1000, 0));
      other    = line_addr(bank, 120 + bank, $urandom_range(LINES - 1), $urandom_range(3));
      expected = cbr_tb.ref_model.host_read(other);
      fork
        cbr_tb.u_ahb.read(other, 3'd2, data, resp, cycles);
        begin
          cbr_tb.wait_cycles($urandom_range(60, 1));
          count_pulses(bank, prog_pulses, erase_pulses);
          cbr_tb.reset_dut($urandom_range(4, 2));
        end
      join
      if (!cbr_tb.u_ahb.aborted) begin
        cbr_tb.check_eq(resp, expected.resp, {tag, " read during erase resp"});
        cbr_tb.check_eq(data, expected.data, {tag, " read during erase data"});
      end
      counted = enabled[bank] - base;
      cbr_tb.check(counted <= int'(ERASE_PULSE_RESET), $sformatf(
                   "%s suspended pulse ran %0d cycles in all", tag, counted));
    end else begin
      cbr_tb.wait_cycles($urandom_range(cbr_tb.u_flash.erase_full_cycles - 4, 0));
      counted = pulse_length[bank];
      count_pulses(bank, prog_pulses, erase_pulses);
      cbr_tb.reset_dut($urandom_range(4, 2));
      cbr_tb.check_eq(last_length[bank], counted + 1, {tag, " pulse cycles"});
      counted++;
    end
    shift = real'(counted) / real'(cbr_tb.u_flash.erase_full_cycles) * ERASE_STEP;
    for (int index = 0; index < SAMPLED_LINES; index++) begin
      for (int position = 0; position < CODE_W; position++) begin
        end_value = cbr_tb.u_flash.peek_threshold(bank, sector, lines[index], position);
        if (start_value[index][position] - shift > ERASED_CAP) begin
          cbr_tb.check(
              start_value[index][position] - end_value < shift + SHIFT_TOLERANCE
                       && start_value[index][position] - end_value > shift - SHIFT_TOLERANCE,
              $sformatf(
              "%s line %0d cell %0d moved %f, partial pulse gives %f",
              tag,
              lines[index],
              position,
              start_value[index][position] - end_value,
              shift
              ));
        end else begin
          cbr_tb.check(
              start_value[index][position] - end_value < shift + SHIFT_TOLERANCE
                       && end_value <= start_value[index][position],
              $sformatf(
              "%s line %0d cell %0d moved %f, at most %f",
              tag,
              lines[index],
              position,
              start_value[index][position] - end_value,
              shift
              ));
        end
      end
    end

    check_clean_boot(bank, tag);
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[bank], prog_pulses, {tag, " no pulse after reset"});
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[bank], erase_pulses, {tag, " no erase after reset"
                    });
    cbr_tb.wait_banks_idle();
    for (int index = 0; index < SAMPLED_LINES; index++) begin
      cbr_tb.host_read_check(line_addr(bank, sector, lines[index], index), {tag, " cut sector"},
                             1'b1, 3'd2, cycles);
    end

    // the same erase again completes and leaves the sector blank
    start_erase(bank, sector, {tag, " again"});
    wait_pe_done(bank, 600_000, status, {tag, " again"});
    cbr_tb.check_eq(status[cbr_regs_pkg::PE_STATUS_STATUS_LSB+:3],
                    cbr_regs_pkg::PE_STATUS_STATUS_OK, {tag, " again status"});
    cbr_tb.wait_banks_idle();
    for (int index = 0; index < SAMPLED_LINES; index++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.host_word(line_addr(bank, sector, lines[index], 3)),
                      32'hFFFF_FFFF, $sformatf("%s model sees line %0d erased", tag, lines[index]));
      cbr_tb.host_read_check(line_addr(bank, sector, lines[index], 3), {tag, " erased"}, 1'b1, 3'd2,
                             cycles);
    end
  endtask

  initial begin
    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("reset_pe_erase");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.u_flash.set_steps(PROG_STEP, 0.0, ERASE_STEP, 0.0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, 120 + bank, 32'hE100 + bank);
    end
    cbr_tb.reset_dut();

    for (int round = 0; round < 8; round++) cut_erase(round, round >= 4);

    cbr_tb.check_eq(pin_faults, 0, "AHB and macro pins idle on every reset edge");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
