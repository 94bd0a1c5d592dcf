// =============================================================================
// pe_hv_timeout.sv : high-voltage ready time-out on program and erase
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

  task automatic start_erase(input int bank, input int sector, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), 32'(sector) << 16, tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
              cbr_regs_pkg::PE_CTRL_START_MASK | cbr_regs_pkg::PE_CTRL_OP_MASK, tag);
  endtask

  // ---------------------------------------------------------------------------
  // HV request length
  // ---------------------------------------------------------------------------
  int hv_cycles;
  int hv_longest;

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.fm_hv_req[1] === 1'b1) begin
      hv_cycles++;
      if (hv_cycles > hv_longest) hv_longest = hv_cycles;
    end else begin
      hv_cycles = 0;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [31:0] status;
    int          prog_before;
    int          erase_before;
    int          timeout;

    cbr_tb.begin_test("pe_hv_timeout");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // Ramp of 20 us against the time-out of 4096 cycles (9.6 us)
    cbr_tb.u_flash.set_hv_ramp(20us);
    timeout      = int'(HV_TIMEOUT_RESET);
    prog_before  = cbr_tb.u_flash.prog_pulses[1];
    erase_before = cbr_tb.u_flash.erase_pulses[1];

    start_program(1, 3, 9, 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210, "program");
    wait_pe_done(1, 100_000, status, "program");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_HV_TIMEOUT, "program HV_TIMEOUT");
    cbr_tb.check_eq(pulse_field(status), 0, "program PULSES");
    cbr_tb.check_eq(cbr_tb.fm_hv_req[1], 1'b0, "program HV dropped");
    cbr_tb.check(hv_longest >= timeout && hv_longest <= timeout + 8, $sformatf(
                 "HV request held %0d cycles, time-out %0d", hv_longest, timeout));

    hv_longest = 0;
    start_erase(1, 3, "erase");
    wait_pe_done(1, 100_000, status, "erase");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_HV_TIMEOUT, "erase HV_TIMEOUT");
    cbr_tb.check_eq(pulse_field(status), 0, "erase PULSES");
    cbr_tb.check_eq(cbr_tb.fm_hv_req[1], 1'b0, "erase HV dropped");
    cbr_tb.check(hv_longest >= timeout && hv_longest <= timeout + 8, $sformatf(
                 "HV request held %0d cycles, time-out %0d", hv_longest, timeout));

    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[1], prog_before, "no program pulse");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[1], erase_before, "no erase pulse");

    // Normal ramp again: the next command works
    cbr_tb.u_flash.set_hv_ramp(1000ns);
    start_program(1, 3, 9, 128'h0123_4567_89AB_CDEF_FEDC_BA98_7654_3210, "program again");
    wait_pe_done(1, 100_000, status, "program again");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_OK, "program again OK");

    cbr_tb.finish();
  end

endmodule
