// =============================================================================
// bch_latency_steps.svh : shared steps of the BCH latency tests
// =============================================================================

  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BCH_BANK = 0;
  localparam int SECDED_BANK = 1;
  localparam int PLAIN = 20;
  localparam int MAPPED = 21;
  localparam int SPARE = 2;
  localparam int STATE_MAPPED = 1;
  localparam int OUTCOMES = 4;
  localparam int UNCORRECTABLE = 3;

  // A failed length check of a BCH miss prints this name and nothing that
  // depends on the read, so that a run whose only failures are that check
  // can be matched against the known-issues list.
  localparam string BCH_MISS_LENGTH = "BCH miss length (target 4)";

  int unsigned data_state;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Address phases and strobes
  // ---------------------------------------------------------------------------
  // Both are taken on the same edges, so a strobe high in cycle 1 of the
  // data phase lies one cycle after the address phase.
  longint unsigned address_cycle;
  longint unsigned strobe_cycles[NUM_BANKS][$];
  logic            strobe_before[NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.hsel === 1'b1 && cbr_tb.htrans === 2'b10 && cbr_tb.hready === 1'b1) begin
      address_cycle = cbr_tb.cycle;
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.fm_rd_strobe[bank] === 1'b1 && strobe_before[bank] !== 1'b1) begin
        strobe_cycles[bank].push_back(cbr_tb.cycle);
      end
      strobe_before[bank] = cbr_tb.fm_rd_strobe[bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Pairs of each decode outcome
  // ---------------------------------------------------------------------------
  // Pair p of a sector gets outcome p mod 4: 0, 1 or 2 bits corrected or
  // uncorrectable. A pattern of three errors that the reference decodes
  // otherwise is planted again on other cells.
  function automatic void plant_pairs(input int psect, input int pairs);
    cbr_ref_bch_pkg::ref_bch_result_t decoded;
    cbr_bch_pkg::pair_data_t          data;
    int                               outcome;
    bit                               done;
    int                               tries;
    for (int pair = 0; pair < pairs; pair++) begin
      outcome = pair % OUTCOMES;
      data    = cbr_tb.bch_random_data(data_state);
      done    = 1'b0;
      tries   = 0;
      while (!done && tries < 20) begin
        cbr_tb.bch_preload_pair(BCH_BANK, psect, pair, data);
        void'(cbr_tb.bch_inject(BCH_BANK, psect, pair, outcome, 2'b11, 2'b11));
        decoded = cbr_tb.ref_model.pair_decode(BCH_BANK, psect, 2 * pair, int'(NOMINAL_REF_RESET),
                                               int'(NOMINAL_REF_RESET));
        done = outcome == UNCORRECTABLE ? decoded.uncorrectable
             : !decoded.uncorrectable && int'(decoded.corrected) == outcome;
        tries++;
      end
      cbr_tb.check(done, $sformatf("pair %0d of sector %0d planted with outcome %0d", pair, psect,
                                   outcome));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Data phase lengths
  // ---------------------------------------------------------------------------
  function automatic void check_length(input int bank, input int cycles, input int expected,
                                       input bit hit, input string tag);
    string name;
    if (hit) name = "hit length";
    else if (cbr_tb.ref_model.bch_mode[bank]) name = BCH_MISS_LENGTH;
    else name = "SECDED miss length";
    cbr_tb.check_eq(cycles, expected, {tag, " ", name});
  endfunction

  // ---------------------------------------------------------------------------
  // One miss with its strobes, then a hit
  // ---------------------------------------------------------------------------
  int longest_miss[SETTINGS];
  int first_strobe_offset;
  int strobe_spacing;

  task automatic miss_and_hit(input int setting, input int bank, input int lsect, input int line,
                              input string tag);
    int psect;
    int cycles;
    int expected;
    int strobes;
    cbr_tb.wait_bank_idle(bank);
    psect = cbr_tb.ref_model.phys_sector(bank, lsect);
    cbr_tb.u_flash.trace_cycle.delete();
    cbr_tb.u_flash.trace_bank.delete();
    cbr_tb.u_flash.trace_psect.delete();
    cbr_tb.u_flash.trace_line.delete();
    cbr_tb.u_flash.trace_code.delete();
    cbr_tb.u_flash.trace_reads = 1'b1;
    strobe_cycles[bank].delete();

    // the first read against the model's length and a miss of the mode
    expected = cbr_tb.ref_model.miss_latency(bank);
    cbr_tb.host_read_check(line_addr(bank, lsect, line, line % 4), {tag, " miss"}, 1'b0, 3'd2,
                           cycles);
    check_length(bank, cycles, cbr_tb.host_expected.latency, cbr_tb.host_expected.hit,
                 {tag, " first read"});
    check_length(bank, cycles, expected, 1'b0, tag);
    if (cycles > longest_miss[setting]) longest_miss[setting] = cycles;

    // strobes of the miss: the line, or lines 2k and 2k + 1 in order
    strobes = 0;
    foreach (cbr_tb.u_flash.trace_bank[index]) begin
      if (cbr_tb.u_flash.trace_bank[index] != bank) continue;
      cbr_tb.check_eq(cbr_tb.u_flash.trace_psect[index], psect, $sformatf(
                      "%s strobe %0d sector", tag, strobes));
      if (cbr_tb.ref_model.bch_mode[bank]) begin
        cbr_tb.check_eq(cbr_tb.u_flash.trace_line[index], (line & ~1) + strobes, $sformatf(
                        "%s strobe %0d line", tag, strobes));
      end else begin
        cbr_tb.check_eq(cbr_tb.u_flash.trace_line[index], line, $sformatf("%s strobe line", tag));
      end
      strobes++;
    end
    if (strobe_cycles[bank].size() > 0) begin
      first_strobe_offset = int'(strobe_cycles[bank][0] - address_cycle);
      cbr_tb.check_eq(first_strobe_offset, 1, {tag, " first strobe in cycle 1"});
    end
    if (strobe_cycles[bank].size() > 1) begin
      strobe_spacing = int'(strobe_cycles[bank][1] - strobe_cycles[bank][0]);
    end
    cbr_tb.u_flash.trace_reads = 1'b0;
    cbr_tb.check_eq(strobes, cbr_tb.ref_model.bch_mode[bank] ? 2 : 1, {tag, " strobes"});

    // a hit of the line when it was filled, else another miss
    cbr_tb.host_read_check(line_addr(bank, lsect, line, (line + 1) % 4), {tag, " second read"},
                           1'b0, 3'd2, cycles);
    check_length(bank, cycles, cbr_tb.host_expected.latency, cbr_tb.host_expected.hit,
                 {tag, " second read"});
    cbr_tb.check_ecc_log(tag, 1'b1);
  endtask

  // ---------------------------------------------------------------------------
  // Whole run over the RD_WAIT settings of the test
  // ---------------------------------------------------------------------------
  task automatic run_settings(input string name);
    logic [9:0] entries[SPARES];
    logic       slverr;

    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 18.0);
    data_state = 32'h1A7E;
    foreach (entries[spare]) entries[spare] = '0;
    entries[SPARE] = {2'(STATE_MAPPED), 8'(MAPPED)};
    cbr_tb.bch_preload_mode(BCH_BANK, 1'b1, entries);
    cbr_tb.bch_preload_mode(SECDED_BANK, 1'b0, entries);
    plant_pairs(PLAIN, 64);
    plant_pairs(int'(PSECT_SPARE_BASE) + SPARE, 64);
    cbr_tb.preload_sector_random(SECDED_BANK, PLAIN, 32'h1A7F);
    cbr_tb.preload_sector_random(SECDED_BANK, int'(PSECT_SPARE_BASE) + SPARE, 32'h1A80);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BCH_BANK, 1'b1, name);
    cbr_tb.bch_require_mode(SECDED_BANK, 1'b0, name);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BCH_BANK, MAPPED),
                    int'(PSECT_SPARE_BASE) + SPARE, "model remap");

    for (int setting = 0; setting < SETTINGS; setting++) begin
      int pair;
      cbr_tb.u_flash.set_access_time(access_ns[setting] * 1ns);
      cbr_tb.u_apb.write(CFG_RD_WAIT_OFFSET, 32'(read_waits[setting]), 4'hF, slverr);
      cbr_tb.check_eq(slverr, 1'b0, "RD_WAIT write");
      cbr_tb.ref_model.rd_wait = read_waits[setting];
      longest_miss[setting] = 0;

      // each outcome, either line, remapped and not
      for (int step = 0; step < 16; step++) begin
        pair = 16 * setting + step;
        for (int mapped = 0; mapped < 2; mapped++) begin
          miss_and_hit(setting, BCH_BANK, mapped ? MAPPED : PLAIN, 2 * pair + (step / 4) % 2,
                       $sformatf("RD_WAIT %0d BCH %s pair %0d outcome %0d", read_waits[setting],
                                 mapped ? "remapped" : "plain", pair, pair % OUTCOMES));
        end
      end
      cbr_tb.measure($sformatf("bch_miss_cycles_rd_wait_%0d", read_waits[setting]),
                     longest_miss[setting]);
      cbr_tb.measure($sformatf("bch_first_strobe_cycle_rd_wait_%0d", read_waits[setting]),
                     first_strobe_offset);
      cbr_tb.measure($sformatf("bch_strobe_spacing_rd_wait_%0d", read_waits[setting]),
                     strobe_spacing);

      // the SECDED bank beside it
      longest_miss[setting] = 0;
      for (int step = 0; step < 4; step++) begin
        for (int mapped = 0; mapped < 2; mapped++) begin
          miss_and_hit(setting, SECDED_BANK, mapped ? MAPPED : PLAIN, 40 * setting + step,
                       $sformatf("RD_WAIT %0d SECDED %s line %0d", read_waits[setting],
                                 mapped ? "remapped" : "plain", 40 * setting + step));
        end
      end
      cbr_tb.measure($sformatf("secded_miss_cycles_rd_wait_%0d", read_waits[setting]),
                     longest_miss[setting]);
    end
  endtask
