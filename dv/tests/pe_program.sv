// =============================================================================
// pe_program.sv : program with verify, blank refusal, both banks
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam real PROG_STEP = 24.0;
  localparam real ERASE_STEP = 40.0;
  localparam int SETTLE_CYCLES = 90;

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
  // Pulse prediction from the macro thresholds
  // ---------------------------------------------------------------------------
  // With zero step spread every pulse moves a masked cell by PROG_STEP, so a
  // cell needs the least n with threshold + n * step at or above the verify
  // code. The command needs the largest n of its cells.
  function automatic int predict_program(input int bank, input int psect, input int line,
                                         input logic [DATA_W-1:0] data);
    logic [CODE_W-1:0] target;
    real               threshold;
    real               verify_code;
    int                worst;
    int                pulses;
    target      = cbr_tb.ref_model.encode(data);
    verify_code = real'(cbr_tb.ref_model.nominal_ref + cbr_tb.ref_model.pv_offset);
    worst       = 0;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      if (target[bit_index]) continue;
      threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
      pulses    = 0;
      while (threshold < verify_code && pulses <= 255) begin
        threshold += PROG_STEP;
        pulses++;
      end
      if (pulses > worst) worst = pulses;
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // HV watch: overlap of both banks and requests during refused commands
  // ---------------------------------------------------------------------------
  bit both_hv_seen;
  int hv_rises[NUM_BANKS];
  bit hv_prev[NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.fm_hv_req === 2'b11) both_hv_seen = 1'b1;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.fm_hv_req[bank] === 1'b1 && !hv_prev[bank]) hv_rises[bank]++;
      hv_prev[bank] = cbr_tb.fm_hv_req[bank] === 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data_0;
    logic [DATA_W-1:0] data_1;
    logic [DATA_W-1:0] other;
    logic [      31:0] status;
    logic [      31:0] word;
    logic              resp;
    int                expected_0;
    int                expected_1;
    int                pulses_before;
    int                rises_before;
    int                cycles;
    int                bound;

    cbr_tb.begin_test("pe_program");
    cbr_tb.u_flash.set_steps(PROG_STEP, 0.0, ERASE_STEP, 0.0);
    for (int word_index = 0; word_index < 4; word_index++) begin
      data_0[32*word_index+:32] = $urandom();
      data_1[32*word_index+:32] = $urandom();
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // Program with verify
    cbr_tb.check(cbr_tb.ref_model.program_blank_ok(0, 10, 5, data_0), "line 0/10/5 blank");
    expected_0    = predict_program(0, 10, 5, data_0);
    pulses_before = cbr_tb.u_flash.prog_pulses[0];
    cbr_tb.note($sformatf("program 0/10/5 expects %0d pulses", expected_0));
    start_program(0, 10, 5, data_0, "program 0/10/5");

    // Host read in the first cycle after the command drops HV
    @(negedge cbr_tb.fm_hv_req[0]);
    cbr_tb.to_low_phase();
    cbr_tb.u_ahb.read(host_addr(0, 10, 5, 2), 3'd2, word, resp, cycles);
    bound = 2 * (cbr_tb.ref_model.rd_wait + 3) + SETTLE_CYCLES + 16;
    cbr_tb.measure("pe_program_read_after_end_cycles", cycles);
    cbr_tb.check_eq(resp, 1'b0, "read after program OKAY");
    cbr_tb.check_eq(word, data_0[64+:32], "read after program data");
    cbr_tb.check(cycles <= bound, $sformatf(
                 "read after program within %0d cycles (seen %0d)", bound, cycles));

    wait_pe_done(0, 100_000, status, "program 0/10/5");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_OK, "program 0/10/5 status");
    cbr_tb.check_eq(pulse_field(status), expected_0, "program 0/10/5 PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[0] - pulses_before, expected_0,
                    "program 0/10/5 pulses at the macro");
    cbr_tb.check(cbr_tb.ref_model.program_verified(0, 10, 5, data_0), "cells pass program verify");
    for (int word_index = 0; word_index < 4; word_index++) begin
      cbr_tb.u_ahb.read(host_addr(0, 10, 5, word_index), 3'd2, word, resp, cycles);
      cbr_tb.check_eq(word, data_0[32*word_index+:32], $sformatf("word %0d", word_index));
    end

    // Not blank: refused with no pulse and no HV
    other = ~data_0;
    cbr_tb.check(!cbr_tb.ref_model.program_blank_ok(0, 10, 5, other), "line 0/10/5 not blank");
    pulses_before = cbr_tb.u_flash.prog_pulses[0];
    rises_before  = hv_rises[0];
    start_program(0, 10, 5, other, "reprogram 0/10/5");
    wait_pe_done(0, 20_000, status, "reprogram 0/10/5");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_NOT_BLANK, "reprogram status NOT_BLANK");
    cbr_tb.check_eq(pulse_field(status), 0, "reprogram PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[0], pulses_before, "reprogram no macro pulse");
    cbr_tb.check_eq(hv_rises[0], rises_before, "reprogram raised no HV");

    // All ones needs no pulse
    pulses_before = cbr_tb.u_flash.prog_pulses[0];
    start_program(0, 10, 6, {DATA_W{1'b1}}, "program ones");
    wait_pe_done(0, 20_000, status, "program ones");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_OK, "program ones status");
    cbr_tb.check_eq(pulse_field(status), 0, "program ones PULSES");
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[0], pulses_before, "program ones no macro pulse");

    // Both banks at once
    expected_0 = predict_program(0, 11, 1, data_1);
    expected_1 = predict_program(1, 12, 2, data_0);
    start_program(0, 11, 1, data_1, "bank 0 program");
    start_program(1, 12, 2, data_0, "bank 1 program");
    wait_pe_done(0, 100_000, status, "bank 0 program");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_OK, "bank 0 status");
    cbr_tb.check_eq(pulse_field(status), expected_0, "bank 0 PULSES");
    wait_pe_done(1, 100_000, status, "bank 1 program");
    cbr_tb.check_eq(status_code(status), cbr_pkg::PE_OK, "bank 1 status");
    cbr_tb.check_eq(pulse_field(status), expected_1, "bank 1 PULSES");
    cbr_tb.check(both_hv_seen, "both banks held HV at once");
    cbr_tb.host_read_check(host_addr(0, 11, 1, 3), "bank 0 readback", 1'b0, 3'd2, cycles);
    cbr_tb.host_read_check(host_addr(1, 12, 2, 0), "bank 1 readback", 1'b0, 3'd2, cycles);
    cbr_tb.u_ahb.read(host_addr(1, 12, 2, 1), 3'd2, word, resp, cycles);
    cbr_tb.check_eq(word, data_0[32+:32], "bank 1 data word 1");

    // Done interrupt raw bit
    reg_read(cbr_regs_pkg::IRQ_RAW_OFFSET, status, "IRQ_RAW");
    cbr_tb.check(status[cbr_regs_pkg::IRQ_RAW_PE_DONE_LSB] === 1'b1, "PE_DONE raised");
    cbr_tb.check(status[cbr_regs_pkg::IRQ_RAW_PE_ERROR_LSB] === 1'b1,
                 "PE_ERROR raised by NOT_BLANK");

    cbr_tb.finish();
  end

endmodule
