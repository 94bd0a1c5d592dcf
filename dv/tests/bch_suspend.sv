// =============================================================================
// bch_suspend.sv : host pair misses during erase pulses
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int ERASED_SECTOR = 90;
  localparam int READ_SECTOR = 91;
  localparam int READS = 24;

  // Wait bound of a pair miss that meets an erase pulse: the suspend wait,
  // the rest of a resumed pulse's minimum and one settle at nominal, with no
  // wait between the two strobes
  localparam int SETTLE_CYCLES = 100;

  function automatic logic [31:0] line_addr(input int sector, input int line, input int word);
    return {10'd0, 1'(BANK), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes and erase enable during one data phase
  // ---------------------------------------------------------------------------
  bit              watching;
  int              strobe_psect[$];
  int              strobe_line [$];
  longint unsigned strobe_cycle[$];
  longint unsigned erase_fall  [$];
  longint unsigned erase_rise  [$];
  logic            strobe_before;
  logic            erase_before;

  always @(posedge cbr_tb.clk) begin
    if (watching) begin
      if (cbr_tb.fm_rd_strobe[BANK] === 1'b1 && strobe_before !== 1'b1) begin
        strobe_psect.push_back(int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]));
        strobe_line.push_back(int'(cbr_tb.fm_addr[BANK][LINE_W-1:0]));
        strobe_cycle.push_back(cbr_tb.cycle);
      end
      if (cbr_tb.fm_erase_en[BANK] === 1'b0 && erase_before === 1'b1) erase_fall.push_back(cbr_tb.cycle);
      if (cbr_tb.fm_erase_en[BANK] === 1'b1 && erase_before === 1'b0) erase_rise.push_back(cbr_tb.cycle);
    end
    strobe_before = cbr_tb.fm_rd_strobe[BANK];
    erase_before  = cbr_tb.fm_erase_en[BANK];
  end

  // The pair's two strobes follow each other with no other strobe and no
  // resume between them, and the pulse was suspended at most once.
  function automatic void check_phase(input int line, input bit in_pulse, input string tag);
    int first;
    first = -1;
    foreach (strobe_psect[index]) begin
      if (strobe_psect[index] == READ_SECTOR && strobe_line[index] == (line & ~1)) first = index;
    end
    cbr_tb.check(first >= 0, {tag, ": strobe of line 2k seen"});
    if (first < 0) return;
    cbr_tb.check(first + 1 < strobe_psect.size() && strobe_psect[first+1] == READ_SECTOR
                 && strobe_line[first+1] == (line | 1), {tag, ": next strobe is line 2k + 1"});
    foreach (erase_rise[index]) begin
      cbr_tb.check(!(erase_rise[index] > strobe_cycle[first] && (first + 1 >= strobe_cycle.size()
                   || erase_rise[index] <= strobe_cycle[first+1])), $sformatf(
                   "%s: no resume between the two strobes (resume in cycle %0d)", tag,
                   erase_rise[index]));
    end
    cbr_tb.check(erase_fall.size() <= 1, $sformatf("%s: %0d suspends in the data phase", tag,
                                                   erase_fall.size()));
    if (in_pulse) cbr_tb.check_eq(erase_fall.size(), 1, {tag, ": one suspend for both reads"});
  endfunction

  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] value;
    logic        slverr;
    int          cycles;
    int          bound;
    int          reads_in_pulse;
    int          longest;
    int          polls;
    bit          in_pulse;

    cbr_tb.begin_test("bch_suspend");
    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 12.0);
    foreach (entries[spare]) entries[spare] = '0;
    cbr_tb.bch_preload_mode(BANK, 1'b1, entries);
    cbr_tb.bch_preload_sector_random(BANK, ERASED_SECTOR, 32'h5A01);
    cbr_tb.bch_preload_sector_random(BANK, READ_SECTOR, 32'h5A02);
    for (int pair = 0; pair < LINES / 2; pair += 3) begin
      void'(cbr_tb.bch_inject(BANK, READ_SECTOR, pair, 1 + pair % 2, 2'b11, 2'b11));
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BANK, 1'b1, "bch_suspend");
    cbr_tb.wait_banks_idle();

    bound = int'(SUSPEND_CYCLES_RESET) + int'(RESUME_MIN_RESET) + SETTLE_CYCLES
          + cbr_tb.ref_model.miss_latency(BANK);

    cbr_tb.u_apb.write(PE_ADDR_OFFSET, {7'd0, 9'(ERASED_SECTOR), 16'd0}, 4'hF, slverr);
    cbr_tb.u_apb.write(PE_CTRL_OFFSET, 32'h101, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "erase accepted");

    // pair misses while the pulses run, each a new pair and either line
    reads_in_pulse = 0;
    longest        = 0;
    for (int read = 0; read < READS; read++) begin
      int    line;
      string tag;
      while (cbr_tb.fm_erase_en[BANK] !== 1'b1 && cbr_tb.fm_hv_req[BANK] === 1'b1) begin
        @(posedge cbr_tb.clk);
      end
      cbr_tb.wait_cycles($urandom_range(300, 20));
      in_pulse = cbr_tb.fm_erase_en[BANK] === 1'b1;
      if (in_pulse) reads_in_pulse++;
      line = 6 * read + read % 2;
      tag  = $sformatf("read %0d line %0d during erase", read, line);
      strobe_psect.delete();
      strobe_line.delete();
      strobe_cycle.delete();
      erase_fall.delete();
      erase_rise.delete();
      watching = 1'b1;
      cbr_tb.host_read_check(line_addr(READ_SECTOR, line, read % 4), tag, 1'b0, 3'd2, cycles);
      watching = 1'b0;
      check_phase(line, in_pulse, tag);
      cbr_tb.check(cycles <= bound, $sformatf("%s within the suspend bound (%0d <= %0d)", tag,
                                              cycles, bound));
      if (cycles > longest) longest = cycles;
      if (cbr_tb.fm_hv_req[BANK] !== 1'b1) break;
    end
    cbr_tb.check(reads_in_pulse > 0, "at least one read met an erase pulse");
    cbr_tb.note($sformatf("%0d pair reads issued during an erase pulse", reads_in_pulse));
    cbr_tb.measure("bch_suspend_longest_data_phase", longest);

    // the erase still ends and verifies, and the sector reads erased
    polls = 0;
    do begin
      cbr_tb.u_apb.read(PE_STATUS_OFFSET, value, slverr);
      polls++;
    end while (value[1] !== 1'b1 && polls < 100_000);
    cbr_tb.check(value[1] === 1'b1, "erase done");
    cbr_tb.check_eq(value[6:4], 3'd0, "erase status OK");
    cbr_tb.check(cbr_tb.ref_model.erase_verified(BANK, ERASED_SECTOR),
                 "sector below the erase-verify code");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(ERASED_SECTOR, 77, 0), "erased sector", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], 32'hFFFF_FFFF, "erased word");
    cbr_tb.check_ecc_log("bch_suspend", 1'b1);

    cbr_tb.finish();
  end

endmodule
