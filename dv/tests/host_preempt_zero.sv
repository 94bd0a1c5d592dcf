// =============================================================================
// host_preempt_zero.sv : host misses behind a scan at low preemption limits
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_scan_pkg::*;

  localparam int SECDED_BANK = 0;
  localparam int BCH_BANK = 1;
  localparam int SCAN_SECTOR = 70;
  localparam int READ_SECTOR = 5;
  localparam int READ_WAIT = 3;
  localparam realtime ACCESS_TIME = 6ns;
  localparam int SETTLE_CYCLES = 12;
  localparam int FIRST_MISS_MIN = 200;
  localparam int FIRST_MISS_SPAN = 200;
  localparam int SPREAD_MISSES = 8;
  localparam int HAMMER_READS = 24;
  localparam int STROBE_TIMEOUT = 2_000;
  localparam int SCAN_TIMEOUT = 400_000;

  // ---------------------------------------------------------------------------
  // Settings and wait bound
  // ---------------------------------------------------------------------------
  int read_wait;
  int settle_span;

  function automatic int max_of(input int first, input int second);
    return first > second ? first : second;
  endfunction

  // Largest extra wait W of a host miss behind a scan with the given votes:
  // the rows of section 4.2 that a scan can cause and, on a BCH bank, the
  // pair rows of section 17.4 for W1.
  function automatic int wait_bound(input bit bch, input int votes);
    int r;
    int e;
    int spacing;
    int bound;
    r     = read_wait;
    e     = settle_span;
    bound = r + 1;
    bound = max_of(bound, r + 2 + e);
    bound = max_of(bound, e + 2);
    bound = max_of(bound, r + 3 + e);
    bound = max_of(bound, e + 3);
    bound = max_of(bound, 2 * e + votes * (r + 1) + r + 3);
    if (bch) begin
      spacing = r < 2 ? 2 : r;
      bound   = max_of(bound, 2 * votes * spacing + 1);
      bound   = max_of(bound, 2 * votes * spacing + e + 2);
      bound   = max_of(bound, 2 * votes * spacing + e + 3);
      bound   = max_of(bound, 2 * e + 2 * votes * spacing + r + 4);
    end
    return bound;
  endfunction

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

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  // E from SETTLE_MIN and the settle of the macro model, section 4.2
  task automatic read_settings();
    logic [31:0] value;
    reg_read(CFG_RD_WAIT_OFFSET, value, "CFG_RD_WAIT");
    read_wait = field(value, CFG_RD_WAIT_VALUE_MASK, CFG_RD_WAIT_VALUE_LSB);
    if (read_wait == 0) read_wait = 1;
    reg_read(CFG_SETTLE_MIN_OFFSET, value, "CFG_SETTLE_MIN");
    settle_span = field(value, CFG_SETTLE_MIN_VALUE_MASK, CFG_SETTLE_MIN_VALUE_LSB) + 1;
    settle_span = max_of(settle_span, 7);
    settle_span = max_of(settle_span, SETTLE_CYCLES + 3);
  endtask

  // ---------------------------------------------------------------------------
  // Scan and host strobes at the macro pins
  // ---------------------------------------------------------------------------
  // Host reads served between two reads of one search pass are counted by
  // the host strobes between two scan strobes at the same code away from
  // nominal. A host pair counts once, at its strobe of line 2k.
  int   watch_bank = -1;
  bit   watch_bch;
  int   limit;
  int   scan_code_last;
  int   hosts_between;
  int   hosts_worst;
  int   gaps_seen;
  int   gap_faults;
  int   golden_strobes;
  int   search_strobes;
  event golden_strobe;
  event search_strobe;

  always @(posedge cbr_tb.clk) begin
    int psect;
    int line;
    int code;
    if (watch_bank >= 0 && cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[watch_bank] === 1'b1) begin
      psect = int'(cbr_tb.fm_addr[watch_bank][MADDR_W-1-:PSECT_W]);
      line  = int'(cbr_tb.fm_addr[watch_bank][LINE_W-1:0]);
      code  = int'(cbr_tb.fm_ref_code[watch_bank]);
      if (psect == SCAN_SECTOR) begin
        if (code == cbr_tb.ref_model.nominal_code(watch_bank)) begin
          golden_strobes++;
          ->golden_strobe;
        end else begin
          if (code == scan_code_last) begin
            gaps_seen++;
            if (hosts_between > hosts_worst) hosts_worst = hosts_between;
            if (hosts_between > limit + 1) begin
              gap_faults++;
              if (gap_faults <= 10) begin
                cbr_tb.note($sformatf(
                            "bank %0d: %0d host reads between two scan reads at code %0d, limit %0d",
                            watch_bank, hosts_between, code, limit));
              end
            end
          end
          search_strobes++;
          ->search_strobe;
        end
        scan_code_last = code;
        hosts_between  = 0;
      end else if (psect == READ_SECTOR && (!watch_bch || line % 2 == 0)) begin
        hosts_between++;
      end
    end
  end

  // Returns in the low phase after the next scan strobe of the kind asked
  task automatic wait_scan_strobe(input bit search, output bit seen);
    seen = 1'b0;
    fork
      begin
        if (search) @(search_strobe);
        else @(golden_strobe);
        seen = 1'b1;
      end
      cbr_tb.wait_cycles(STROBE_TIMEOUT);
    join_any
    disable fork;
    cbr_tb.to_low_phase();
  endtask

  // ---------------------------------------------------------------------------
  // Host misses
  // ---------------------------------------------------------------------------
  // Lines step by 3, so no read finds its line in the two line buffers and
  // no two reads of a BCH bank share a pair.
  int line_next [NUM_BANKS];
  int bound;
  int worst_wait;
  int misses;

  task automatic miss(input int bank, input string tag);
    logic [31:0] addr;
    int          cycles;
    int          extra;
    addr = {10'd0, 1'(bank), 8'(READ_SECTOR), 9'(line_next[bank]), 2'(line_next[bank] % 4), 2'b00};
    line_next[bank] = (line_next[bank] + 3) % LINES;
    cbr_tb.host_read_check(addr, tag, 1'b0, 3'd2, cycles);
    extra = cycles - cbr_tb.ref_model.miss_latency(bank);
    cbr_tb.check(extra <= bound, $sformatf(
                 "%s @%h: data phase %0d cycles, extra wait W %0d, bound %0d", tag, addr, cycles,
                 extra, bound));
    if (extra > worst_wait) worst_wait = extra;
    misses++;
  endtask

  // ---------------------------------------------------------------------------
  // Scan results against the reference
  // ---------------------------------------------------------------------------
  task automatic check_scan(input int bank, input string tag);
    cbr_scan_ref     expected;
    scan_log_entry_t entry;
    logic     [31:0] value;
    logic     [31:0] code_word;
    logic     [31:0] erase_word;
    int              psect;
    int              count;
    psect          = cbr_tb.ref_model.phys_sector(bank, SCAN_SECTOR);
    expected       = new(cbr_tb.ref_model);
    expected.pairs = cbr_tb.ref_model.bch_mode[bank];
    expected.predict(bank, psect, cbr_tb.ref_model.nominal_code(bank));
    if (cbr_tb.verbose) cbr_tb.note({tag, ": reference ", expected.summary()});

    reg_read(BIST_STATUS_OFFSET, value, {tag, " BIST_STATUS"});
    cbr_tb.check_eq(value[BIST_STATUS_DONE_LSB], 1'b1, {tag, " scan done"});
    cbr_tb.check_eq(value[BIST_STATUS_BUSY_LSB], 1'b0, {tag, " scan not busy"});
    cbr_tb.check_eq(field(value, BIST_STATUS_STATUS_MASK, BIST_STATUS_STATUS_LSB), SCAN_OK, {
                    tag, " scan status"});
    cbr_tb.check_eq(field(value, BIST_STATUS_PSECT_MASK, BIST_STATUS_PSECT_LSB), psect, {
                    tag, " scanned physical sector"});
    cbr_tb.check_eq(value[BIST_STATUS_WEAK_LSB], expected.weak_sector, {tag, " weak"});
    count = field(value, BIST_STATUS_LOG_COUNT_MASK, BIST_STATUS_LOG_COUNT_LSB);
    cbr_tb.check_eq(count, expected.log_count(), {tag, " log count"});

    reg_read(BIST_NOMINAL_FP_OFFSET, value, {tag, " BIST_NOMINAL_FP"});
    cbr_tb.check_eq(field(value, BIST_NOMINAL_FP_COUNT_MASK, BIST_NOMINAL_FP_COUNT_LSB),
                    expected.fail_program[expected.nominal], {tag, " F_P at nominal"});
    reg_read(BIST_NOMINAL_FE_OFFSET, value, {tag, " BIST_NOMINAL_FE"});
    cbr_tb.check_eq(field(value, BIST_NOMINAL_FE_COUNT_MASK, BIST_NOMINAL_FE_COUNT_LSB),
                    expected.fail_erase[expected.nominal], {tag, " F_E at nominal"});

    for (int index = 0; index < SCAN_EDGES; index++) begin
      string name;
      name = $sformatf("%s edge %s", tag, edge_name(index));
      reg_read(BIST_EDGE_OFFSET + 12'(BIST_EDGE_STEP * index), value, name);
      cbr_tb.check_eq(value[BIST_EDGE_FOUND_LSB], expected.edges[index].found, {name, " found"});
      cbr_tb.check_eq(value[BIST_EDGE_AT_NOMINAL_LSB], expected.edges[index].at_nominal, {
                      name, " at nominal"});
      if (!expected.edges[index].found) continue;
      cbr_tb.check_eq(field(value, BIST_EDGE_POSITION_MASK, BIST_EDGE_POSITION_LSB),
                      expected.edges[index].position, {name, " position"});
      cbr_tb.check_eq(MARGIN_W'(field(value, BIST_EDGE_MARGIN_MASK, BIST_EDGE_MARGIN_LSB)),
                      MARGIN_W'(expected.edges[index].margin), {name, " margin"});
    end

    for (int index = 0; index < count && index < expected.log_count(); index++) begin
      entry = expected.log_entry(index);
      reg_read(BIST_LOG_P_OFFSET + 12'(BIST_LOG_P_STEP * index), code_word, {tag, " BIST_LOG_P"});
      reg_read(BIST_LOG_E_OFFSET + 12'(BIST_LOG_E_STEP * index), erase_word, {tag, " BIST_LOG_E"});
      cbr_tb.check_eq(field(code_word, BIST_LOG_P_CODE_MASK, BIST_LOG_P_CODE_LSB), entry.code,
                      $sformatf("%s log %0d code", tag, index));
      cbr_tb.check_eq(field(code_word, BIST_LOG_P_FAIL_MASK, BIST_LOG_P_FAIL_LSB),
                      entry.fail_program, $sformatf("%s log %0d F_P", tag, index));
      cbr_tb.check_eq(field(erase_word, BIST_LOG_E_FAIL_MASK, BIST_LOG_E_FAIL_LSB),
                      entry.fail_erase, $sformatf("%s log %0d F_E", tag, index));
    end
  endtask

  // ---------------------------------------------------------------------------
  // One scan with host misses in its golden pass and in a search pass
  // ---------------------------------------------------------------------------
  // The first miss comes 200 to 400 cycles after the start. The spread
  // misses follow a scan strobe by 0 to V(R + 1) cycles, and the hammer runs
  // back-to-back misses, in which the host strobes between two scan reads
  // are counted.
  task automatic scan_with_misses(input int bank, input int votes, input int limit_value);
    logic     [31:0] value;
    logic     [31:0] vote_field;
    longint unsigned start;
    string           tag;
    bit              seen;
    int              delay;
    int              scan_cycles;

    tag = $sformatf("bank %0d %s, %0d votes, PREEMPT_LIMIT %0d", bank,
                    cbr_tb.ref_model.bch_mode[bank] ? "BCH" : "SECDED", votes, limit_value);
    vote_field = votes == 5 ? BIST_CTRL_VOTES_FIVE : votes == 3 ? BIST_CTRL_VOTES_THREE :
        BIST_CTRL_VOTES_ONE;
    reg_write(CFG_PREEMPT_LIMIT_OFFSET, 32'(limit_value), "CFG_PREEMPT_LIMIT");
    cbr_tb.apb_check(CFG_PREEMPT_LIMIT_OFFSET, 32'(limit_value), {tag, " CFG_PREEMPT_LIMIT"});
    limit      = limit_value;
    bound      = wait_bound(cbr_tb.ref_model.bch_mode[bank], votes);
    worst_wait = 0;
    misses     = 0;
    cbr_tb.note($sformatf("%s: W bound %0d (E %0d, R %0d, V %0d)", tag, bound, settle_span,
                          read_wait, votes));

    cbr_tb.wait_banks_idle();
    watch_bank     = bank;
    watch_bch      = cbr_tb.ref_model.bch_mode[bank];
    scan_code_last = -1;
    hosts_between  = 0;
    hosts_worst    = 0;
    gaps_seen      = 0;
    gap_faults     = 0;
    golden_strobes = 0;
    search_strobes = 0;
    start          = cbr_tb.cycle;
    reg_write(BIST_CTRL_OFFSET, BIST_CTRL_START_MASK | (32'(bank) << BIST_CTRL_BANK_LSB)
              | (32'(SCAN_SECTOR) << BIST_CTRL_SECT_LSB) | (vote_field << BIST_CTRL_VOTES_LSB),
              {tag, " scan start"});

    // golden pass
    cbr_tb.wait_cycles(FIRST_MISS_MIN + int'($urandom_range(FIRST_MISS_SPAN, 0)));
    cbr_tb.check(golden_strobes > 0 && search_strobes == 0, {tag, ": golden pass running"});
    miss(bank, $sformatf("%s, golden pass, %0d cycles after the start", tag,
                         cbr_tb.cycle - start));
    for (int index = 0; index < SPREAD_MISSES && search_strobes == 0; index++) begin
      wait_scan_strobe(1'b0, seen);
      if (!seen || search_strobes != 0) break;
      delay = index % (votes * (read_wait + 1) + 1);
      cbr_tb.wait_cycles(delay);
      miss(bank, $sformatf("%s, golden pass, %0d cycles after a scan strobe", tag, delay));
    end
    for (int index = 0; index < HAMMER_READS && search_strobes == 0; index++) begin
      miss(bank, {tag, ", golden pass, back to back"});
    end

    // search pass
    while (search_strobes == 0 && cbr_tb.cycle - start < SCAN_TIMEOUT) cbr_tb.wait_cycles(16);
    cbr_tb.check(search_strobes > 0, {tag, ": search pass reached"});
    for (int index = 0; index < SPREAD_MISSES; index++) begin
      wait_scan_strobe(1'b1, seen);
      if (!seen) break;
      delay = index % (votes * (read_wait + 1) + 1);
      cbr_tb.wait_cycles(delay);
      miss(bank, $sformatf("%s, search pass, %0d cycles after a scan strobe", tag, delay));
    end
    if (seen) wait_scan_strobe(1'b1, seen);
    for (int index = 0; index < HAMMER_READS && seen; index++) begin
      miss(bank, {tag, ", search pass, back to back"});
    end
    cbr_tb.check(seen, {tag, ": search pass still running for the back-to-back misses"});

    // the scan still ends with the reference results
    cbr_tb.rf_wait_scan(SCAN_TIMEOUT, value, tag);
    scan_cycles = int'(cbr_tb.cycle - start);
    watch_bank  = -1;
    check_scan(bank, tag);
    cbr_tb.check(gaps_seen > 0 && hosts_worst > 0, {
                 tag, ": host reads seen between two reads of a search pass"});
    cbr_tb.check_eq(gap_faults, 0, $sformatf(
                    "%s: at most %0d host reads between two reads of a search pass", tag,
                    limit + 1));
    cbr_tb.note($sformatf(
                "%s: %0d misses, worst extra wait W %0d against bound %0d, at most %0d host reads between two scan reads (limit + 1 = %0d), scan %0d cycles",
                tag, misses, worst_wait, bound, hosts_worst, limit + 1, scan_cycles));
    cbr_tb.measure($sformatf("host_preempt_zero_worst_wait_bank%0d_votes%0d_limit%0d", bank, votes,
                             limit_value), real'(worst_wait));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];

    cbr_tb.begin_test("host_preempt_zero");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    foreach (entries[spare]) entries[spare] = '0;
    cbr_tb.bch_preload_mode(BCH_BANK, 1'b1, entries);
    cbr_tb.preload_sector_random(SECDED_BANK, SCAN_SECTOR, 32'h7A00);
    cbr_tb.preload_sector_random(SECDED_BANK, READ_SECTOR, 32'h7A01);
    cbr_tb.bch_preload_sector_random(BCH_BANK, SCAN_SECTOR, 32'h7A02);
    cbr_tb.bch_preload_sector_random(BCH_BANK, READ_SECTOR, 32'h7A03);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(SECDED_BANK, 1'b0, "host_preempt_zero");
    cbr_tb.bch_require_mode(BCH_BANK, 1'b1, "host_preempt_zero");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.host_sector[bank] = READ_SECTOR;
      line_next[bank] = 3 * bank;
    end

    // RD_WAIT 3 with an access that fits it, and a settle of 12 cycles. The
    // settle time lies a little under 12 cycles, so the rise of the model
    // falls on the same edge whatever the rounding of the time.
    cbr_tb.u_flash.set_access_time(ACCESS_TIME);
    cbr_tb.u_flash.set_settle_time(SETTLE_CYCLES * (cbr_tb.CLK_HIGH + cbr_tb.CLK_LOW) - 0.2ns);
    reg_write(CFG_RD_WAIT_OFFSET, READ_WAIT, "CFG_RD_WAIT");
    cbr_tb.ref_model.rd_wait = READ_WAIT;
    read_settings();

    scan_with_misses(SECDED_BANK, 1, 0);
    scan_with_misses(SECDED_BANK, 3, 0);
    scan_with_misses(SECDED_BANK, 1, 1);
    scan_with_misses(SECDED_BANK, 1, 3);
    scan_with_misses(BCH_BANK, 1, 0);

    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the settled nominal code");
    cbr_tb.check_ecc_log("host_preempt_zero", 1'b1);
    cbr_tb.finish();
  end

endmodule
