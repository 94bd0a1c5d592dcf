// =============================================================================
// pe_exhaust.sv : program and erase pulse exhaustion with the candidate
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
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] target;
    logic [      31:0] status;
    int                stuck_bit;
    int                prog_before;
    int                erase_before;
    int                limit;

    cbr_tb.begin_test("pe_exhaust");
    for (int word_index = 0; word_index < 4; word_index++) data[32*word_index+:32] = $urandom();
    target    = cbr_tb.ref_model.encode(data);
    stuck_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && stuck_bit < 0; bit_index++) begin
      if (!target[bit_index]) stuck_bit = bit_index;
    end

    // A programmed cell of sector 31 that no erase can move
    cbr_tb.preload_sector_random(0, 31, 77);
    cbr_tb.u_flash.stick_cell(0, 31, 0, 3, 130.0);

    // A target-0 cell of line 0/30/3 that no program can move
    cbr_tb.u_flash.stick_cell(0, 30, 3, stuck_bit, 100.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    limit = int'(PROG_MAX_PULSES_RESET);

    // Program exhaustion
    prog_before = cbr_tb.u_flash.prog_pulses[0];
    start_program(0, 30, 3, data, "program stuck");
    wait_pe_done(0, 200_000, status, "program stuck");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_EXHAUSTED, "program stuck EXHAUSTED");
    cbr_tb.check_eq(pulse_field(status), limit, "program stuck PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[0] - prog_before, limit, "program macro pulses");

    // Only the stuck cell is left, and a single line has no second-line result
    reg_read(pe_reg(cbr_regs_pkg::PE_RESULT_OFFSET, 0), status, "PE_RESULT");
    cbr_tb.check_eq(status, 32'd1 << cbr_regs_pkg::PE_RESULT_UNVERIFIED_FIRST_LSB,
                    "program stuck PE_RESULT");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), status, "PE_CAND");
    cbr_tb.check_eq(status,
                    cbr_regs_pkg::PE_CAND_VALID_MASK |
                        (32'(cbr_regs_pkg::PE_CAND_KIND_PROGRAM) << cbr_regs_pkg::PE_CAND_KIND_LSB) |
                        (32'd3 << cbr_regs_pkg::PE_CAND_LINE_LSB) | 32'd30,
                    "candidate sector 30 line 3");
    cbr_tb.check_eq(cbr_tb.fm_hv_req[0], 1'b0, "HV dropped after exhaustion");

    // Candidate clear
    reg_write(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), cbr_regs_pkg::PE_CAND_VALID_MASK,
              "PE_CAND clear");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), status, "PE_CAND");
    cbr_tb.check_eq(status[31], 1'b0, "candidate cleared");

    // Erase exhaustion
    erase_before = cbr_tb.u_flash.erase_pulses[0];
    limit        = int'(ERASE_MAX_PULSES_RESET);
    start_erase(0, 31, "erase stuck");
    wait_pe_done(0, 2_000_000, status, "erase stuck");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_EXHAUSTED, "erase stuck EXHAUSTED");
    cbr_tb.check_eq(pulse_field(status), limit, "erase stuck PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[0] - erase_before, limit, "erase macro pulses");
    reg_read(pe_reg(cbr_regs_pkg::PE_RESULT_OFFSET, 0), status, "PE_RESULT");
    cbr_tb.check_eq(status, 32'd0, "erase stuck PE_RESULT");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 0), status, "PE_CAND");
    cbr_tb.check_eq(status, cbr_regs_pkg::PE_CAND_VALID_MASK | 32'd31, "candidate sector 31");
    reg_read(cbr_regs_pkg::IRQ_RAW_OFFSET, status, "IRQ_RAW");
    cbr_tb.check(status[cbr_regs_pkg::IRQ_RAW_PE_ERROR_LSB] === 1'b1, "PE_ERROR raised");

    // The other bank saw nothing
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, 1), status, "PE_CAND bank 1");
    cbr_tb.check_eq(status, 32'd0, "no candidate in bank 1");

    cbr_tb.finish();
  end

endmodule
