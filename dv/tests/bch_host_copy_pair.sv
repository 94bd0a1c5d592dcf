// =============================================================================
// bch_host_copy_pair.sv : host pair misses against copy and read-back pairs
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"

  localparam int BANK = 0;
  localparam int COPY_SECTOR = 40;
  localparam int REFRESH_SECTOR = 41;
  localparam int READ_SECTOR = 61;
  localparam int WRITTEN_PAIRS = 24;
  localparam int VOTES = 1;
  localparam int HISTORY = 4096;
  localparam int PAIR_TIMEOUT = 200_000;
  localparam int REPAIR_TIMEOUT = 4_000_000;

  // ---------------------------------------------------------------------------
  // Pairs at the pins
  // ---------------------------------------------------------------------------
  // Every strobe of a main or spare sector at the nominal code other than
  // the read sector belongs to a pair of the repair engine, either a copy
  // source or a read-back. Host pairs are strobes of the read sector. Every
  // other strobe is a single line. No strobe may fall inside a pair of
  // another owner. The state of the bank in each cycle is kept for the wait
  // bound of the miss whose address phase falls in it.
  typedef struct {
    longint cycle;
    bit     in_pair;
    bit     read_open;
    bit     nominal;
    bit     pulse_program;
    bit     erase;
  } bank_state_t;

  bank_state_t history           [HISTORY];
  int          read_wait;
  int          client_position;
  int          client_base;
  int          client_sector;
  longint      client_start;
  longint      pair_end;
  longint      single_end;
  int          host_position;
  int          host_base;
  int          pair_faults;
  int          client_pairs;
  int          host_pairs;
  int          main_erase_pulses;
  string       strobe_log        [      $];
  event        pair_start;
  int          pair_start_sector;
  logic        strobe_before;
  logic        erase_before;

  function automatic void note_fault(input string message);
    pair_faults++;
    if (pair_faults <= 20) cbr_tb.note({"pair fault: ", message});
  endfunction

  always @(posedge cbr_tb.clk) begin
    bank_state_t state;
    int          psect;
    int          line;
    int          code;
    int          nominal;
    longint      now;
    now     = longint'(cbr_tb.cycle);
    nominal = cbr_tb.ref_model.nominal_code(BANK);
    if (cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[BANK] === 1'b1 && strobe_before !== 1'b1) begin
      psect = int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]);
      line  = int'(cbr_tb.fm_addr[BANK][LINE_W-1:0]);
      code  = int'(cbr_tb.fm_ref_code[BANK]);
      strobe_log.push_back($sformatf("%0d:%0d/%0d@%0d", now, psect, line, code));
      if (strobe_log.size() > 32) void'(strobe_log.pop_front());
      if (psect == READ_SECTOR) begin
        if (client_position != 0)
          note_fault($sformatf("host line %0d inside a pair of sector %0d", line, client_sector));
        if (host_position == 0) begin
          host_base = line;
          if (line % 2 != 0) note_fault($sformatf("host pair starts on odd line %0d", line));
          host_position = 1;
        end else begin
          if (line != host_base + 1) note_fault($sformatf("host second line %0d", line));
          host_position = 0;
          host_pairs++;
        end
        single_end = now + read_wait - 1;
      end else if (psect < int'(PSECT_INFO_BASE) && code == nominal) begin
        if (host_position != 0)
          note_fault($sformatf("sector %0d line %0d inside a host pair", psect, line));
        if (client_position == 0) begin
          client_base   = line;
          client_sector = psect;
          client_start  = now;
          if (line % 2 != 0)
            note_fault($sformatf("pair of sector %0d starts on odd line %0d", psect, line));
          pair_start_sector = psect;
          ->pair_start;
        end
        if (psect != client_sector
            || line != client_base + (client_position >= VOTES ? 1 : 0)) begin
          note_fault($sformatf(
                     "strobe %0d of a pair at %0d/%0d, pair of %0d/%0d",
                     client_position,
                     psect,
                     line,
                     client_sector,
                     client_base
                     ));
        end
        client_position = (client_position + 1) % (2 * VOTES);
        if (client_position == 0) begin
          pair_end = now + read_wait - 1;
          client_pairs++;
        end
      end else begin
        if (client_position != 0 || host_position != 0) begin
          note_fault($sformatf(
                     "single strobe of %0d/%0d at code %0d inside a pair", psect, line, code));
        end
        single_end = now + read_wait - 1;
      end
    end
    if (cbr_tb.fm_erase_en[BANK] === 1'b1 && erase_before !== 1'b1
        && int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]) == REFRESH_SECTOR) begin
      main_erase_pulses++;
    end

    state.cycle = now;
    state.in_pair = client_position != 0 || now <= pair_end;
    state.read_open = now <= single_end;
    state.nominal = cbr_tb.fm_ref_code[BANK] === 8'(nominal) && !cbr_tb.u_flash.settling[BANK];
    state.pulse_program = cbr_tb.fm_prog_en[BANK] === 1'b1;
    state.erase = cbr_tb.fm_erase_en[BANK] === 1'b1;
    history[now%HISTORY] = state;
    strobe_before = cbr_tb.fm_rd_strobe[BANK];
    erase_before = cbr_tb.fm_erase_en[BANK];
  end

  // ---------------------------------------------------------------------------
  // Wait bound of a miss
  // ---------------------------------------------------------------------------
  // The extra wait allowed before the first strobe of a host pair follows
  // the state of the bank in the address phase, from the rows of sections
  // 4.2 and 17.4 of the interface specification. The nominal code does not
  // change in this test, so W2 is 0.
  int settle_span;
  int strobe_spacing;
  int prog_pulse;
  int suspend_cycles;
  int resume_min;

  task automatic read_settings();
    logic [31:0] value;
    int          settle_cycles;
    reg_read(cbr_regs_pkg::CFG_RD_WAIT_OFFSET, value, "RD_WAIT");
    read_wait = int'(value & cbr_regs_pkg::CFG_RD_WAIT_VALUE_MASK);
    if (read_wait == 0) read_wait = 1;
    strobe_spacing = read_wait < 2 ? 2 : read_wait;
    reg_read(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, value, "SETTLE_MIN");
    settle_span   = int'(value & cbr_regs_pkg::CFG_SETTLE_MIN_VALUE_MASK) + 1;
    settle_cycles = int'($ceil(cbr_tb.u_flash.settle_time / (cbr_tb.CLK_HIGH + cbr_tb.CLK_LOW)));
    if (settle_span < 7) settle_span = 7;
    if (settle_span < settle_cycles + 3) settle_span = settle_cycles + 3;
    reg_read(cbr_regs_pkg::CFG_PROG_PULSE_OFFSET, value, "PROG_PULSE");
    prog_pulse = int'(value & cbr_regs_pkg::CFG_PROG_PULSE_VALUE_MASK);
    reg_read(cbr_regs_pkg::CFG_SUSPEND_CYCLES_OFFSET, value, "SUSPEND_CYCLES");
    suspend_cycles = int'(value & cbr_regs_pkg::CFG_SUSPEND_CYCLES_VALUE_MASK);
    reg_read(cbr_regs_pkg::CFG_RESUME_MIN_OFFSET, value, "RESUME_MIN");
    resume_min = int'(value & cbr_regs_pkg::CFG_RESUME_MIN_VALUE_MASK);
  endtask

  function automatic int max_of(input int first, input int second);
    return first > second ? first : second;
  endfunction

  function automatic int wait_bound(input bank_state_t state, output string kind);
    int bound;
    bound = 0;
    kind  = "idle";
    if (state.in_pair) begin
      bound = 2 * VOTES * strobe_spacing + 1 + (state.nominal ? 0 : settle_span + 1);
      kind  = "pair in flight";
    end else if (!state.nominal) begin
      bound = state.read_open ? read_wait + 2 + settle_span : settle_span + 2;
      kind  = "reference not nominal";
    end else if (state.read_open) begin
      bound = read_wait + 1;
      kind  = "read in flight";
    end
    if (state.pulse_program) begin
      bound = max_of(bound, max_of(prog_pulse, settle_span) + 1);
      kind  = {kind, ", program pulse"};
    end
    if (state.erase) begin
      bound = max_of(bound, max_of(resume_min + suspend_cycles + 2, settle_span + 1));
      kind  = {kind, ", erase pulse"};
    end
    return bound;
  endfunction

  // ---------------------------------------------------------------------------
  // Sweep
  // ---------------------------------------------------------------------------
  // One host miss of the read sector for each address-phase offset from the
  // first strobe of a pair of the target sector, 1 to 2V(R + 1) + 1 cycles,
  // on successive pairs.
  int read_line;
  int longest_in_pair;
  int misses_in_pair;

  task automatic sweep(input int target, input string name, output int offsets_done);
    bank_state_t state;
    bank_state_t next_state;
    string       tag;
    string       kind;
    string       next_kind;
    longint      address_phase;
    int          cycles;
    int          bound;
    int          last_offset;
    bit          started;
    last_offset  = 2 * VOTES * (read_wait + 1);
    offsets_done = 0;
    for (int offset = 1; offset <= last_offset + 1; offset++) begin
      started = 1'b0;
      fork
        begin
          do @(pair_start); while (pair_start_sector != target);
          started = 1'b1;
        end
        cbr_tb.wait_cycles(PAIR_TIMEOUT);
      join_any
      disable fork;
      if (!started) begin
        cbr_tb.check(1'b0, $sformatf(
                     "%s: pair of sector %0d for offset %0d within %0d cycles",
                     name,
                     target,
                     offset,
                     PAIR_TIMEOUT
                     ));
        return;
      end

      // the first strobe was high in the cycle that ended at this edge
      cbr_tb.to_low_phase();
      if (offset > 1) cbr_tb.wait_cycles(offset - 1);
      address_phase = longint'(cbr_tb.cycle);
      tag = $sformatf(
          "%s, host miss %0d cycles after the pair start, line %0d",
          name,
          address_phase - client_start,
          read_line
      );
      cbr_tb.host_read_check(host_addr(BANK, READ_SECTOR, read_line, offset % 4), tag, 1'b0, 3'd2,
                             cycles);
      // A client request pending in the address phase may issue in it, and
      // shows at the pins in the next cycle (section 4.2).
      state = history[address_phase%HISTORY];
      cbr_tb.check_eq(state.cycle, address_phase, {tag, ": state of the address phase kept"});
      next_state = history[(address_phase+1)%HISTORY];
      cbr_tb.check_eq(next_state.cycle, address_phase + 1, {tag, ": state after the address phase kept"});
      bound = wait_bound(state, kind);
      if (wait_bound(next_state, next_kind) > bound) begin
        bound = wait_bound(next_state, next_kind);
        kind  = {next_kind, " from the address phase"};
      end
      bound = cbr_tb.ref_model.miss_latency(BANK) + bound;
      cbr_tb.check(cycles <= bound, $sformatf(
                   "%s: data phase %0d cycles, bound %0d (%s)", tag, cycles, bound, kind));
      if (cycles > bound) begin
        string strobes;
        strobes = "";
        foreach (strobe_log[index]) strobes = {strobes, " ", strobe_log[index]};
        cbr_tb.note($sformatf(
                    "address phase in cycle %0d, pair start %0d, strobes%s",
                    address_phase,
                    client_start,
                    strobes
                    ));
      end
      cbr_tb.check(cycles >= cbr_tb.ref_model.miss_latency(BANK), $sformatf(
                   "%s: data phase %0d cycles is a miss", tag, cycles));
      if (state.in_pair) begin
        misses_in_pair++;
        if (cycles > longest_in_pair) longest_in_pair = cycles;
      end
      read_line = (read_line + 3) % LINES;
      offsets_done++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic                          [ 9:0] entries        [SPARES];
    logic                          [ 9:0] expected       [SPARES];
    bch_data_t                            copy_data      [int];
    bch_data_t                            refresh_data   [int];
    bch_repair_seen_t                     repair;
    cbr_ref_pkg::refresh_predict_t        refresh;
    repair_status_e                       predicted;
    logic                          [31:0] status;
    int                                   spare;
    int                                   offsets;
    int                                   erases_before;
    bit                                   record_written;

    cbr_tb.begin_test("bch_host_copy_pair");
    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 12.0);
    bch_empty_table(entries);
    cbr_tb.bch_preload_mode(BANK, 1'b1, entries);
    bch_preload_pairs(BANK, COPY_SECTOR, 0, WRITTEN_PAIRS, 32'hC0C1, copy_data);
    bch_preload_pairs(BANK, REFRESH_SECTOR, 0, WRITTEN_PAIRS, 32'hC0C2, refresh_data);
    bch_flip_cells(BANK, COPY_SECTOR, 3, '{7, CODE_W + 40});
    bch_flip_cells(BANK, REFRESH_SECTOR, 5, '{CODE_W + 2, CODE_W + 131});
    cbr_tb.bch_preload_sector_random(BANK, READ_SECTOR, 32'h0B03);
    for (int pair = 0; pair < LINES / 2; pair += 2) begin
      void'(cbr_tb.bch_inject(BANK, READ_SECTOR, pair, 1 + (pair / 2) % 2, 2'b11, 2'b11));
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BANK, 1'b1, "bch_host_copy_pair");
    cbr_tb.wait_banks_idle();
    read_settings();
    cbr_tb.refresh_setup(0, 1'b0);
    read_line = 0;

    // COPY: misses against the source pairs
    predicted = cbr_tb.ref_model.repair_predict(BANK, COPY_SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_OK, "model: copy succeeds");
    bch_repair_start(BANK, COPY_SECTOR, REPAIR_COPY, 0, '0, 1'b0, "copy");
    sweep(COPY_SECTOR, "copy source", offsets);
    cbr_tb.check_eq(offsets, 2 * VOTES * (read_wait + 1) + 1, "copy source offsets swept");
    bch_repair_wait(REPAIR_TIMEOUT, repair, "copy");
    cbr_tb.check_eq(repair.status, int'(REPAIR_OK), "copy status");
    cbr_tb.check_eq(repair.spare, spare, "copy spare");
    bch_model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, COPY_SECTOR), int'(PSECT_SPARE_BASE) + spare,
                    "copy mapped");

    // Refresh of a main sector: misses against the read-back pairs of the
    // spare, all before the main sector is erased for the copy back
    refresh =
        cbr_tb.ref_model.refresh_predict(BANK, REFRESH_SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(refresh.status, cbr_ref_pkg::REFRESH_OK, "model: refresh succeeds");
    erases_before = main_erase_pulses;
    cbr_tb.refresh_start(BANK, REFRESH_SECTOR);
    sweep(int'(PSECT_SPARE_BASE) + refresh.spare, "refresh read-back", offsets);
    cbr_tb.check_eq(offsets, 2 * VOTES * (read_wait + 1) + 1, "read-back offsets swept");
    cbr_tb.check_eq(main_erase_pulses, erases_before,
                    "every read-back miss before the erase of the main sector");
    cbr_tb.refresh_wait(status, "refresh", REPAIR_TIMEOUT);
    cbr_tb.refresh_check_status(refresh, "refresh");
    cbr_tb.refresh_model_commit(BANK, refresh);
    cbr_tb.refresh_check_table(BANK, refresh.final_table, "refresh");

    // data of both sectors after the copies
    bch_host_sector(BANK, COPY_SECTOR, copy_data, "after the copy");
    bch_host_sector(BANK, REFRESH_SECTOR, refresh_data, "after the refresh");

    cbr_tb.check_eq(pair_faults, 0, "no pair broken");
    cbr_tb.check(client_pairs > 0 && host_pairs > 0, $sformatf(
                 "engine pairs %0d and host pairs %0d seen", client_pairs, host_pairs));
    cbr_tb.check(misses_in_pair > 0, $sformatf("%0d misses met a pair in flight", misses_in_pair));
    cbr_tb.check_ecc_log("bch_host_copy_pair", 1'b1);
    cbr_tb.measure("bch_host_copy_pair_longest_data_phase_in_pair", longest_in_pair);
    cbr_tb.finish();
  end

endmodule
