// =============================================================================
// trim_band_edge.sv : band change at the start of a register command
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int LOW_CODE = 100;
  localparam int HIGH_CODE = 130;
  localparam int DWELL = 256;
  localparam int PROGRAM_SECTOR = 44;
  localparam int ERASE_SECTOR = 45;
  localparam int FIRST_LEAD = -10;
  localparam int LAST_LEAD = 3;
  localparam int FIRST_OFFSET = -6;
  localparam int LAST_OFFSET = 4;
  localparam int STATUS_READS = 8;
  localparam int TIMEOUT = 200_000;

  typedef enum int {
    USED_OLD,
    USED_NEW,
    USED_MIXED
  } used_e;

  // Band 3 (codes 81 to 110) has zero trims and band 4 moves every code. The
  // erase-verify trim of band 4 is positive, so that both bands can erase.
  function automatic table_t edge_table();
    table_t table_value;
    table_value    = uniform_table(20, 30, 0, 0, 0);
    table_value[4] = '{140, 6, 10, 4};
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Bus, sensor and strobe monitors
  // ---------------------------------------------------------------------------
  // Each APB transfer is stamped with its first access cycle, and the band
  // edge of a sample in cycle t is the end of cycle t + 3.
  bit              in_access;
  longint unsigned write_cycle;
  longint unsigned status_cycle;
  longint unsigned sample_cycle;
  bit              logging;
  int              strobe_code[$];

  always @(posedge cbr_tb.clk) begin
    if (cbr_tb.rst_n === 1'b1 && cbr_tb.psel === 1'b1 && cbr_tb.penable === 1'b1 && !in_access) begin
      if (cbr_tb.pwrite === 1'b1 && cbr_tb.paddr === cbr_regs_pkg::PE_CTRL_OFFSET) begin
        write_cycle = cbr_tb.cycle;
      end
      if (cbr_tb.pwrite === 1'b0 && cbr_tb.paddr === cbr_regs_pkg::PE_STATUS_OFFSET) begin
        status_cycle = cbr_tb.cycle;
      end
    end
    in_access = cbr_tb.psel === 1'b1 && cbr_tb.penable === 1'b1 && cbr_tb.pready !== 1'b1;
    if (cbr_tb.temp_valid === 1'b1) sample_cycle = cbr_tb.cycle;
  end

  always @(negedge cbr_tb.clk) begin
    int psect;
    psect = int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]);
    if (logging && cbr_tb.fm_rd_strobe[BANK] === 1'b1
        && (psect == PROGRAM_SECTOR || psect == ERASE_SECTOR)) begin
      strobe_code.push_back(int'(cbr_tb.fm_ref_code[BANK]));
    end
  end

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic load_command(input bit erase, input int line);
    logic [DATA_W-1:0] data;
    cbr_tb.trim_write(cbr_regs_pkg::PE_ADDR_OFFSET, (32'(erase ? ERASE_SECTOR : PROGRAM_SECTOR)
                                                     << 16) | 32'(erase ? 0 : line), 1'b0,
                      "PE_ADDR");
    if (!erase) begin
      for (int word = 0; word < 4; word++) begin
        data[32*word+:32] = $urandom();
        cbr_tb.trim_write(cbr_regs_pkg::PE_DATA_OFFSET + 12'(4 * word), data[32*word+:32], 1'b0,
                          "PE_DATA");
      end
    end
  endtask

  // Start, then read PE_STATUS back to back until the engine shows busy
  task automatic start_command(input bit erase, output longint unsigned busy_cycle);
    logic [31:0] value;
    logic        slverr;
    cbr_tb.u_apb.write(cbr_regs_pkg::PE_CTRL_OFFSET, cbr_regs_pkg::PE_CTRL_START_MASK
                       | (32'(erase ? cbr_regs_pkg::PE_CTRL_OP_ERASE : cbr_regs_pkg::PE_CTRL_OP_PROGRAM)
                          << cbr_regs_pkg::PE_CTRL_OP_LSB), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "PE_CTRL start accepted");
    busy_cycle = 0;
    for (int read = 0; read < STATUS_READS && busy_cycle == 0; read++) begin
      cbr_tb.u_apb.read(cbr_regs_pkg::PE_STATUS_OFFSET, value, slverr);
      if (value[cbr_regs_pkg::PE_STATUS_ENGINE_BUSY_LSB] === 1'b1) busy_cycle = status_cycle;
    end
    cbr_tb.check(busy_cycle != 0, "engine busy within the status reads");
  endtask

  task automatic wait_command(output logic [31:0] value, input string tag);
    int waited;
    waited = 0;
    do begin
      cbr_tb.trim_read(cbr_regs_pkg::PE_STATUS_OFFSET, value, tag);
      if (value[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
      waited += 67;
    end while (value[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < TIMEOUT);
    cbr_tb.check(value[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " ended"});
    cbr_tb.check_eq((value & cbr_regs_pkg::PE_STATUS_STATUS_MASK)
                    >> cbr_regs_pkg::PE_STATUS_STATUS_LSB, cbr_regs_pkg::PE_STATUS_STATUS_OK, {
                    tag, " status OK"});
  endtask

  // The codes a command read with: all of one band's set, or a mix
  function automatic used_e codes_used(input bit erase, input codes_t old_codes,
                                       input codes_t new_codes, input string tag);
    bit fits_old;
    bit fits_new;
    bit seen_first;
    bit seen_second;
    fits_old = 1'b1;
    fits_new = 1'b1;
    foreach (strobe_code[index]) begin
      if (erase) begin
        if (strobe_code[index] != old_codes.ev) fits_old = 1'b0;
        if (strobe_code[index] != new_codes.ev) fits_new = 1'b0;
      end else begin
        if (!(strobe_code[index] inside {old_codes.blank, old_codes.pv})) fits_old = 1'b0;
        if (!(strobe_code[index] inside {new_codes.blank, new_codes.pv})) fits_new = 1'b0;
      end
    end
    cbr_tb.check(strobe_code.size() > 0, {tag, ": strobes of the command seen"});
    if (!erase && strobe_code.size() > 0) begin
      seen_first  = strobe_code[0] inside {old_codes.blank, new_codes.blank};
      seen_second = strobe_code[strobe_code.size()-1] inside {old_codes.pv, new_codes.pv};
      cbr_tb.check(seen_first && seen_second, {
                   tag, ": blank check first and a program-verify read last"});
    end
    if (fits_old) return USED_OLD;
    if (fits_new) return USED_NEW;
    cbr_tb.note($sformatf("%s: strobe codes %p", tag, strobe_code));
    return USED_MIXED;
  endfunction

  // ---------------------------------------------------------------------------
  // One command with a band change around its start
  // ---------------------------------------------------------------------------
  // With e the cycle that the band edge ends, W the first access cycle of the
  // PE_CTRL write and B that of the first status read showing the engine
  // busy, the engine takes the command in a cycle A from W to B. The codes of
  // cycle A - 1 are new when A - 1 >= e + 2, so e <= W - 3 must give the new
  // codes and e >= B - 2 the old ones.
  bit covered[2][FIRST_OFFSET:LAST_OFFSET];
  int outcomes[2][2];

  task automatic edge_trial(input bit erase, input int lead, input int line);
    codes_t          old_codes;
    codes_t          new_codes;
    logic     [31:0] value;
    longint unsigned busy_cycle;
    longint          band_edge;
    int              target;
    int              offset;
    used_e           used;
    string           tag;
    tag = $sformatf("%s lead %0d", erase ? "erase" : "program", lead);

    // Dwell over and the bank idle at its nominal code
    while (cbr_tb.cycle <= cbr_tb.band_change_cycle[BANK] + DWELL + 2 * LATENCY) begin
      cbr_tb.wait_cycles(1);
    end
    cbr_tb.wait_trim_idle(BANK, 5000);
    target    = cbr_tb.trim_model.band[BANK] == 3 ? 4 : 3;
    old_codes = cbr_tb.trim_model.effective(BANK);
    new_codes = cbr_tb.trim_model.trimmed_codes(cbr_tb.trim_model.nominal_ref,
                                                cbr_tb.trim_model.pv_offset,
                                                cbr_tb.trim_model.ev_offset,
                                                cbr_tb.trim_model.tables[BANK][target]);
    load_command(erase, line);
    strobe_code.delete();
    logging = 1'b1;
    fork
      begin
        cbr_tb.wait_cycles(lead > 0 ? lead : 0);
        cbr_tb.sensor_sample(target == 4 ? HIGH_CODE : LOW_CODE);
      end
      begin
        cbr_tb.wait_cycles(lead > 0 ? 0 : -lead);
        start_command(erase, busy_cycle);
      end
    join
    wait_command(value, tag);
    logging = 1'b0;
    cbr_tb.check_eq(cbr_tb.trim_model.band[BANK], target, {tag, " model: band changed"});
    cbr_tb.check_eq(cbr_tb.band_change_cycle[BANK], longint'(sample_cycle), {
                    tag, " model: change made by the sample"});

    band_edge = longint'(sample_cycle) + 3;
    offset    = int'(band_edge - longint'(write_cycle));
    used      = codes_used(erase, old_codes, new_codes, tag);
    cbr_tb.check(used != USED_MIXED, {tag, ": one band's codes for the whole command"});
    if (band_edge <= longint'(write_cycle) - 3) begin
      cbr_tb.check_eq(used, USED_NEW, $sformatf(
                      "%s: band edge %0d cycles before the start, new codes", tag, -offset));
    end
    if (band_edge >= longint'(busy_cycle) - 2) begin
      cbr_tb.check_eq(used, USED_OLD, $sformatf(
                      "%s: band edge at offset %0d, engine busy at %0d, old codes", tag, offset,
                      int'(longint'(busy_cycle) - longint'(write_cycle))));
    end
    if (offset >= FIRST_OFFSET && offset <= LAST_OFFSET) covered[erase][offset] = 1'b1;
    if (used != USED_MIXED) outcomes[erase][used]++;
    cbr_tb.note($sformatf("%s: band edge at offset %0d, engine busy by offset %0d, %s codes", tag,
                          offset, int'(longint'(busy_cycle) - longint'(write_cycle)),
                          used == USED_NEW ? "new" : (used == USED_OLD ? "old" : "mixed")));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    int         line;

    cbr_tb.begin_test("trim_band_edge");
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 1, edge_table());
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, 2, 1, entries);
    cbr_tb.trim_power_on(LOW_CODE);
    cbr_tb.sensor_stop();
    cbr_tb.trim_set_timing(0, DWELL, 1_000_000 - 1);
    cbr_tb.wait_cycles(LATENCY + 2);
    cbr_tb.check_eq(cbr_tb.trim_model.band[BANK], 3, "model: band 3 after the boot");
    cbr_tb.check(cbr_tb.trim_model.applied(BANK), "model: trims applied");

    line = 0;
    for (int erase = 0; erase < 2; erase++) begin
      for (int lead = FIRST_LEAD; lead <= LAST_LEAD; lead++) begin
        edge_trial(erase[0], lead, line);
        line++;
      end
    end

    for (int erase = 0; erase < 2; erase++) begin
      for (int offset = FIRST_OFFSET; offset <= LAST_OFFSET; offset++) begin
        cbr_tb.check(covered[erase][offset], $sformatf("%s with the band edge at offset %0d",
                                                       erase ? "erase" : "program", offset));
      end
      cbr_tb.check(outcomes[erase][USED_OLD] > 0 && outcomes[erase][USED_NEW] > 0, $sformatf(
                   "%s: both the old and the new codes seen", erase ? "erase" : "program"));
    end
    cbr_tb.wait_trim_idle(BANK, 5000);
    cbr_tb.trim_check_eff("after the trials");
    cbr_tb.check(!cbr_tb.trim_model.ambiguous, "model: no sample at a dwell limit");
    cbr_tb.finish();
  end

endmodule
