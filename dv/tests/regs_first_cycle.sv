// =============================================================================
// regs_first_cycle.sv : register access in the first cycle after reset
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

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
      waited += 34;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int status_code(input logic [31:0] status);
    return int'((status & cbr_regs_pkg::PE_STATUS_STATUS_MASK) >> cbr_regs_pkg::PE_STATUS_STATUS_LSB);
  endfunction

  function automatic int pulse_field(input logic [31:0] status);
    return int'((status & cbr_regs_pkg::PE_STATUS_PULSES_MASK) >> cbr_regs_pkg::PE_STATUS_PULSES_LSB);
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] value;
    logic        slverr;

    cbr_tb.begin_test("regs_first_cycle");

    // Write in the first cycle after reset, then read back
    cbr_tb.reset_dut();
    cbr_tb.u_apb.write(cbr_regs_pkg::IRQ_EN_OFFSET, 32'h0000_0205, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "first-cycle write accepted");
    reg_read(cbr_regs_pkg::IRQ_EN_OFFSET, value, "IRQ_EN");
    cbr_tb.check_eq(value, 32'h0000_0205, "first-cycle write kept");

    // Read in the first cycle after reset
    cbr_tb.reset_dut();
    cbr_tb.u_apb.read(cbr_regs_pkg::ID_OFFSET, value, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "first-cycle read accepted");
    cbr_tb.check_eq(value, cbr_regs_pkg::ID_RESET, "first-cycle read of ID");
    reg_read(cbr_regs_pkg::IRQ_EN_OFFSET, value, "IRQ_EN after reset");
    cbr_tb.check_eq(value, cbr_regs_pkg::IRQ_EN_RESET, "IRQ_EN back to its reset value");

    // A command in the first cycle after reset meets a bank that is loading
    cbr_tb.reset_dut();
    cbr_tb.u_apb.write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, 0),
                       cbr_regs_pkg::PE_CTRL_START_MASK | cbr_regs_pkg::PE_CTRL_OP_MASK, 4'hF,
                       slverr);
    cbr_tb.check_eq(slverr, 1'b1, "command to a loading bank refused");
    cbr_tb.wait_bank_ready();
    reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, 0), value, "PE_STATUS");
    cbr_tb.check_eq(value & ~cbr_regs_pkg::PE_STATUS_ENGINE_BUSY_MASK, 32'd0,
                    "refused command left no trace");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[0], 0, "refused command made no pulse");

    cbr_tb.finish();
  end

endmodule
