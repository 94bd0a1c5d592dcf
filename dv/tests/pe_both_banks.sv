// =============================================================================
// pe_both_banks.sv : program in one bank while the other erases
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam real PROG_STEP = 24.0;
  localparam real ERASE_STEP = 40.0;
  localparam int PROG_SECTOR = 70;
  localparam int ERASE_SECTOR = 71;
  localparam int READ_SECTOR = 72;
  localparam int PROGRAMS = 6;

  // ---------------------------------------------------------------------------
  // Wait bounds of the Interface specification, section 4.2
  // ---------------------------------------------------------------------------
  localparam int E = 86;
  localparam int R = int'(RD_WAIT_RESET);
  localparam int S = int'(SUSPEND_CYCLES_RESET);
  localparam int M = int'(RESUME_MIN_RESET);
  localparam int P = int'(PROG_PULSE_RESET);

  // Program bank: the preempted-client row, 2E + (R + 1) + R + 3, dominates.
  // Erase bank: the resumed-pulse row, M + S + 2, dominates.
  localparam int PROG_READ_BOUND = 2 * E + (R + 1) + R + 3 + R + 3;
  localparam int ERASE_READ_BOUND = M + S + 2 + R + 3;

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
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic int status_code(input logic [31:0] status);
    return int'((status & PE_STATUS_STATUS_MASK) >> PE_STATUS_STATUS_LSB);
  endfunction

  function automatic int pulse_field(input logic [31:0] status);
    return int'((status & PE_STATUS_PULSES_MASK) >> PE_STATUS_PULSES_LSB);
  endfunction

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, bank), status, tag);
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(16);
      waited += 18;
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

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

  function automatic int predict_erase(input int bank, input int psect);
    real verify_code;
    real threshold;
    int  worst;
    int  pulses;
    verify_code = real'(cbr_tb.ref_model.nominal_ref - cbr_tb.ref_model.ev_offset);
    worst       = 1;
    for (int line = 0; line < LINES; line++) begin
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
        pulses    = 0;
        while (threshold - real'(pulses) * ERASE_STEP >= verify_code && pulses <= 255) pulses++;
        if (pulses > worst) worst = pulses;
      end
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Host reads to both banks while the commands run
  // ---------------------------------------------------------------------------
  bit reads_on;
  bit reads_running;
  int reads_done    [NUM_BANKS];
  int reads_slow    [NUM_BANKS];
  int reads_worst   [NUM_BANKS];
  int reads_wrong;

  task automatic host_traffic();
    cbr_ref_pkg::decode_t        line;
    logic                 [31:0] addr;
    logic                 [31:0] word;
    logic                        resp;
    int                          cycles;
    int                          bank;
    int                          bound;
    reads_running = 1'b1;
    while (reads_on) begin
      bank  = $urandom_range(1, 0);
      addr  = host_addr(bank, READ_SECTOR, $urandom_range(LINES - 1, 0), $urandom_range(3, 0));
      bound = bank == 0 ? PROG_READ_BOUND : ERASE_READ_BOUND;
      line  = cbr_tb.ref_model.host_line(addr);
      cbr_tb.u_ahb.read(addr, 3'd2, word, resp, cycles);
      if (resp !== 1'b0 || word !== line.data[32*addr[3:2]+:32]) begin
        reads_wrong++;
        if (reads_wrong <= 5) begin
          cbr_tb.note($sformatf(
                      "host read %h: resp %b data %h, expected %h",
                      addr,
                      resp,
                      word,
                      line.data[32*addr[3:2]+:32]
                      ));
        end
      end
      if (cycles > reads_worst[bank]) reads_worst[bank] = cycles;
      if (cycles > bound) reads_slow[bank]++;
      reads_done[bank]++;
      cbr_tb.wait_cycles($urandom_range(40, 0));
    end
    reads_running = 1'b0;
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data         [PROGRAMS];
    logic [      31:0] status;
    logic [      31:0] word;
    logic              resp;
    int                expected;
    int                erase_pulses;
    int                cycles;
    int                wrong;
    bit                overlap;

    cbr_tb.begin_test("pe_both_banks");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.u_flash.set_steps(PROG_STEP, 0.0, ERASE_STEP, 0.0);
    for (int index = 0; index < PROGRAMS; index++) begin
      for (int word_index = 0; word_index < 4; word_index++) begin
        data[index][32*word_index+:32] = $urandom();
      end
    end
    cbr_tb.preload_sector_random(1, ERASE_SECTOR, 32'h7171);
    cbr_tb.preload_sector_random(0, READ_SECTOR, 32'h7272);
    cbr_tb.preload_sector_random(1, READ_SECTOR, 32'h7273);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    // Erase in bank 1, a row of programs in bank 0, host reads to both
    erase_pulses = predict_erase(1, ERASE_SECTOR);
    cbr_tb.note($sformatf("erase 1/%0d expects %0d pulses", ERASE_SECTOR, erase_pulses));
    reads_on = 1'b1;
    fork
      host_traffic();
    join_none
    reg_write(pe_reg(PE_ADDR_OFFSET, 1), 32'(ERASE_SECTOR) << PE_ADDR_SECT_LSB, "bank 1 PE_ADDR");
    reg_write(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK | PE_CTRL_OP_MASK, "bank 1 erase");
    overlap = 1'b0;
    for (int index = 0; index < PROGRAMS; index++) begin
      expected = predict_program(0, PROG_SECTOR, 20 + index, data[index]);
      reg_write(pe_reg(PE_ADDR_OFFSET, 0), (32'(PROG_SECTOR) << PE_ADDR_SECT_LSB) | 32'(20 + index),
                "bank 0 PE_ADDR");
      for (int word_index = 0; word_index < 4; word_index++) begin
        reg_write(pe_reg(PE_DATA_OFFSET, 0) + 12'(4 * word_index), data[index][32*word_index+:32],
                  "bank 0 PE_DATA");
      end
      reg_write(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK, "bank 0 program");
      wait_pe_done(0, 200_000, status, $sformatf("program %0d", index));
      cbr_tb.check_eq(status_code(status), PE_OK, $sformatf("program %0d status", index));
      cbr_tb.check_eq(pulse_field(status), expected, $sformatf("program %0d PULSES", index));
      reg_read(pe_reg(PE_STATUS_OFFSET, 1), status, "bank 1 PE_STATUS");
      if (status[PE_STATUS_BUSY_LSB] === 1'b1) overlap = 1'b1;
    end
    cbr_tb.check(overlap, "bank 1 erase still busy when a bank 0 program ended");
    wait_pe_done(1, 2_000_000, status, "bank 1 erase");
    cbr_tb.check_eq(status_code(status), PE_OK, "bank 1 erase status");
    cbr_tb.check_eq(pulse_field(status), erase_pulses, "bank 1 erase PULSES");
    reads_on = 1'b0;
    wait (!reads_running);
    cbr_tb.to_low_phase();

    cbr_tb.note($sformatf(
                "host reads: bank 0 %0d (longest %0d, bound %0d), bank 1 %0d (longest %0d, bound %0d)",
                reads_done[0],
                reads_worst[0],
                PROG_READ_BOUND,
                reads_done[1],
                reads_worst[1],
                ERASE_READ_BOUND
                ));
    cbr_tb.check(reads_done[0] > 10 && reads_done[1] > 10, "host reads reached both banks");
    cbr_tb.check_eq(reads_wrong, 0, "host data and response during the commands");
    cbr_tb.check_eq(reads_slow[0], 0, "bank 0 reads within the program bound");
    cbr_tb.check_eq(reads_slow[1], 0, "bank 1 reads within the erase bound");

    // Results of both banks
    cbr_tb.check(cbr_tb.ref_model.erase_verified(1, ERASE_SECTOR), "bank 1 sector erased");
    wrong = 0;
    for (int line = 0; line < LINES; line += 7) begin
      cbr_tb.u_ahb.read(host_addr(1, ERASE_SECTOR, line, line % 4), 3'd2, word, resp, cycles);
      if (word !== 32'hFFFF_FFFF || resp !== 1'b0) wrong++;
    end
    cbr_tb.check_eq(wrong, 0, "bank 1 erased sector reads all ones");
    for (int index = 0; index < PROGRAMS; index++) begin
      for (int word_index = 0; word_index < 4; word_index++) begin
        cbr_tb.u_ahb.read(host_addr(0, PROG_SECTOR, 20 + index, word_index), 3'd2, word, resp,
                          cycles);
        cbr_tb.check_eq(word, data[index][32*word_index+:32], $sformatf(
                        "bank 0 line %0d word %0d", 20 + index, word_index));
      end
    end
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(host_addr(1, READ_SECTOR, 5, 0), "bank 1 idle miss", 1'b1, 3'd2, cycles);
    cbr_tb.host_read_check(host_addr(0, READ_SECTOR, 5, 0), "bank 0 idle miss", 1'b1, 3'd2, cycles);

    cbr_tb.finish();
  end

endmodule
