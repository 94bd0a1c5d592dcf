// =============================================================================
// pe_starve.sv : program and erase progress under a host miss loop
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam real PROG_STEP = 24.0;
  localparam real ERASE_STEP = 40.0;
  localparam int BANK = 0;
  localparam int PROG_SECTOR = 50;
  localparam int ERASE_SECTOR = 51;
  localparam int READ_SECTOR = 52;
  localparam int MAX_GAP = 4;

  // ---------------------------------------------------------------------------
  // Wait bounds of the Interface specification, section 4.2
  // ---------------------------------------------------------------------------
  // E is the settle span with the macro's 200 ns settle, V the one vote of the
  // engine and the HV ramp is 1000 ns.
  localparam int SETTLE_SPAN = 86;
  localparam int HV_RAMP_CYCLES = 426;
  localparam int R = int'(RD_WAIT_RESET);
  localparam int S = int'(SUSPEND_CYCLES_RESET);
  localparam int M = int'(RESUME_MIN_RESET);
  localparam int P = int'(PROG_PULSE_RESET);
  localparam int PL = int'(PREEMPT_LIMIT_RESET);
  localparam int E = SETTLE_SPAN;

  function automatic int max_of(input int first, input int second);
    return first > second ? first : second;
  endfunction

  // Largest extra wait W of a program: the preempted-client row dominates.
  function automatic int program_wait();
    int wait_cycles;
    wait_cycles = R + 1;
    wait_cycles = max_of(wait_cycles, R + 2 + E);
    wait_cycles = max_of(wait_cycles, E + 2);
    wait_cycles = max_of(wait_cycles, max_of(P, E) + 1);
    wait_cycles = max_of(wait_cycles, 2 * E + (R + 1) + R + 3);
    return wait_cycles;
  endfunction

  // An erase adds the suspend rows, of which the resumed pulse dominates.
  function automatic int erase_wait();
    int wait_cycles;
    wait_cycles = program_wait();
    wait_cycles = max_of(wait_cycles, S + 3);
    wait_cycles = max_of(wait_cycles, max_of(S + 3, E + 1));
    wait_cycles = max_of(wait_cycles, M + S + 2);
    return wait_cycles;
  endfunction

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

  function automatic logic [31:0] host_addr(input int sector, input int line, input int word);
    return {10'd0, 1'(BANK), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Polls every 8 cycles and returns the cycles from the start write.
  task automatic wait_pe_done(input longint unsigned start_cycle, input int timeout,
                              output logic [31:0] status, output int elapsed, input string tag);
    do begin
      reg_read(PE_STATUS_OFFSET, status, tag);
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(8);
      elapsed = int'(cbr_tb.cycle - start_cycle);
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && elapsed < timeout);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int status_code(input logic [31:0] status);
    return int'((status & PE_STATUS_STATUS_MASK) >> PE_STATUS_STATUS_LSB);
  endfunction

  function automatic int pulse_field(input logic [31:0] status);
    return int'((status & PE_STATUS_PULSES_MASK) >> PE_STATUS_PULSES_LSB);
  endfunction

  // ---------------------------------------------------------------------------
  // Pulse prediction
  // ---------------------------------------------------------------------------
  function automatic int predict_program(input int psect, input int line,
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
      threshold = cbr_tb.u_flash.peek_threshold(BANK, psect, line, bit_index);
      pulses    = 0;
      while (threshold < verify_code && pulses <= 255) begin
        threshold += PROG_STEP;
        pulses++;
      end
      if (pulses > worst) worst = pulses;
    end
    return worst;
  endfunction

  function automatic int predict_erase(input int psect);
    real verify_code;
    real threshold;
    int  worst;
    int  pulses;
    verify_code = real'(cbr_tb.ref_model.nominal_ref - cbr_tb.ref_model.ev_offset);
    worst       = 1;
    for (int line = 0; line < LINES; line++) begin
      for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
        threshold = cbr_tb.u_flash.peek_threshold(BANK, psect, line, bit_index);
        pulses    = 0;
        while (threshold - real'(pulses) * ERASE_STEP >= verify_code && pulses <= 255) pulses++;
        if (pulses > worst) worst = pulses;
      end
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Host loop over three lines of the busy bank
  // ---------------------------------------------------------------------------
  bit hammer_on;
  bit hammer_running;
  int hammer_reads;
  int hammer_worst;
  int hammer_bound;
  int hammer_slow;
  int hammer_data_errors;

  task automatic hammer();
    cbr_ref_pkg::decode_t        line;
    logic                 [31:0] addr;
    logic                 [31:0] word;
    logic                        resp;
    int                          cycles;
    int                          index;
    index          = 0;
    hammer_running = 1'b1;
    while (hammer_on) begin
      addr = host_addr(READ_SECTOR, 3 * (index % 3), index % 4);
      line = cbr_tb.ref_model.host_line(addr);
      cbr_tb.u_ahb.read(addr, 3'd2, word, resp, cycles);
      if (resp !== 1'b0 || word !== line.data[32*addr[3:2]+:32]) hammer_data_errors++;
      if (cycles > hammer_worst) hammer_worst = cycles;
      if (cycles > hammer_bound) begin
        hammer_slow++;
        if (hammer_slow <= 5)
          cbr_tb.note($sformatf("host read %0d took %0d cycles", index, cycles));
      end
      hammer_reads++;
      index++;
      cbr_tb.wait_cycles($urandom_range(MAX_GAP, 0));
    end
    hammer_running = 1'b0;
  endtask

  task automatic start_hammer(input int bound);
    hammer_on          = 1'b1;
    hammer_reads       = 0;
    hammer_worst       = 0;
    hammer_slow        = 0;
    hammer_data_errors = 0;
    hammer_bound       = bound;
    fork
      hammer();
    join_none
  endtask

  task automatic stop_hammer(input string tag);
    hammer_on = 1'b0;
    wait (!hammer_running);
    cbr_tb.to_low_phase();
    cbr_tb.note($sformatf(
                "%s: %0d host reads, longest %0d cycles, bound %0d",
                tag,
                hammer_reads,
                hammer_worst,
                hammer_bound
                ));
    cbr_tb.check(hammer_reads > 20, {tag, ": host loop ran"});
    cbr_tb.check_eq(hammer_data_errors, 0, {tag, ": host data and response"});
    cbr_tb.check_eq(hammer_slow, 0, {tag, ": host reads within the wait bound"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic            [DATA_W-1:0] data;
    logic            [      31:0] status;
    longint unsigned              start_cycle;
    int                           pulses;
    int                           elapsed;
    int                           read_cost;
    int                           latency_bound;
    int                           done_bound;
    int                           verify_reads;

    cbr_tb.begin_test("pe_starve");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.u_flash.set_steps(PROG_STEP, 0.0, ERASE_STEP, 0.0);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    cbr_tb.preload_sector_random(BANK, ERASE_SECTOR, 32'h5151);
    cbr_tb.preload_sector_random(BANK, READ_SECTOR, 32'h5252);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    // Program under the host loop. Each engine read can lose PL + 1 host
    // reads before it is served, and each pulse can wait for one host read.
    pulses = predict_program(PROG_SECTOR, 9, data);
    latency_bound = program_wait() + R + 3;
    read_cost = (PL + 2) * (latency_bound + MAX_GAP + 1) + E + R + 4;
    done_bound = HV_RAMP_CYCLES + (pulses + 2) * read_cost + pulses * (P + latency_bound + 2) + 200;
    cbr_tb.note($sformatf("program expects %0d pulses, done within %0d cycles", pulses, done_bound
                ));
    reg_write(PE_ADDR_OFFSET, (32'(PROG_SECTOR) << PE_ADDR_SECT_LSB) | 32'd9, "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      reg_write(PE_DATA_OFFSET + 12'(4 * word), data[32*word+:32], "PE_DATA");
    end
    start_hammer(latency_bound);
    cbr_tb.wait_cycles(30);
    start_cycle = cbr_tb.cycle;
    reg_write(PE_CTRL_OFFSET, PE_CTRL_START_MASK, "program start");
    wait_pe_done(start_cycle, 4 * done_bound, status, elapsed, "program");
    stop_hammer("program");
    cbr_tb.measure("pe_starve_program_cycles", elapsed);
    cbr_tb.check_eq(status_code(status), PE_OK, "program status");
    cbr_tb.check_eq(pulse_field(status), pulses, "program PULSES");
    cbr_tb.check(elapsed <= done_bound + 16, $sformatf(
                 "program done within %0d cycles (seen %0d)", done_bound, elapsed));
    cbr_tb.check(cbr_tb.ref_model.program_verified(BANK, PROG_SECTOR, 9, data),
                 "programmed cells verify");

    // Erase under the host loop. The verify reads every line once and at
    // most four more per pulse, and each pulse can be cut at every RESUME_MIN.
    pulses = predict_erase(ERASE_SECTOR);
    latency_bound = erase_wait() + R + 3;
    read_cost = (PL + 2) * (latency_bound + MAX_GAP + 1) + E + R + 4;
    verify_reads = LINES + 4 * pulses;
    done_bound    = HV_RAMP_CYCLES + verify_reads * read_cost
                  + pulses * (int'(ERASE_PULSE_RESET)
                              + (int'(ERASE_PULSE_RESET) / M + 1) * (S + 3 + 2 * (latency_bound + MAX_GAP + 1)))
                  + 200;
    cbr_tb.note($sformatf("erase expects %0d pulses, done within %0d cycles", pulses, done_bound));
    cbr_tb.wait_bank_idle(BANK);
    reg_write(PE_ADDR_OFFSET, 32'(ERASE_SECTOR) << PE_ADDR_SECT_LSB, "PE_ADDR");
    start_hammer(latency_bound);
    cbr_tb.wait_cycles(30);
    start_cycle = cbr_tb.cycle;
    reg_write(PE_CTRL_OFFSET, PE_CTRL_START_MASK | PE_CTRL_OP_MASK, "erase start");
    wait_pe_done(start_cycle, 4 * done_bound, status, elapsed, "erase");
    stop_hammer("erase");
    cbr_tb.measure("pe_starve_erase_cycles", elapsed);
    cbr_tb.check_eq(status_code(status), PE_OK, "erase status");
    cbr_tb.check_eq(pulse_field(status), pulses, "erase PULSES");
    cbr_tb.check(elapsed <= done_bound + 16, $sformatf(
                 "erase done within %0d cycles (seen %0d)", done_bound, elapsed));
    cbr_tb.check(cbr_tb.ref_model.erase_verified(BANK, ERASE_SECTOR), "erased cells verify");

    cbr_tb.finish();
  end

endmodule
