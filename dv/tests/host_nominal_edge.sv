// =============================================================================
// host_nominal_edge.sv : host misses around the write edge of NOMINAL_REF
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int SECDED_SECTOR = 21;
  localparam int BCH_SECTOR = 22;
  localparam int LOW_CODE = 128;
  localparam int HIGH_CODE = 132;
  localparam int OFFSET_FIRST = -2;
  localparam int OFFSET_LAST = 4;
  localparam int PAIR_REACH = 2;

  // ---------------------------------------------------------------------------
  // Settings
  // ---------------------------------------------------------------------------
  int read_wait;
  int settle_span;

  task automatic read_settings();
    logic [31:0] value;
    int          settle_cycles;
    cbr_tb.trim_read(CFG_RD_WAIT_OFFSET, value, "CFG_RD_WAIT");
    read_wait = int'(value & CFG_RD_WAIT_VALUE_MASK);
    if (read_wait == 0) read_wait = 1;
    cbr_tb.trim_read(CFG_SETTLE_MIN_OFFSET, value, "CFG_SETTLE_MIN");
    settle_span   = int'(value & CFG_SETTLE_MIN_VALUE_MASK) + 1;
    settle_cycles = int'($ceil(cbr_tb.u_flash.settle_time / (cbr_tb.CLK_HIGH + cbr_tb.CLK_LOW)));
    if (settle_span < 7) settle_span = 7;
    if (settle_span < settle_cycles + 3) settle_span = settle_cycles + 3;
    cbr_tb.note($sformatf("RD_WAIT %0d, settle span E %0d cycles", read_wait, settle_span));
  endtask

  // ---------------------------------------------------------------------------
  // Bus and macro monitors
  // ---------------------------------------------------------------------------
  // Cycles are numbered by the rising edge that ends them. The write edge E0
  // of NOMINAL_REF ends the first access cycle, and the models take the new
  // value on it. Strobes are sampled at the falling edge, as the strobe
  // check of the bench does, so the settle state of the macro model is the
  // one of their own cycle.
  bit              watch_on;
  int              watch_value;
  bit              in_access;
  longint unsigned setup_cycle;
  longint unsigned edge_cycle;
  longint unsigned address_cycle;
  int              read_bank = -1;
  int              read_psect;
  int              strobes;
  longint unsigned strobe_cycle [2];
  int              strobe_code  [2];
  bit              strobe_settling[2];

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.rst_n === 1'b1) begin
      if (watch_on && cbr_tb.psel === 1'b1 && cbr_tb.pwrite === 1'b1
          && cbr_tb.paddr === CFG_NOMINAL_REF_OFFSET) begin
        if (cbr_tb.penable === 1'b0) setup_cycle = cbr_tb.cycle;
        if (cbr_tb.penable === 1'b1 && !in_access) begin
          // The trim model moves first, so that the bench sees the change
          // against the old nominal of the reference model and allows the
          // old code in the cycle after the edge.
          edge_cycle = cbr_tb.cycle;
          cbr_tb.trim_model.write_codes(watch_value, cbr_tb.trim_model.pv_offset,
                                        cbr_tb.trim_model.ev_offset);
          cbr_tb.trim_sync(1);
          cbr_tb.ref_model.nominal_ref = watch_value;
          watch_on = 1'b0;
        end
      end
      in_access = cbr_tb.psel === 1'b1 && cbr_tb.penable === 1'b1 && cbr_tb.pready !== 1'b1;
      if (cbr_tb.hsel === 1'b1 && cbr_tb.htrans === 2'b10 && cbr_tb.hready === 1'b1) begin
        address_cycle = cbr_tb.cycle;
      end
    end
  end

  always @(negedge cbr_tb.clk) begin
    if (cbr_tb.rst_n === 1'b1 && read_bank >= 0 && cbr_tb.fm_rd_strobe[read_bank] === 1'b1
        && int'(cbr_tb.fm_addr[read_bank][MADDR_W-1-:PSECT_W]) == read_psect) begin
      if (strobes < 2) begin
        strobe_cycle[strobes]    = cbr_tb.cycle;
        strobe_code[strobes]     = int'(cbr_tb.fm_ref_code[read_bank]);
        strobe_settling[strobes] = cbr_tb.u_flash.settling[read_bank];
      end
      strobes++;
    end
  end

  // ---------------------------------------------------------------------------
  // One NOMINAL_REF write with a miss offset cycles from its setup phase
  // ---------------------------------------------------------------------------
  // Section 15.4: a read whose address phase ends on E0 (offset 1) or
  // earlier is strobed at the old code, a later one at the new code once it
  // settled. Section 17.4: the second read of a pair issues in the capture
  // cycle of line 2k, cycle RD_WAIT after the address phase on an idle bank,
  // so its strobe keeps the old code up to offset 1 - RD_WAIT.
  int line_next[NUM_BANKS];
  int trials;
  int worst_wait;

  task automatic trial(input int bank, input int sector, input int offset, input int value);
    logic            [31:0] addr;
    logic                   slverr;
    longint unsigned        first_strobe;
    bit                     bch;
    string                  tag;
    int                     old_code;
    int                     lead;
    int                     cycles;
    int                     base;
    int                     extra;
    int                     bound;
    int                     expected_code;
    bch      = cbr_tb.ref_model.bch_mode[bank];
    old_code = cbr_tb.ref_model.nominal_code(bank);
    addr     = {10'd0, 1'(bank), 8'(sector), 9'(line_next[bank]), 2'(line_next[bank] % 4), 2'b00};
    line_next[bank] = (line_next[bank] + 3) % LINES;
    tag = $sformatf("bank %0d %s, NOMINAL_REF %0d to %0d, address phase at S%s%0d", bank,
                    bch ? "BCH" : "SECDED", old_code, value, offset < 0 ? "" : "+", offset);

    cbr_tb.wait_banks_idle();
    read_bank   = bank;
    read_psect  = cbr_tb.ref_model.phys_sector(bank, sector);
    strobes     = 0;
    watch_value = value;
    watch_on    = 1'b1;
    lead        = offset < 0 ? -offset : 0;
    fork
      begin
        cbr_tb.wait_cycles(lead);
        cbr_tb.u_apb.write(CFG_NOMINAL_REF_OFFSET, 32'(value), 4'hF, slverr);
        cbr_tb.check_eq(slverr, 1'b0, {tag, ": NOMINAL_REF write accepted"});
      end
      begin
        cbr_tb.wait_cycles(lead + offset);
        cbr_tb.host_read_check(addr, tag, 1'b0, 3'd2, cycles);
      end
    join
    cbr_tb.wait_cycles(2);
    read_bank = -1;
    trials++;

    // bus timing as planned
    cbr_tb.check(!watch_on, {tag, ": write edge seen"});
    watch_on = 1'b0;
    cbr_tb.check_eq(edge_cycle - setup_cycle, 1, {tag, ": write edge ends the first access cycle"});
    cbr_tb.check_eq(int'(longint'(address_cycle) - longint'(setup_cycle)), offset, {
                    tag, ": address phase offset"});

    // strobes
    cbr_tb.check_eq(strobes, bch ? 2 : 1, {tag, ": strobes of the miss"});
    for (int index = 0; index < strobes && index < 2; index++) begin
      if (index == 0) expected_code = offset <= 1 ? old_code : value;
      else expected_code = offset <= 1 - read_wait ? old_code : value;
      cbr_tb.check_eq(strobe_code[index], expected_code, $sformatf(
                      "%s: code of strobe %0d in cycle S%s%0d", tag, index + 1,
                      strobe_cycle[index] < setup_cycle ? "-" : "+",
                      strobe_cycle[index] < setup_cycle ? setup_cycle - strobe_cycle[index] :
                          strobe_cycle[index] - setup_cycle));
      cbr_tb.check(!strobe_settling[index], $sformatf("%s: strobe %0d after the settle", tag,
                                                      index + 1));
    end
    first_strobe = address_cycle + 1;
    if (offset <= 1 && strobes > 0) begin
      cbr_tb.check_eq(strobe_cycle[0], first_strobe, {tag, ": first strobe in cycle 1"});
    end
    if (bch && offset <= 1 - read_wait && strobes > 1) begin
      cbr_tb.check_eq(strobe_cycle[1], first_strobe + read_wait, {
                      tag, ": second strobe RD_WAIT after the first"});
    end

    // data phase against sections 4.2 and 17.4
    base  = cbr_tb.ref_model.miss_latency(bank);
    extra = cycles - base;
    if (offset <= 1 - read_wait || (!bch && offset <= 1)) bound = 0;
    else if (offset <= 1) bound = settle_span + 2;
    else if (offset == 2) bound = settle_span + 3;
    else bound = settle_span + 2;
    cbr_tb.check(extra >= 0 && extra <= bound, $sformatf(
                 "%s: data phase %0d cycles, extra wait %0d, bound %0d", tag, cycles, extra, bound));
    if (bound == 0) cbr_tb.check_eq(cycles, base, {tag, ": data phase of an idle bank"});
    if (extra > worst_wait) worst_wait = extra;
    if (cbr_tb.verbose) begin
      cbr_tb.note($sformatf("%s: %0d cycles, first strobe at S%+0d code %0d", tag, cycles,
                            longint'(strobe_cycle[0]) - longint'(setup_cycle), strobe_code[0]));
    end
  endtask

  // Each offset with a write that raises the code and one that lowers it
  task automatic offsets_of_bank(input int bank, input int sector);
    int first;
    first = cbr_tb.ref_model.bch_mode[bank] ? 1 - read_wait - PAIR_REACH : OFFSET_FIRST;
    for (int offset = first; offset <= OFFSET_LAST; offset++) begin
      if (offset > 1 - read_wait + PAIR_REACH && offset < OFFSET_FIRST) continue;
      trial(bank, sector, offset, HIGH_CODE);
      trial(bank, sector, offset, LOW_CODE);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic boot(input bit bch_bank0, input logic [9:0] entries[SPARES]);
    cbr_tb.bch_preload_mode(0, bch_bank0, entries);
    cbr_tb.bch_preload_mode(1, !bch_bank0, entries);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(0, bch_bank0, "host_nominal_edge");
    cbr_tb.bch_require_mode(1, !bch_bank0, "host_nominal_edge");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.host_sector[bank] = cbr_tb.ref_model.bch_mode[bank] ? BCH_SECTOR : SECDED_SECTOR;
    end
  endtask

  initial begin
    logic [9:0] entries[SPARES];

    cbr_tb.begin_test("host_nominal_edge");

    // Weak tails off, so each line reads the same at 128 and 132 and the
    // data of the model holds at either code.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    foreach (entries[spare]) entries[spare] = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, SECDED_SECTOR, 32'hE000 + bank);
      cbr_tb.bch_preload_sector_random(bank, BCH_SECTOR, 32'hE100 + bank);
      line_next[bank] = 0;
    end

    // bank 0 SECDED and bank 1 BCH, then the other way round
    for (int phase = 0; phase < 2; phase++) begin
      boot(phase == 1, entries);
      read_settings();
      cbr_tb.check_eq(cbr_tb.ref_model.nominal_code(0), LOW_CODE, "nominal at the start");
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        offsets_of_bank(bank, cbr_tb.ref_model.bch_mode[bank] ? BCH_SECTOR : SECDED_SECTOR);
      end
    end

    cbr_tb.note($sformatf("%0d misses, longest extra wait %0d cycles", trials, worst_wait));
    cbr_tb.measure("host_nominal_edge_longest_extra_wait", real'(worst_wait));
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal in force");
    cbr_tb.check_ecc_log("host_nominal_edge", 1'b1);
    cbr_tb.finish();
  end

endmodule
