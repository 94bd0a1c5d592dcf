// =============================================================================
// cbr_pe_tb.sv : program and erase engine unit testbench
// =============================================================================

module cbr_pe_tb;
  import cbr_pkg::*;
  import cbr_bch_pkg::pair_data_t;

  localparam int FRAC = 16;
  localparam int SLOT_MAIN = 0;
  localparam int SLOT_INFO = 1;
  localparam int PSECT_MAIN = 5;
  localparam int WATCHDOG_CYCLES = 200000;

  logic      clk;
  logic      rst_n;
  cfg_t      cfg;
  ecc_mode_e mode;
  logic      hv_hold;

  cbr_pe_if pe ();
  cbr_bank_if bank ();

  cbr_pe_engine #(
      .BANK_ID(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .cfg        (cfg),
      .mode       (mode),
      .cmd        (pe),
      .rd         (bank),
      .hv_hold    (hv_hold),
      .erase_ok   (),
      .erase_psect()
  );

  cbr_pe_bank_stub u_stub (
      .clk    (clk),
      .rst_n  (rst_n),
      .hv_hold(hv_hold),
      .rd     (bank)
  );

  initial clk = 1'b0;
  always #1.176 clk = ~clk;

  // ---------------------------------------------------------------------------
  // Monitors
  // ---------------------------------------------------------------------------
  int   errors;
  int   hv_rises;
  logic hv_last;

  // results beside status and pulses, 0 unless a test sets them
  int   expect_pulses_hi;
  int   expect_unverified;
  int   expect_unverified_hi;

  always @(posedge clk) begin
    if (hv_hold && !hv_last) hv_rises++;
    hv_last <= hv_hold;
  end

  task automatic check(input logic condition, input string message);
    if (!condition) begin
      errors++;
      $error("%s", message);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Reference code, written from the code construction
  // ---------------------------------------------------------------------------
  // Data bit i sits at the (i+1)-th Hamming position from 3 that is not a power
  // of two, check bit j < 8 at position 2**j, check bit 8 is overall parity.
  function automatic check_t model_linear_check(input line_t data);
    check_t check_bits;
    int position;
    check_bits = '0;
    position   = 2;
    for (int i = 0; i < DATA_W; i++) begin
      position++;
      while ((position & (position - 1)) == 0) position++;
      if (data[i]) check_bits[7:0] ^= 8'(position);
    end
    check_bits[8] = ^{data, check_bits[7:0]};
    return check_bits;
  endfunction

  function automatic codeword_t model_encode(input line_t data);
    check_t ones_mask;
    ones_mask = ~model_linear_check('1);
    return {model_linear_check(data) ^ ones_mask, data};
  endfunction

  function automatic int ev_code();
    return (cfg.ev_offset > cfg.nominal_ref) ? 0 : int'(cfg.nominal_ref) - int'(cfg.ev_offset);
  endfunction

  function automatic int blank_code();
    return (cfg.ev_offset / 2 > cfg.nominal_ref) ? 0 : int'(cfg.nominal_ref) - int'(cfg.ev_offset / 2);
  endfunction

  function automatic int pv_code();
    int sum;
    sum = int'(cfg.nominal_ref) + int'(cfg.pv_offset);
    return (sum > 255) ? 255 : sum;
  endfunction

  // ---------------------------------------------------------------------------
  // Reference model of program and erase
  // ---------------------------------------------------------------------------
  int model_thr[LINES][CODE_W];
  int model_resumes[$];

  function automatic logic model_blank(input int line, input codeword_t target);
    for (int c = 0; c < CODE_W; c++) begin
      if (target[c] && !(model_thr[line][c] < blank_code() * FRAC)) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Program loop of one line on the model thresholds. Pulse numbers count from
  // the start of the command, as the stub counts them for its HV time-out.
  task automatic model_line_loop(input int slot, input int line, input codeword_t target,
                                 input int hv_fail_pulse, inout int command_pulses,
                                 output pe_status_e status, output int pulses,
                                 output int unverified);
    codeword_t mask;
    pulses     = 0;
    unverified = 0;
    for (int c = 0; c < CODE_W; c++)
      mask[c] = !target[c] && (model_thr[line][c] < pv_code() * FRAC);
    forever begin
      if (mask == '0) begin
        status = PE_OK;
        return;
      end
      if (pulses == int'(cfg.prog_max_pulses)) begin
        status     = PE_EXHAUSTED;
        unverified = $countones(mask);
        return;
      end
      if (command_pulses + 1 == hv_fail_pulse) begin
        status = PE_HV_TIMEOUT;
        return;
      end
      for (int c = 0; c < CODE_W; c++) begin
        if (mask[c]) model_thr[line][c] += u_stub.prog_step[slot][line][c];
      end
      pulses++;
      command_pulses++;
      for (int c = 0; c < CODE_W; c++) mask[c] = mask[c] && (model_thr[line][c] < pv_code() * FRAC);
    end
  endtask

  // Cell thresholds of one line after a program, with status and pulse count.
  task automatic model_program(input int slot, input int line, input line_t data,
                               input int hv_fail_pulse, output pe_status_e status,
                               output int pulses, output int unverified);
    codeword_t target;
    int command_pulses;
    target = model_encode(data);
    for (int c = 0; c < CODE_W; c++) model_thr[line][c] = u_stub.thr[slot][line][c];
    pulses = 0;
    unverified = 0;
    command_pulses = 0;
    if (!model_blank(line, target)) begin
      status = PE_NOT_BLANK;
      return;
    end
    model_line_loop(slot, line, target, hv_fail_pulse, command_pulses, status, pulses, unverified);
  endtask

  // A pair program in BCH mode: both blank checks, then the loop of line 2k
  // and the loop of line 2k + 1, which runs whatever line 2k ended with.
  task automatic model_program_pair(input int slot, input int line, input pair_data_t data,
                                    input int hv_fail_pulse, output pe_status_e status,
                                    output int pulses, output int pulses_hi,
                                    output int unverified, output int unverified_hi);
    cbr_ref_bch_pkg::ref_pair_t target;
    pe_status_e status_low;
    pe_status_e status_high;
    int unverified_low;
    int unverified_high;
    int command_pulses;
    target = cbr_ref_bch_pkg::ref_bch_encode(data);
    for (int l = line; l < line + 2; l++) begin
      for (int c = 0; c < CODE_W; c++) model_thr[l][c] = u_stub.thr[slot][l][c];
    end
    pulses = 0;
    pulses_hi = 0;
    unverified = 0;
    unverified_hi = 0;
    command_pulses = 0;
    if (!model_blank(line, target[0]) || !model_blank(line + 1, target[1])) begin
      status = PE_NOT_BLANK;
      return;
    end

    model_line_loop(slot, line, target[0], hv_fail_pulse, command_pulses, status_low, pulses,
                    unverified_low);
    if (status_low == PE_HV_TIMEOUT) begin
      status = status_low;
      return;
    end
    model_line_loop(slot, line + 1, target[1], hv_fail_pulse, command_pulses, status_high,
                    pulses_hi, unverified_high);
    if (status_high == PE_HV_TIMEOUT) begin
      status = status_high;
      return;
    end

    if (status_low == PE_OK && status_high == PE_OK) begin
      status = PE_OK;
    end else begin
      status        = PE_EXHAUSTED;
      unverified    = unverified_low;
      unverified_hi = unverified_high;
    end
  endtask

  function automatic logic model_line_erased(input int line);
    for (int c = 0; c < CODE_W; c++) begin
      if (!(model_thr[line][c] < ev_code() * FRAC)) return 1'b0;
    end
    return 1'b1;
  endfunction

  task automatic model_erase(input int slot, input int hv_fail_pulse, output pe_status_e status,
                             output int pulses);
    int line;
    for (int l = 0; l < LINES; l++) begin
      for (int c = 0; c < CODE_W; c++) model_thr[l][c] = u_stub.thr[slot][l][c];
    end
    model_resumes.delete();
    pulses = 0;
    line   = 0;
    if (cfg.erase_max_pulses == '0) begin
      status = PE_EXHAUSTED;
      return;
    end
    forever begin
      if (pulses + 1 == hv_fail_pulse) begin
        status = PE_HV_TIMEOUT;
        return;
      end
      for (int l = 0; l < LINES; l++) begin
        for (int c = 0; c < CODE_W; c++) model_thr[l][c] -= u_stub.erase_step[slot][l][c];
      end
      pulses++;
      model_resumes.push_back(line);
      while (line < LINES && model_line_erased(line)) line++;
      if (line == LINES) begin
        status = PE_OK;
        return;
      end
      if (pulses == int'(cfg.erase_max_pulses)) begin
        status = PE_EXHAUSTED;
        return;
      end
    end
  endtask

  function automatic int line_mismatches(input int slot, input int line);
    int count;
    count = 0;
    for (int c = 0; c < CODE_W; c++) begin
      if (u_stub.thr[slot][line][c] != model_thr[line][c]) count++;
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Array setup
  // ---------------------------------------------------------------------------
  task automatic fill_erased(input int slot);
    for (int l = 0; l < LINES; l++) begin
      for (int c = 0; c < CODE_W; c++) begin
        u_stub.thr[slot][l][c] = (ev_code() - 40) * FRAC + $urandom_range(38 * FRAC);
        u_stub.prog_step[slot][l][c] = 6 * FRAC + $urandom_range(8 * FRAC);
        u_stub.erase_step[slot][l][c] = 80 * FRAC;
      end
    end
  endtask

  // Every cell of a sector filled this way erases in one pulse.
  task automatic fill_programmed(input int slot);
    for (int l = 0; l < LINES; l++) begin
      for (int c = 0; c < CODE_W; c++) begin
        u_stub.thr[slot][l][c] = 130 * FRAC + $urandom_range(50 * FRAC);
        u_stub.prog_step[slot][l][c] = 8 * FRAC;
        u_stub.erase_step[slot][l][c] = 70 * FRAC + $urandom_range(30 * FRAC);
      end
    end
  endtask

  function automatic line_t random_line();
    return {$urandom, $urandom, $urandom, $urandom};
  endfunction

  function automatic pair_data_t random_pair();
    return {random_line(), random_line()};
  endfunction

  // ---------------------------------------------------------------------------
  // Command driver
  // ---------------------------------------------------------------------------
  // Tasks start and end just after a falling edge.
  task automatic send(input pe_op_e op, input int psect, input int line, input line_t data);
    pe.cmd_valid       = 1'b1;
    pe.cmd_op          = op;
    pe.cmd_addr        = '{psect: PSECT_W'(psect), line: LINE_W'(line)};
    pe.cmd_data        = data;
    pe.cmd_lsect_valid = 1'b0;
    pe.cmd_lsect       = '0;
    while (!pe.cmd_ready) @(negedge clk);
    @(negedge clk);
    pe.cmd_valid = 1'b0;
  endtask

  task automatic wait_done(output pe_status_e status, output int pulses);
    int cycles;
    cycles = 0;
    while (!pe.done) begin
      @(negedge clk);
      cycles++;
      if (cycles > WATCHDOG_CYCLES) begin
        $error("watchdog: command did not finish in %0d cycles", WATCHDOG_CYCLES);
        $display("FAIL pe watchdog");
        $finish;
      end
    end
    status = pe.status;
    pulses = int'(pe.pulses);
  endtask

  task automatic run(input string name, input pe_op_e op, input int psect, input int line,
                     input line_t data, input pe_status_e expected_status,
                     input int expected_pulses);
    pe_status_e status;
    int pulses;
    send(op, psect, line, data);
    wait_done(status, pulses);
    check(status == expected_status, $sformatf(
          "%s: status %s, expected %s", name, status.name(), expected_status.name()));
    check(pulses == expected_pulses, $sformatf(
          "%s: %0d pulses, expected %0d", name, pulses, expected_pulses));
    check(int'(pe.pulses_hi) == expect_pulses_hi, $sformatf(
          "%s: %0d pulses on line 2k + 1, expected %0d", name, pe.pulses_hi, expect_pulses_hi));
    check(int'(pe.unverified) == expect_unverified, $sformatf(
          "%s: %0d unverified cells, expected %0d", name, pe.unverified, expect_unverified));
    check(int'(pe.unverified_hi) == expect_unverified_hi, $sformatf(
          "%s: %0d unverified cells on line 2k + 1, expected %0d", name, pe.unverified_hi,
          expect_unverified_hi));
    $display("%s: %s after %0d and %0d pulses, %0d and %0d unverified", name, status.name(),
             pulses, pe.pulses_hi, pe.unverified, pe.unverified_hi);
    expect_pulses_hi     = 0;
    expect_unverified    = 0;
    expect_unverified_hi = 0;
  endtask

  task automatic program_checked(input string name, input int slot, input int line,
                                 input line_t data, input int hv_fail_pulse);
    pe_status_e expected_status;
    int expected_pulses;
    model_program(slot, line, data, hv_fail_pulse, expected_status, expected_pulses,
                  expect_unverified);
    u_stub.hv_timeout_at_pulse = hv_fail_pulse;
    u_stub.clear_logs();
    run(name, PE_PROG, u_stub.slot_psect[slot], line, data, expected_status, expected_pulses);
    check(line_mismatches(slot, line) == 0, $sformatf(
          "%s: %0d cells differ from the model", name, line_mismatches(slot, line)));
    u_stub.hv_timeout_at_pulse = 0;
  endtask

  task automatic program_pair_checked(input string name, input int slot, input int line,
                                      input pair_data_t data, input int hv_fail_pulse);
    pe_status_e expected_status;
    int expected_pulses;
    model_program_pair(slot, line, data, hv_fail_pulse, expected_status, expected_pulses,
                       expect_pulses_hi, expect_unverified, expect_unverified_hi);
    u_stub.hv_timeout_at_pulse = hv_fail_pulse;
    u_stub.clear_logs();
    pe.cmd_data_hi = data[2*DATA_W-1:DATA_W];
    run(name, PE_PROG, u_stub.slot_psect[slot], line, data[DATA_W-1:0], expected_status,
        expected_pulses);
    pe.cmd_data_hi = random_line();
    for (int l = line; l < line + 2; l++) begin
      check(line_mismatches(slot, l) == 0, $sformatf(
            "%s: %0d cells of line %0d differ from the model", name, line_mismatches(slot, l), l));
    end
    u_stub.hv_timeout_at_pulse = 0;
  endtask

  // Requests of a pair: both blank checks, then line 2k only, then line
  // 2k + 1 only when its loop is expected to run.
  task automatic check_pair_order(input string name, input int line, input logic high_loop);
    int position;
    int requests;
    requests = u_stub.request_lines.size();
    check(requests >= 2 && u_stub.request_lines[0] == line && u_stub.request_lines[1] == line + 1,
          $sformatf("%s: blank checks not on lines %0d and %0d: %p", name, line, line + 1,
                    u_stub.request_lines));
    position = 2;
    while (position < requests && u_stub.request_lines[position] == line) position++;
    check(position > 2, $sformatf("%s: no verify read of line %0d", name, line));
    if (high_loop) begin
      check(position < requests, $sformatf("%s: no request to line %0d", name, line + 1));
    end else begin
      check(position == requests, $sformatf("%s: line %0d requested after line %0d ended", name,
                                            line + 1, line));
    end
    while (position < requests && u_stub.request_lines[position] == line + 1) position++;
    check(position == requests, $sformatf("%s: request order %p", name, u_stub.request_lines));
  endtask

  task automatic erase_checked(input string name, input int slot, input int hv_fail_pulse);
    pe_status_e expected_status;
    int expected_pulses;
    int differ;
    model_erase(slot, hv_fail_pulse, expected_status, expected_pulses);
    u_stub.hv_timeout_at_pulse = hv_fail_pulse;
    u_stub.clear_logs();
    run(name, PE_ERASE, u_stub.slot_psect[slot], 0, '0, expected_status, expected_pulses);
    differ = 0;
    for (int l = 0; l < LINES; l++) differ += line_mismatches(slot, l);
    check(differ == 0, $sformatf("%s: %0d cells differ from the model", name, differ));
    if (hv_fail_pulse == 0) begin
      check(u_stub.pulse_lines == model_resumes, $sformatf(
            "%s: verify restarted at lines %p, expected %p", name, u_stub.pulse_lines, model_resumes
            ));
    end
    u_stub.hv_timeout_at_pulse = 0;
  endtask

  // ---------------------------------------------------------------------------
  // Tests
  // ---------------------------------------------------------------------------
  task automatic test_program_random();
    int exhausted;
    int passed;
    line_t data;
    pe_status_e status;
    int pulses;
    exhausted = 0;
    passed = 0;
    for (int line = 0; line < 12; line++) begin
      data = random_line();

      // slow cells on some lines, so that the pulse limit is reached
      if (line % 4 == 1) begin
        for (int c = 0; c < CODE_W; c++) begin
          u_stub.prog_step[SLOT_MAIN][line][c] = 2 * FRAC + $urandom_range(2 * FRAC);
        end
      end

      // a few target-0 cells already past program verify
      if (line % 3 == 0) begin
        codeword_t target;
        target = model_encode(data);
        for (int c = 0; c < CODE_W; c += 5) begin
          if (!target[c]) u_stub.thr[SLOT_MAIN][line][c] = (pv_code() + 3) * FRAC;
        end
      end
      program_checked($sformatf("program line %0d", line), SLOT_MAIN, line, data, 0);
      status = pe.status;
      pulses = int'(pe.pulses);
      if (status == PE_EXHAUSTED) exhausted++;
      if (status == PE_OK && pulses != 0) passed++;
    end
    check(passed != 0, "program random: no line programmed with pulses");
    check(exhausted != 0, "program random: no line exhausted");
  endtask

  task automatic test_all_ones();
    int rises;
    rises = hv_rises;
    u_stub.clear_logs();
    run("all ones", PE_PROG, PSECT_MAIN, 20, '1, PE_OK, 0);
    check(u_stub.pulses == 0, "all ones: a pulse was requested");
    check(hv_rises == rises, "all ones: hv_hold was raised");
    check(u_stub.reads == 2, $sformatf("all ones: %0d reads, expected 2", u_stub.reads));
  endtask

  task automatic test_not_blank();
    line_t data;
    codeword_t target;
    int rises;
    data   = random_line();
    target = model_encode(data);
    for (int c = 0; c < CODE_W; c++) begin
      if (target[c]) begin
        // reads 1 at nominal, 0 at the blank-check code
        u_stub.thr[SLOT_MAIN][21][c] = blank_code() * FRAC + FRAC / 2;
        break;
      end
    end
    rises = hv_rises;
    program_checked("not blank", SLOT_MAIN, 21, data, 0);
    check(pe.status == PE_NOT_BLANK, "not blank: model did not predict a refusal");
    check(u_stub.pulses == 0, "not blank: a pulse was requested");
    check(hv_rises == rises, "not blank: hv_hold was raised");
  endtask

  task automatic test_program_exhausted();
    line_t data;
    codeword_t target;
    data   = random_line();
    target = model_encode(data);
    for (int c = 0; c < CODE_W; c++) begin
      if (!target[c]) begin
        u_stub.prog_step[SLOT_MAIN][22][c] = 0;
        break;
      end
    end
    program_checked("program stuck cell", SLOT_MAIN, 22, data, 0);
    check(pe.status == PE_EXHAUSTED && int'(pe.pulses) == int'(cfg.prog_max_pulses),
          "program stuck cell: not exhausted at the limit");
  endtask

  task automatic test_back_to_back();
    pe_status_e status;
    int pulses;
    send(PE_PROG, PSECT_MAIN, 23, '1);
    wait_done(status, pulses);
    check(pe.cmd_ready, "back to back: not ready in the done cycle");
    send(PE_PROG, PSECT_MAIN, 24, '1);
    wait_done(status, pulses);
    check(status == PE_OK && pulses == 0, "back to back: second command failed");
  endtask

  task automatic test_erase_resume();
    fill_programmed(SLOT_MAIN);
    u_stub.thr[SLOT_MAIN][100][5] = 170 * FRAC;
    u_stub.erase_step[SLOT_MAIN][100][5] = 30 * FRAC;
    u_stub.thr[SLOT_MAIN][300][77] = 175 * FRAC;
    u_stub.erase_step[SLOT_MAIN][300][77] = 12 * FRAC;
    erase_checked("erase with resume", SLOT_MAIN, 0);
    check(u_stub.max_outstanding >= 2, $sformatf(
          "erase with resume: verify reads not overlapped (at most %0d)", u_stub.max_outstanding));
    check(pe.pulses > 2, "erase with resume: model needed no retry");
  endtask

  task automatic test_erase_exhausted();
    fill_programmed(SLOT_MAIN);
    u_stub.thr[SLOT_MAIN][400][3] = 150 * FRAC;
    u_stub.erase_step[SLOT_MAIN][400][3] = 0;
    erase_checked("erase stuck cell", SLOT_MAIN, 0);
    check(pe.status == PE_EXHAUSTED && int'(pe.pulses) == int'(cfg.erase_max_pulses),
          "erase stuck cell: not exhausted at the limit");
  endtask

  task automatic test_hv_timeout();
    fill_erased(SLOT_MAIN);
    program_checked("program hv timeout", SLOT_MAIN, 30, random_line(), 2);
    check(pe.status == PE_HV_TIMEOUT, "program hv timeout: not reported");
    check(!hv_hold, "program hv timeout: hv_hold still high");
    fill_programmed(SLOT_MAIN);
    erase_checked("erase hv timeout", SLOT_MAIN, 1);
    check(pe.status == PE_HV_TIMEOUT, "erase hv timeout: not reported");
  endtask

  task automatic test_settle_timeout();
    fill_programmed(SLOT_MAIN);
    u_stub.clear_logs();
    u_stub.settle_timeout_at_read = 50;
    run("erase settle timeout", PE_ERASE, PSECT_MAIN, 0, '0, PE_SETTLE_TIMEOUT, 1);
    u_stub.settle_timeout_at_read = 0;

    // no response of the aborted sweep may reach the next command
    fill_erased(SLOT_INFO);
    program_checked("program after settle timeout", SLOT_INFO, 5, random_line(), 0);

    // time-out on the pre-verify read of a program
    u_stub.clear_logs();
    u_stub.settle_timeout_at_read = 2;
    run("program settle timeout", PE_PROG, PSECT_INFO_BASE, 6, random_line(), PE_SETTLE_TIMEOUT, 0);
    u_stub.settle_timeout_at_read = 0;
    check(u_stub.pulses == 0, "program settle timeout: a pulse was requested");
  endtask

  task automatic test_info_block();
    fill_erased(SLOT_INFO);
    program_checked("info block program", SLOT_INFO, 300, random_line(), 0);
    program_checked("info block program last line", SLOT_INFO, LINES - 1, random_line(), 0);
    erase_checked("info block erase", SLOT_INFO, 0);
  endtask

  task automatic test_reference_limits();
    cfg_t saved;
    saved = cfg;

    // program verify saturates at the top code
    cfg.nominal_ref = 8'd250;
    fill_erased(SLOT_INFO);
    for (int c = 0; c < CODE_W; c++) u_stub.prog_step[SLOT_INFO][40][c] = 40 * FRAC;
    program_checked("program verify at code 255", SLOT_INFO, 40, random_line(), 0);

    // the blank check saturates at code 0, where no cell reads 1
    cfg.nominal_ref = 8'd5;
    program_checked("blank check at code 0", SLOT_INFO, 41, random_line(), 0);
    check(pe.status == PE_NOT_BLANK, "blank check at code 0: not refused");
    cfg = saved;
  endtask

  task automatic test_erase_no_pulses();
    int rises;
    cfg.erase_max_pulses = '0;
    rises = hv_rises;
    u_stub.clear_logs();
    run("erase with no pulses allowed", PE_ERASE, PSECT_MAIN, 0, '0, PE_EXHAUSTED, 0);
    check(u_stub.pulses == 0 && u_stub.reads == 0, "erase with no pulses allowed: bank accessed");
    check(hv_rises == rises, "erase with no pulses allowed: hv_hold raised");
    cfg.erase_max_pulses = 8'd8;
  endtask

  task automatic test_reset_mid_erase();
    pe_status_e status;
    int pulses;
    fill_programmed(SLOT_MAIN);
    fill_erased(SLOT_INFO);
    send(PE_ERASE, PSECT_MAIN, 0, '0);
    repeat (300) @(negedge clk);
    check(pe.busy, "reset mid erase: command already over");
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    check(!pe.busy && !bank.req_valid && !hv_hold && !pe.done, "reset mid erase: engine not idle");

    // command presented in the first cycle after reset
    pe.cmd_valid = 1'b1;
    pe.cmd_op    = PE_PROG;
    pe.cmd_addr  = '{psect: PSECT_W'(PSECT_INFO_BASE), line: LINE_W'(7)};
    pe.cmd_data  = '1;
    rst_n        = 1'b1;
    check(pe.cmd_ready, "reset mid erase: not ready in the first cycle after reset");
    @(negedge clk);
    pe.cmd_valid = 1'b0;
    check(pe.busy, "reset mid erase: first command after reset not taken");
    wait_done(status, pulses);
    check(status == PE_OK && pulses == 0, "reset mid erase: command after reset failed");
    $display("reset mid erase: %s after %0d pulses", status.name(), pulses);
  endtask

  // ---------------------------------------------------------------------------
  // Pair programs in BCH mode
  // ---------------------------------------------------------------------------
  // Target-0 cells of the line that never move, so the line exhausts.
  task automatic stick_cells(input int slot, input int line, input codeword_t target,
                             input int count);
    int stuck;
    stuck = 0;
    for (int c = $urandom_range(CODE_W - 1); c < 2 * CODE_W && stuck < count; c += 3) begin
      if (!target[c%CODE_W] && u_stub.prog_step[slot][line][c%CODE_W] != 0) begin
        u_stub.prog_step[slot][line][c%CODE_W] = 0;
        stuck++;
      end
    end
  endtask

  // A pair left with at most two unverified cells reads back its data through
  // the reference decoder at the nominal code.
  task automatic check_pair_reads(input int line, input pair_data_t data);
    cbr_ref_bch_pkg::ref_pair_t      cells;
    cbr_ref_bch_pkg::ref_bch_result_t result;
    for (int l = 0; l < 2; l++) cells[l] = u_stub.sense(SLOT_MAIN, line + l, cfg.nominal_ref);
    result = cbr_ref_bch_pkg::ref_bch_decode(cells);
    check(!result.uncorrectable && cbr_ref_bch_pkg::ref_bch_data(result.code) == data,
          $sformatf("pair %0d: data not read back through the decoder (%0d bits corrected)", line,
                    result.corrected));
  endtask

  task automatic test_pair_random();
    cbr_ref_bch_pkg::ref_pair_t target;
    pair_data_t data;
    int line;
    int both_pulsed;
    int low_exhausted;
    int high_exhausted;
    both_pulsed = 0;
    low_exhausted = 0;
    high_exhausted = 0;
    fill_erased(SLOT_MAIN);
    for (int k = 0; k < 12; k++) begin
      line   = 100 + 2 * k;
      data   = random_pair();
      target = cbr_ref_bch_pkg::ref_bch_encode(data);
      if (k % 4 == 1 || k % 4 == 3) stick_cells(SLOT_MAIN, line, target[0], 1 + k / 4);
      if (k % 4 == 2 || k % 4 == 3) stick_cells(SLOT_MAIN, line + 1, target[1], 2 + k);

      // a few target-0 cells of line 2k + 1 already past program verify
      if (k % 3 == 0) begin
        for (int c = 0; c < CODE_W; c += 7) begin
          if (!target[1][c]) u_stub.thr[SLOT_MAIN][line+1][c] = (pv_code() + 2) * FRAC;
        end
      end

      program_pair_checked($sformatf("pair %0d", line), SLOT_MAIN, line, data, 0);
      check_pair_order($sformatf("pair %0d", line), line, 1'b1);
      if (pe.unverified + pe.unverified_hi <= 2) check_pair_reads(line, data);
      if (pe.status == PE_OK && pe.pulses != '0 && pe.pulses_hi != '0) both_pulsed++;
      if (pe.status == PE_EXHAUSTED && pe.unverified != '0 && pe.pulses_hi != '0) low_exhausted++;
      if (pe.status == PE_EXHAUSTED && pe.unverified == '0 && pe.unverified_hi != '0)
        high_exhausted++;
    end
    check(both_pulsed != 0, "pair random: no pair verified with pulses on both lines");
    check(low_exhausted != 0, "pair random: no pair programmed line 2k + 1 after line 2k exhausted");
    check(high_exhausted != 0, "pair random: no pair exhausted on line 2k + 1 alone");
  endtask

  task automatic test_pair_odd_line();
    int rises;
    fill_erased(SLOT_MAIN);
    for (int l = 0; l < LINES; l++) begin
      for (int c = 0; c < CODE_W; c++) model_thr[l][c] = u_stub.thr[SLOT_MAIN][l][c];
    end
    rises = hv_rises;
    u_stub.clear_logs();
    pe.cmd_data_hi = random_line();
    run("pair odd line", PE_PROG, PSECT_MAIN, 131, random_line(), PE_ODD_LINE, 0);
    check(u_stub.reads == 0 && u_stub.pulses == 0, "pair odd line: bank accessed");
    check(hv_rises == rises, "pair odd line: hv_hold raised");
    check(line_mismatches(SLOT_MAIN, 131) == 0 && line_mismatches(SLOT_MAIN, 130) == 0,
          "pair odd line: cells changed");

    // the last line of the sector is odd too
    u_stub.clear_logs();
    run("pair last line", PE_PROG, PSECT_MAIN, LINES - 1, '1, PE_ODD_LINE, 0);
    check(u_stub.reads == 0 && u_stub.pulses == 0, "pair last line: bank accessed");

    // the engine takes the next command at once
    program_pair_checked("pair after odd line", SLOT_MAIN, 130, random_pair(), 0);
  endtask

  task automatic test_pair_not_blank();
    cbr_ref_bch_pkg::ref_pair_t target;
    pair_data_t data;
    int rises;
    fill_erased(SLOT_MAIN);
    for (int high = 0; high < 2; high++) begin
      data   = random_pair();
      target = cbr_ref_bch_pkg::ref_bch_encode(data);
      for (int c = 0; c < CODE_W; c++) begin
        if (target[high][c]) begin
          // reads 1 at nominal, 0 at the blank-check code
          u_stub.thr[SLOT_MAIN][140+high][c] = blank_code() * FRAC + FRAC / 2;
          break;
        end
      end
      rises = hv_rises;
      program_pair_checked($sformatf("pair not blank on line %0d", 140 + high), SLOT_MAIN, 140,
                           data, 0);
      check(pe.status == PE_NOT_BLANK, "pair not blank: model did not predict a refusal");
      check(u_stub.pulses == 0 && u_stub.reads == 1 + high, $sformatf(
            "pair not blank: %0d reads and %0d pulses", u_stub.reads, u_stub.pulses));
      check(hv_rises == rises, "pair not blank: hv_hold raised");
      fill_erased(SLOT_MAIN);
    end
  endtask

  task automatic test_pair_all_ones();
    int rises;
    rises = hv_rises;
    fill_erased(SLOT_MAIN);
    program_pair_checked("pair all ones", SLOT_MAIN, 150, '1, 0);
    check(pe.status == PE_OK && pe.pulses == '0 && pe.pulses_hi == '0,
          "pair all ones: not OK without pulses");
    check(u_stub.reads == 4, $sformatf("pair all ones: %0d reads, expected 4", u_stub.reads));
    check(hv_rises == rises, "pair all ones: hv_hold raised");
  endtask

  task automatic test_pair_timeouts();
    pair_data_t data;
    pe_status_e status;
    int pulses;
    int pulses_hi;
    int unverified;
    int unverified_hi;

    // HV time-out in line 2k ends the command before line 2k + 1
    fill_erased(SLOT_MAIN);
    data = random_pair();
    program_pair_checked("pair hv timeout low", SLOT_MAIN, 160, data, 2);
    check(pe.status == PE_HV_TIMEOUT, "pair hv timeout low: not reported");
    check(!hv_hold, "pair hv timeout low: hv_hold still high");
    check_pair_order("pair hv timeout low", 160, 1'b0);

    // HV time-out at the first pulse of line 2k + 1
    data = random_pair();
    model_program_pair(SLOT_MAIN, 162, data, 0, status, pulses, pulses_hi, unverified,
                       unverified_hi);
    check(pulses_hi != 0, "pair hv timeout high: model needs no pulse on line 2k + 1");
    program_pair_checked("pair hv timeout high", SLOT_MAIN, 162, data, pulses + 1);
    check(pe.status == PE_HV_TIMEOUT && int'(pe.pulses) == pulses,
          "pair hv timeout high: not reported after the pulses of line 2k");

    // settle time-out on the blank check of line 2k + 1
    u_stub.clear_logs();
    u_stub.settle_timeout_at_read = 2;
    pe.cmd_data_hi = random_line();
    run("pair settle timeout", PE_PROG, PSECT_MAIN, 164, random_line(), PE_SETTLE_TIMEOUT, 0);
    u_stub.settle_timeout_at_read = 0;
    check(u_stub.pulses == 0 && u_stub.reads == 2, "pair settle timeout: bank accessed after it");
  endtask

  // Information sectors stay single lines with SECDED, and erase is the same.
  task automatic test_pair_mode_info_and_erase();
    fill_erased(SLOT_INFO);
    program_checked("BCH mode info block odd line", SLOT_INFO, 301, random_line(), 0);
    program_checked("BCH mode info block even line", SLOT_INFO, 302, random_line(), 0);
    fill_programmed(SLOT_MAIN);
    u_stub.thr[SLOT_MAIN][200][9] = 172 * FRAC;
    u_stub.erase_step[SLOT_MAIN][200][9] = 25 * FRAC;
    erase_checked("BCH mode erase", SLOT_MAIN, 0);
    check(pe.status == PE_OK && pe.pulses > 1, "BCH mode erase: model needed no retry");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    errors = 0;
    hv_rises = 0;
    hv_last = 1'b0;
    expect_pulses_hi = 0;
    expect_unverified = 0;
    expect_unverified_hi = 0;
    mode = MODE_SECDED;
    cfg = CFG_RESET;
    cfg.prog_max_pulses = 8'd16;
    cfg.erase_max_pulses = 8'd8;
    pe.cmd_valid = 1'b0;
    pe.cmd_op = PE_PROG;
    pe.cmd_addr = '0;
    pe.cmd_data = '0;
    pe.cmd_data_hi = random_line();
    pe.cmd_lsect_valid = 1'b0;
    pe.cmd_lsect = '0;
    u_stub.slot_psect[SLOT_MAIN] = PSECT_MAIN;
    u_stub.slot_psect[SLOT_INFO] = PSECT_INFO_BASE;
    fill_erased(SLOT_MAIN);
    fill_erased(SLOT_INFO);

    rst_n = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    test_program_random();
    test_all_ones();
    test_not_blank();
    test_program_exhausted();
    test_back_to_back();
    test_erase_resume();
    test_erase_exhausted();
    test_hv_timeout();
    test_settle_timeout();
    test_info_block();
    test_reference_limits();
    test_erase_no_pulses();

    // overlapped verify reads with a bank that never stalls
    u_stub.ready_pct = 100;
    u_stub.read_lat_min = 6;
    u_stub.read_lat_max = 9;
    fill_programmed(SLOT_INFO);
    erase_checked("erase without backpressure", SLOT_INFO, 0);
    check(u_stub.max_outstanding >= 3, "erase without backpressure: reads not overlapped");
    u_stub.ready_pct = 70;
    u_stub.read_lat_min = 2;
    u_stub.read_lat_max = 5;

    test_reset_mid_erase();

    mode = MODE_BCH;
    test_pair_random();
    test_pair_odd_line();
    test_pair_not_blank();
    test_pair_all_ones();
    test_pair_timeouts();
    test_pair_mode_info_and_erase();
    mode = MODE_SECDED;

    repeat (5) @(negedge clk);
    if (errors == 0) $display("PASS pe");
    else $display("FAIL pe (%0d errors)", errors);
    $finish;
  end

endmodule
