// =============================================================================
// reset_apb.sv : register state and first-cycle access after reset
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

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

  task automatic start_program(input int bank, input int sector, input int line,
                               input logic [DATA_W-1:0] data, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
    end
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank), cbr_regs_pkg::PE_CTRL_START_MASK, tag);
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
  // Steps
  // ---------------------------------------------------------------------------
  function automatic void flip_cell(input int bank, input int psect, input int line,
                                    input int bit_index);
    real threshold;
    threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
    cbr_tb.u_flash.force_threshold(bank, psect, line, bit_index,
                                   threshold < real'(cbr_tb.ref_model.nominal_ref) ? 170.0 : 90.0);
  endfunction

  // Random values into every writable field. Read timing and the nominal
  // code stay in a range where the macro model keeps its protocol.
  task automatic scramble_registers(input string tag);
    logic [31:0] value;
    for (int index = 0; index < cbr_regs_pkg::REG_COUNT; index++) begin
      if (cbr_regs_pkg::REG_RW_MASK[index] == '0) continue;
      value = $urandom & cbr_regs_pkg::REG_RW_MASK[index];
      if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::CFG_RD_WAIT_OFFSET) begin
        value = 32'($urandom_range(20, 11));
      end else if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::CFG_NOMINAL_REF_OFFSET) begin
        value = 32'($urandom_range(140, 116));
      end else if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::CFG_SETTLE_TIMEOUT_OFFSET) begin
        value = 32'($urandom_range(4000, 1024));
      end else if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::PATROL_CTRL_OFFSET) begin
        // a VOTES value of 3 is refused, and the patrol stays off
        value &= ~(32'd2 << cbr_regs_pkg::PATROL_CTRL_VOTES_LSB);
        value &= ~cbr_regs_pkg::PATROL_CTRL_ENABLE_MASK;
      end
      reg_write(cbr_regs_pkg::REG_ADDR[index], value, {tag, " ", cbr_regs_pkg::REG_NAME[index]});
    end
  endtask

  // After a reset every register with a fixed reset value must hold it, and
  // the test-mode registers must be refused until test mode is entered
  // again. The first-cycle write leaves IRQ_EN at irq_enable.
  task automatic check_reset_values(input logic [31:0] irq_enable, input string tag);
    logic [31:0] value;
    logic [31:0] expected;
    logic        slverr;
    cbr_tb.wait_bank_ready();
    for (int pass = 0; pass < 2; pass++) begin
      for (int index = 0; index < cbr_regs_pkg::REG_COUNT; index++) begin
        if (cbr_regs_pkg::REG_TEST_MODE[index] != (pass == 1)) continue;
        cbr_tb.u_apb.read(cbr_regs_pkg::REG_ADDR[index], value, slverr);
        if (pass == 0 && cbr_regs_pkg::REG_TEST_MODE[index]) continue;
        cbr_tb.check_eq(slverr, 1'b0, {tag, " ", cbr_regs_pkg::REG_NAME[index], " read"});
        expected = cbr_regs_pkg::REG_RESET[index];
        if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::IRQ_EN_OFFSET) expected = irq_enable;
        if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::TEST_CTRL_OFFSET && pass == 1) begin
          expected = cbr_regs_pkg::TEST_CTRL_MODE_MASK;
        end
        if (cbr_regs_pkg::REG_ADDR[index] == cbr_regs_pkg::STATUS_OFFSET && pass == 1) begin
          expected = cbr_regs_pkg::STATUS_TEST_MODE_MASK;
        end
        cbr_tb.check_eq(value & cbr_regs_pkg::REG_RESET_MASK[index],
                        expected & cbr_regs_pkg::REG_RESET_MASK[index], {
                        tag, " ", cbr_regs_pkg::REG_NAME[index], " reset value"});
      end

      // test-mode registers refused, then test mode entered for pass 1
      if (pass == 0) begin
        for (int index = 0; index < cbr_regs_pkg::REG_COUNT; index++) begin
          if (!cbr_regs_pkg::REG_TEST_MODE[index]) continue;
          cbr_tb.u_apb.read(cbr_regs_pkg::REG_ADDR[index], value, slverr);
          cbr_tb.check_eq(slverr, 1'b1, {
                          tag, " ", cbr_regs_pkg::REG_NAME[index], " refused after reset"});
        end
        reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, {tag, " test mode"});
      end
    end
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, 32'd0, {tag, " test mode off"});
  endtask

  // Register traffic of every kind, then a reset inside an APB transfer.
  task automatic round_trip(input int round);
    logic  [31:0] value;
    logic  [31:0] irq_enable;
    logic         slverr;
    int           cycles;
    string        tag;

    tag = $sformatf("round %0d", round);
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, {tag, " test mode"});

    // events that leave state in the logs and status registers
    cbr_tb.host_read_check(line_addr(0, 5, 7, 1), {tag, " corrected"}, 1'b0, 3'd2, cycles);
    cbr_tb.host_read_check(line_addr(0, 5, 8, 2), {tag, " uncorrectable"}, 1'b0, 3'd2, cycles);
    start_program(1, 90, round, {$urandom, $urandom, $urandom, $urandom}, {tag, " program"});
    wait_pe_done(1, 50_000, value, {tag, " program"});
    reg_write(cbr_regs_pkg::RAW_ADDR_OFFSET, (32'd5 << cbr_regs_pkg::RAW_ADDR_SECT_LSB) | 32'd7, {
              tag, " raw"});
    reg_write(cbr_regs_pkg::RAW_CTRL_OFFSET, cbr_regs_pkg::RAW_CTRL_START_MASK | 32'd150, {
              tag, " raw"});
    do begin
      reg_read(cbr_regs_pkg::RAW_STATUS_OFFSET, value, {tag, " raw"});
    end while (value[cbr_regs_pkg::RAW_STATUS_DONE_LSB] !== 1'b1);
    scramble_registers(tag);
    reg_write(cbr_regs_pkg::TEST_LOCK_OFFSET, 32'd1, {tag, " lock"});
    reg_read(cbr_regs_pkg::STATUS_OFFSET, value, {tag, " locked"});
    cbr_tb.check_eq(value & cbr_regs_pkg::STATUS_TEST_LOCK_MASK,
                    cbr_regs_pkg::STATUS_TEST_LOCK_MASK, {tag, " lock set"});

    // reset in the setup or the access phase of a write
    fork
      cbr_tb.u_apb.write(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, 32'h0000_0ABC, 4'hF, slverr);
      begin
        cbr_tb.wait_cycles(round % 2);
        cbr_tb.reset_dut($urandom_range(4, 2));
      end
    join
    cbr_tb.check(cbr_tb.u_apb.aborted, {tag, " write cut by reset"});
    cbr_tb.wait_cycles(0);

    // first-cycle access, a write or a read
    irq_enable = cbr_regs_pkg::IRQ_EN_RESET;
    if (round % 2 == 0) begin
      irq_enable = $urandom & cbr_regs_pkg::IRQ_EN_ECC_CORR_MASK;
      irq_enable |= cbr_regs_pkg::IRQ_EN_PE_DONE_MASK;
      cbr_tb.u_apb.write(cbr_regs_pkg::IRQ_EN_OFFSET, irq_enable, 4'hF, slverr);
      cbr_tb.check(!cbr_tb.u_apb.aborted && slverr === 1'b0, {tag, " first-cycle write"});
    end else begin
      cbr_tb.u_apb.read(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, value, slverr);
      cbr_tb.check(!cbr_tb.u_apb.aborted && slverr === 1'b0, {tag, " first-cycle read"});
      cbr_tb.check_eq(value, cbr_regs_pkg::CFG_SETTLE_MIN_RESET, {tag, " first-cycle read data"});
    end
    cbr_tb.check_eq(cbr_tb.irq, 1'b0, {tag, " irq low after reset"});
    check_reset_values(irq_enable, tag);
  endtask

  initial begin
    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("reset_apb");
    cbr_tb.preload_sector_random(0, 5, 32'hA501);
    flip_cell(0, 5, 7, 33);
    flip_cell(0, 5, 8, 12);
    flip_cell(0, 5, 8, 99);
    cbr_tb.reset_dut();

    for (int round = 0; round < 4; round++) round_trip(round);

    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
