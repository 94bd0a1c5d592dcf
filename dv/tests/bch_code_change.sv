// =============================================================================
// bch_code_change.sv : host pair misses around nominal code changes
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int SECTOR = 14;
  localparam int COOL = 100;
  localparam int WARM = 160;
  localparam int REACH = 4;
  localparam int READ_WAIT = 11;

  // The change edge is scanned from REACH cycles before the address phase to
  // past the end of the data phase of a pair miss (2R + 4 cycles).
  localparam int DATA_PHASE = 2 * READ_WAIT + 4;
  localparam int LEAD = DATA_PHASE + 2;
  localparam int BAND_EDGE = 3;
  localparam int WRITE_EDGE = 2;
  localparam int DELAYS = LEAD + WRITE_EDGE + REACH + 1;
  localparam int FIRST_OFFSET = -(DATA_PHASE + 1);
  localparam int KINDS = 3;
  localparam int NOMINAL_WRITE = 0;
  localparam int TABLE_WRITE = 1;
  localparam int BAND_CHANGE = 2;

  // ---------------------------------------------------------------------------
  // Bus monitors
  // ---------------------------------------------------------------------------
  // The write edge of an APB transfer is the end of its first access cycle.
  // The models take a watched write on that edge, so the strobe check of the
  // bench compares each host strobe with the code in force from then on. A
  // strobe in the cycle after the edge may still use the old code, for a read
  // whose address phase ended on the edge.
  //
  // A band change takes the edge at the end of cycle t + 3 after the sample
  // in cycle t. The bench allows the old code for LATENCY + 1 cycles after the
  // sample, so the window is cut back to the cycle after that edge here.
  bit              watch_valid;
  logic [11:0]     watch_addr;
  int              watch_kind;
  int              watch_bank;
  int              watch_band;
  int              watch_value;
  entry_t          watch_entry;
  longint unsigned write_edge_cycle;
  bit              in_access;
  longint unsigned address_cycle;
  longint unsigned sample_cycle;
  bit              band_window;

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.rst_n === 1'b1 && cbr_tb.psel === 1'b1 && cbr_tb.penable === 1'b1 && !in_access) begin
      if (watch_valid && cbr_tb.pwrite === 1'b1 && cbr_tb.paddr === watch_addr) begin
        write_edge_cycle = cbr_tb.cycle;
        if (watch_kind == NOMINAL_WRITE) begin
          cbr_tb.ref_model.nominal_ref = watch_value;
          cbr_tb.trim_model.write_codes(watch_value, cbr_tb.trim_model.pv_offset,
                                        cbr_tb.trim_model.ev_offset);
        end else begin
          cbr_tb.trim_model.write_entry(watch_bank, watch_band, watch_entry);
        end
        cbr_tb.trim_sync(1);
        watch_valid = 1'b0;
      end
    end
    in_access = cbr_tb.psel === 1'b1 && cbr_tb.penable === 1'b1 && cbr_tb.pready !== 1'b1;
    if (cbr_tb.hsel === 1'b1 && cbr_tb.htrans === 2'b10 && cbr_tb.hready === 1'b1) begin
      address_cycle = cbr_tb.cycle;
    end
    if (band_window && cbr_tb.cycle == sample_cycle + 1) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (cbr_tb.nominal_event[bank] == longint'(sample_cycle)) begin
          cbr_tb.nominal_window[bank] = BAND_EDGE + 1;
        end
      end
    end
    if (cbr_tb.temp_valid === 1'b1) sample_cycle = cbr_tb.cycle;
  end

  // Offsets of the address phases seen, per kind and bank
  bit covered[KINDS][NUM_BANKS][FIRST_OFFSET:REACH];
  int line_next[NUM_BANKS];

  // ---------------------------------------------------------------------------
  // Wait bounds of a miss
  // ---------------------------------------------------------------------------
  int read_wait;
  int settle_span;
  int longest_wait;
  int waits_checked;

  // The settle span E is taken from SETTLE_MIN and the settle time of the
  // macro model, and RD_WAIT of 0 counts as 1.
  task automatic read_wait_settings();
    logic [31:0] value;
    int          settle_cycles;
    cbr_tb.trim_read(cbr_regs_pkg::CFG_RD_WAIT_OFFSET, value, "RD_WAIT");
    read_wait = int'(value & cbr_regs_pkg::CFG_RD_WAIT_VALUE_MASK);
    if (read_wait == 0) read_wait = 1;
    cbr_tb.trim_read(cbr_regs_pkg::CFG_SETTLE_MIN_OFFSET, value, "SETTLE_MIN");
    settle_span   = int'(value & cbr_regs_pkg::CFG_SETTLE_MIN_VALUE_MASK) + 1;
    settle_cycles = int'($ceil(cbr_tb.u_flash.settle_time / (cbr_tb.CLK_HIGH + cbr_tb.CLK_LOW)));
    if (settle_span < 7) settle_span = 7;
    if (settle_span < settle_cycles + 3) settle_span = settle_cycles + 3;
    if (cbr_tb.verbose) begin
      cbr_tb.note($sformatf("RD_WAIT %0d, settle span %0d cycles", read_wait, settle_span));
    end
  endtask

  // Each change starts with the bank idle and no other read. An address
  // phase up to the change edge strobes line 2k at once, and its second
  // strobe may wait for the settle at the new code (W2). The one in the cycle
  // after the edge meets the change-pending flag, and a later one meets a
  // reference that is not nominal (W1), with no second wait.
  function automatic int wait_bound(input int offset);
    if (offset == 1) return settle_span + 3;
    return settle_span + 2;
  endfunction

  function automatic void check_wait(input int offset, input int cycles, input string tag);
    int extra;
    extra = cycles - cbr_tb.ref_model.miss_latency(0);
    cbr_tb.check(extra >= 0, $sformatf("%s: data phase of %0d cycles, at least 2R + 4 expected", tag,
                                       cycles));
    cbr_tb.check(extra <= wait_bound(offset), $sformatf(
                 "%s: data phase of %0d cycles at offset %0d, extra wait %0d, bound %0d", tag,
                 cycles, offset, extra, wait_bound(offset)));
    if (extra > longest_wait) longest_wait = extra;
    waits_checked++;
  endfunction

  function automatic logic [31:0] miss_addr(input int bank);
    logic [31:0] addr;
    addr = {10'd0, 1'(bank), 8'(SECTOR), 9'(line_next[bank]), 4'd0};
    line_next[bank] = (line_next[bank] + 1) % LINES;
    return addr;
  endfunction

  // ---------------------------------------------------------------------------
  // One change with a host miss around its edge
  // ---------------------------------------------------------------------------
  // The change starts LEAD cycles in and the miss delay cycles in. A write
  // has its edge two cycles after its start and a sample its band edge five
  // cycles after, so the band change reads BAND_EDGE cycles later to meet
  // the same offsets.
  task automatic change_under_miss(input int kind, input int bank, input int delay,
                                   input int trial);
    logic            [31:0] data;
    logic                   slverr;
    longint unsigned        start;
    longint unsigned        change_cycle;
    longint unsigned        last_change;
    int                     band;
    int                     nominal_before;
    int                     offset;
    int                     cycles;
    string                  tag;
    tag = $sformatf("kind %0d bank %0d delay %0d", kind, bank, delay);
    cbr_tb.wait_trim_idle(0, 5000);
    cbr_tb.wait_trim_idle(1, 5000);

    // Dwell over, so the sample changes the band itself
    if (kind == BAND_CHANGE) begin
      last_change = cbr_tb.band_change_cycle[0] > cbr_tb.band_change_cycle[1] ?
          cbr_tb.band_change_cycle[0] : cbr_tb.band_change_cycle[1];
      while (cbr_tb.cycle <= last_change + cbr_tb.trim_model.dwell + LATENCY) begin
        cbr_tb.wait_cycles(1);
      end
    end

    band = cbr_tb.trim_model.band[bank];
    nominal_before = cbr_tb.ref_model.nominal_code(bank);
    cbr_tb.check(cbr_tb.trim_model.applied(bank), {tag, ": trims applied"});
    watch_kind = kind;
    watch_bank = bank;
    watch_band = band;
    case (kind)
      NOMINAL_WRITE: begin
        watch_addr  = CFG_NOMINAL_REF_OFFSET;
        watch_value = trial % 2 == 0 ? 125 : 131;
        data        = 32'(watch_value);
      end
      TABLE_WRITE: begin
        watch_entry      = cbr_tb.trim_model.tables[bank][band];
        watch_entry.read = trial % 2 == 0 ? 3 : -2;
        watch_addr       = cbr_regs_pkg::TRIM_TABLE_OFFSET + cbr_ref_trim_pkg::TRIM_TABLE_STRIDE * 12'(bank) + 12'(4 * band);
        data = {3'd0, 5'(watch_entry.ev), 3'd0, 5'(watch_entry.pv), 3'd0, 5'(watch_entry.read),
                8'(watch_entry.bound)};
      end
      default: ;
    endcase
    watch_valid = kind != BAND_CHANGE;
    band_window = kind == BAND_CHANGE;
    start       = cbr_tb.cycle;
    fork
      begin
        cbr_tb.wait_cycles(LEAD);
        if (kind == BAND_CHANGE) begin
          cbr_tb.sensor_sample(trial % 2 == 0 ? WARM : COOL);
        end else begin
          cbr_tb.u_apb.write(watch_addr, data, 4'hF, slverr);
          cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
        end
      end
      begin
        cbr_tb.wait_cycles(kind == BAND_CHANGE ? delay + BAND_EDGE : delay);
        cbr_tb.host_read_check(miss_addr(bank), tag, 1'b0, 3'd2, cycles);
      end
    join
    cbr_tb.check(!watch_valid, {tag, ": write edge seen on the bus"});
    watch_valid = 1'b0;

    // Address phase against the change edge
    if (kind == BAND_CHANGE) begin
      cbr_tb.wait_cycles(LATENCY + 4);
      change_cycle = cbr_tb.band_change_cycle[bank] + BAND_EDGE;
      cbr_tb.check(change_cycle >= start, {tag, ": model changed the band"});
      band_window = 1'b0;
    end else begin
      change_cycle = write_edge_cycle;
    end
    cbr_tb.check(cbr_tb.ref_model.nominal_code(bank) != nominal_before, {
                 tag, ": nominal code moved"});
    offset = int'(longint'(address_cycle) - longint'(change_cycle));
    if (offset >= FIRST_OFFSET && offset <= REACH) covered[kind][bank][offset] = 1'b1;
    if (cbr_tb.verbose) begin
      cbr_tb.note($sformatf("%s: address phase at offset %0d, %0d cycles", tag, offset, cycles));
    end
    check_wait(offset, cycles, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic   [9:0] entries[SPARES];
    table_t       bands;
    int           trial;
    int           strobes;

    cbr_tb.begin_test("bch_code_change");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    bands = uniform_table(20, 30, 4, 4, 4);
    for (int index = 0; index < BAND_COUNT; index++) bands[index].read = index % 2 == 0 ? 4 : -3;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 1, bands);
      cbr_tb.preload_log_record(bank, INFO_SECTOR_0, 0, 1, entries, 1'b1);
      cbr_tb.bch_preload_sector_random(bank, SECTOR, 32'hBC00 + bank);
      for (int pair = 0; pair < LINES / 2; pair += 2) begin
        void'(cbr_tb.bch_inject(bank, SECTOR, pair, 1 + (pair / 2) % 2, 2'b11, 2'b11));
      end
      cbr_tb.host_sector[bank] = SECTOR;
      line_next[bank] = 0;
    end
    cbr_tb.trim_power_on(COOL);
    cbr_tb.bch_require_mode(0, 1'b1, "bch_code_change");
    cbr_tb.bch_require_mode(1, 1'b1, "bch_code_change");
    cbr_tb.sensor_stop();
    cbr_tb.test_mode_on();
    cbr_tb.trim_set_timing(0, 256, 1 << 19);
    read_wait_settings();
    cbr_tb.check_eq(read_wait, READ_WAIT, "RD_WAIT at its reset value");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.trim_write_entry(bank, cbr_tb.trim_model.band[bank],
                              cbr_tb.trim_model.tables[bank][cbr_tb.trim_model.band[bank]]);
    end
    cbr_tb.sensor_sample(COOL);
    cbr_tb.wait_cycles(LATENCY + 2);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.check(cbr_tb.trim_model.applied(bank), $sformatf("model: trims of bank %0d applied",
                                                             bank));
    end

    strobes = cbr_tb.host_strobes[0] + cbr_tb.host_strobes[1];
    trial   = 0;
    for (int kind = 0; kind < KINDS; kind++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int delay = 0; delay < DELAYS; delay++) begin
          change_under_miss(kind, bank, delay, trial);
          trial++;
        end
      end
    end
    cbr_tb.wait_trim_idle(0, 5000);
    cbr_tb.wait_trim_idle(1, 5000);
    cbr_tb.trim_check_eff("after the changes");

    for (int kind = 0; kind < KINDS; kind++) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        for (int offset = FIRST_OFFSET + 1; offset <= REACH - 1; offset++) begin
          cbr_tb.check(covered[kind][bank][offset], $sformatf(
                       "kind %0d bank %0d: a miss with its address phase at offset %0d", kind,
                       bank, offset));
        end
      end
    end
    cbr_tb.check_eq(cbr_tb.host_strobes[0] + cbr_tb.host_strobes[1] - strobes, 2 * trial,
                    "two strobes per pair miss");
    cbr_tb.check_eq(waits_checked, trial, "wait of every miss checked");
    cbr_tb.check_ecc_log("bch_code_change", 1'b1);
    cbr_tb.measure("bch_code_change_longest_extra_wait", real'(longest_wait));
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal in force");
    cbr_tb.finish();
  end

endmodule
