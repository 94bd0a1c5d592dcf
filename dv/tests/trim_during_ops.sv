// =============================================================================
// trim_during_ops.sv : band changes during long operations
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int LOW_CODE = 100;
  localparam int HIGH_CODE = 130;
  localparam int DWELL = 256;
  localparam int SCAN_SECTOR = 40;
  localparam int PROGRAM_SECTOR = 41;
  localparam int ERASE_SECTOR = 42;
  localparam int COPY_SECTOR = 43;
  localparam int TIMEOUT = 3_000_000;

  // Band 3 (codes 81 to 110) has zero trims and band 4 moves every code, so
  // every code of one band differs from that of the other.
  function automatic table_t ops_table();
    table_t table_value;
    table_value    = uniform_table(20, 30, 0, 0, 0);
    table_value[4] = '{140, 6, 10, -8};
    return table_value;
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes of bank 0 by physical sector
  // ---------------------------------------------------------------------------
  bit     logging;
  int     strobe_psect[$];
  int     strobe_code [$];
  longint strobe_cycle[$];

  always @(negedge cbr_tb.clk) begin
    if (logging && cbr_tb.fm_rd_strobe[BANK] === 1'b1) begin
      strobe_psect.push_back(int'(cbr_tb.fm_addr[BANK][MADDR_W-1-:PSECT_W]));
      strobe_code.push_back(int'(cbr_tb.fm_ref_code[BANK]));
      strobe_cycle.push_back(longint'(cbr_tb.cycle));
    end
  end

  // Strobes of a sector whose code is none of the allowed ones
  function automatic int foreign_strobes(input int psect, input int allowed[$], input string tag);
    int count;
    count = 0;
    foreach (strobe_psect[index]) begin
      if (strobe_psect[index] == psect && !(strobe_code[index] inside {allowed})) begin
        if (count < 4) cbr_tb.note($sformatf("%s: strobe of sector %0d at code %0d, cycle %0d", tag,
                                             psect, strobe_code[index], strobe_cycle[index]));
        count++;
      end
    end
    return count;
  endfunction

  function automatic int strobes_of(input int psect);
    int count;
    count = 0;
    foreach (strobe_psect[index]) if (strobe_psect[index] == psect) count++;
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Commands
  // ---------------------------------------------------------------------------
  task automatic wait_done(input logic [11:0] addr, input int done_bit, output logic [31:0] value,
                           input string tag);
    int waited;
    waited = 0;
    do begin
      cbr_tb.trim_read(addr, value, tag);
      if (value[done_bit] !== 1'b1) cbr_tb.wait_cycles(128);
      waited += 130;
    end while (value[done_bit] !== 1'b1 && waited < TIMEOUT);
    cbr_tb.check(value[done_bit] === 1'b1, {tag, " ended"});
  endtask

  task automatic start_program(input int sector, input int line, input logic [DATA_W-1:0] data);
    cbr_tb.trim_write(cbr_regs_pkg::PE_ADDR_OFFSET, (32'(sector) << 16) | 32'(line), 1'b0,
                      "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      cbr_tb.trim_write(cbr_regs_pkg::PE_DATA_OFFSET + 12'(4 * word), data[32*word+:32], 1'b0,
                        "PE_DATA");
    end
    cbr_tb.trim_write(cbr_regs_pkg::PE_CTRL_OFFSET, cbr_regs_pkg::PE_CTRL_START_MASK, 1'b0,
                      "PE_CTRL program");
  endtask

  task automatic start_erase(input int sector);
    cbr_tb.trim_write(cbr_regs_pkg::PE_ADDR_OFFSET, 32'(sector) << 16, 1'b0, "PE_ADDR");
    cbr_tb.trim_write(cbr_regs_pkg::PE_CTRL_OFFSET, cbr_regs_pkg::PE_CTRL_START_MASK
                      | (32'(cbr_regs_pkg::PE_CTRL_OP_ERASE) << cbr_regs_pkg::PE_CTRL_OP_LSB),
                      1'b0, "PE_CTRL erase");
  endtask

  task automatic start_scan(input int sector);
    cbr_tb.trim_write(cbr_regs_pkg::BIST_CTRL_OFFSET, cbr_regs_pkg::BIST_CTRL_START_MASK
                      | (32'(BANK) << cbr_regs_pkg::BIST_CTRL_BANK_LSB)
                      | (32'(sector) << cbr_regs_pkg::BIST_CTRL_SECT_LSB), 1'b0, "BIST_CTRL");
  endtask

  task automatic start_copy(input int sector);
    cbr_tb.trim_write(cbr_regs_pkg::REPAIR_CTRL_OFFSET, cbr_regs_pkg::REPAIR_CTRL_START_MASK
                      | (32'(BANK) << cbr_regs_pkg::REPAIR_CTRL_BANK_LSB)
                      | (32'(sector) << cbr_regs_pkg::REPAIR_CTRL_SECT_LSB)
                      | (32'(cbr_regs_pkg::REPAIR_CTRL_MODE_COPY) << cbr_regs_pkg::REPAIR_CTRL_MODE_LSB),
                      1'b0, "REPAIR_CTRL");
  endtask

  // Results of the scan against the scan model at the nominal code of its
  // start
  task automatic check_scan_results(input int nominal);
    cbr_ref_scan_pkg::cbr_scan_ref expected;
    logic [31:0]                   value;
    int                            margin;
    expected = new(cbr_tb.ref_model);
    expected.predict(BANK, SCAN_SECTOR, nominal);
    cbr_tb.trim_read(cbr_regs_pkg::BIST_NOMINAL_FP_OFFSET, value, "BIST_NOMINAL_FP");
    cbr_tb.check_eq(value & cbr_regs_pkg::BIST_NOMINAL_FP_COUNT_MASK,
                    expected.fail_program[nominal], "scan F_P at the nominal of its start");
    for (int index = 0; index < SCAN_EDGES; index++) begin
      cbr_tb.trim_read(cbr_regs_pkg::BIST_EDGE_OFFSET + 12'(cbr_regs_pkg::BIST_EDGE_STEP * index),
                       value, "BIST_EDGE");
      cbr_tb.check_eq(value[cbr_regs_pkg::BIST_EDGE_FOUND_LSB], expected.edges[index].found,
                      $sformatf("scan edge %0d found", index));
      if (!expected.edges[index].found) continue;
      margin = int'((value & cbr_regs_pkg::BIST_EDGE_MARGIN_MASK) >> cbr_regs_pkg::BIST_EDGE_MARGIN_LSB);
      cbr_tb.check_eq(MARGIN_W'(margin), MARGIN_W'(expected.edges[index].margin), $sformatf(
                      "scan edge %0d margin against the nominal of its start", index));
      cbr_tb.check_eq(value & cbr_regs_pkg::BIST_EDGE_POSITION_MASK, expected.edges[index].position,
                      $sformatf("scan edge %0d position", index));
    end
  endtask

  // Moves the band back to 3 and waits out the dwell, then returns the codes
  // in force.
  task automatic band_low(output codes_t codes);
    cbr_tb.wait_cycles(DWELL + 40);
    cbr_tb.sensor_sample(LOW_CODE);
    cbr_tb.wait_cycles(DWELL + 40);
    cbr_tb.check_eq(cbr_tb.trim_model.band[BANK], 3, "model: band 3");
    codes = cbr_tb.trim_model.effective(BANK);
    strobe_psect.delete();
    strobe_code.delete();
    strobe_cycle.delete();
  endtask

  // Waits for the first strobe of a sector, then lets the given cycles pass
  // and moves the band up.
  task automatic change_during(input int psect, input int delay, input string tag,
                               output longint change_cycle);
    int waited;
    waited = 0;
    while (strobes_of(psect) == 0 && waited < TIMEOUT / 4) begin
      cbr_tb.wait_cycles(16);
      waited += 16;
    end
    cbr_tb.wait_cycles(delay);
    cbr_tb.sensor_sample(HIGH_CODE);
    cbr_tb.wait_cycles(LATENCY + 2);
    change_cycle = cbr_tb.band_change_cycle[BANK];
    cbr_tb.check_eq(cbr_tb.trim_model.band[BANK], 4, {tag, " model: band 4 during the operation"});
  endtask

  function automatic void check_inside(input longint change_cycle, input longint end_cycle,
                                       input int psect, input string tag);
    int after;
    after = 0;
    foreach (strobe_psect[index]) begin
      if (strobe_psect[index] == psect && strobe_cycle[index] > change_cycle + LATENCY) after++;
    end
    cbr_tb.check(change_cycle < end_cycle && after > 0, $sformatf(
                 "%s: band changed while the operation ran (%0d strobes after it)", tag, after));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic   [       9:0] entries[SPARES];
    logic   [      31:0] value;
    logic   [DATA_W-1:0] data;
    codes_t              codes;
    longint              change_cycle;
    int                  allowed[$];
    int                  golden_faults;
    int                  golden;

    cbr_tb.begin_test("trim_during_ops");
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 1, ops_table());
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, 62, 1, entries);
    cbr_tb.preload_sector_random(BANK, SCAN_SECTOR, 32'h4000);
    cbr_tb.preload_sector_random(BANK, COPY_SECTOR, 32'h4300);
    cbr_tb.preload_sector_random(BANK, ERASE_SECTOR, 32'h4200);
    cbr_tb.trim_power_on(LOW_CODE);
    cbr_tb.sensor_stop();
    cbr_tb.trim_set_timing(2, DWELL, 1_000_000 - 1);
    cbr_tb.test_mode_on();
    logging = 1'b1;

    // Program
    band_low(codes);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    start_program(PROGRAM_SECTOR, 5, data);
    change_during(PROGRAM_SECTOR, 20, "program", change_cycle);
    wait_done(cbr_regs_pkg::PE_STATUS_OFFSET, cbr_regs_pkg::PE_STATUS_DONE_LSB, value, "program");
    check_inside(change_cycle, cbr_tb.cycle, PROGRAM_SECTOR, "program");
    allowed = '{codes.blank, codes.pv};
    cbr_tb.check_eq(foreign_strobes(PROGRAM_SECTOR, allowed, "program"), 0,
                    "program reads at the blank and verify codes of its start");

    // Erase
    band_low(codes);
    start_erase(ERASE_SECTOR);
    change_during(ERASE_SECTOR, 0, "erase", change_cycle);
    wait_done(cbr_regs_pkg::PE_STATUS_OFFSET, cbr_regs_pkg::PE_STATUS_DONE_LSB, value, "erase");
    check_inside(change_cycle, cbr_tb.cycle, ERASE_SECTOR, "erase");
    allowed = '{codes.ev};
    cbr_tb.check_eq(foreign_strobes(ERASE_SECTOR, allowed, "erase"), 0,
                    "erase verify at the code of its start");

    // Scan: the golden pass stays at the nominal of the start
    band_low(codes);
    start_scan(SCAN_SECTOR);
    change_during(SCAN_SECTOR, 1000, "scan", change_cycle);
    wait_done(cbr_regs_pkg::BIST_STATUS_OFFSET, cbr_regs_pkg::BIST_STATUS_DONE_LSB, value, "scan");
    check_inside(change_cycle, cbr_tb.cycle, SCAN_SECTOR, "scan");
    golden = 0;
    golden_faults = 0;
    foreach (strobe_psect[index]) begin
      if (strobe_psect[index] == SCAN_SECTOR && golden < LINES) begin
        golden++;
        if (strobe_code[index] != codes.nominal) golden_faults++;
      end
    end
    cbr_tb.check_eq(golden, LINES, "scan golden pass seen");
    cbr_tb.check_eq(golden_faults, 0, "scan golden pass at the nominal of its start");
    cbr_tb.check_eq((value & cbr_regs_pkg::BIST_STATUS_STATUS_MASK)
                    >> cbr_regs_pkg::BIST_STATUS_STATUS_LSB, 0, "scan status OK");
    check_scan_results(codes.nominal);

    // Relocation copy to spare 0
    band_low(codes);
    start_copy(COPY_SECTOR);
    change_during(COPY_SECTOR, 2000, "relocation", change_cycle);
    wait_done(cbr_regs_pkg::REPAIR_STATUS_OFFSET, cbr_regs_pkg::REPAIR_STATUS_DONE_LSB, value,
              "relocation");
    check_inside(change_cycle, cbr_tb.cycle, PSECT_SPARE_BASE, "relocation");
    allowed = '{codes.nominal};
    cbr_tb.check_eq(foreign_strobes(COPY_SECTOR, allowed, "relocation source"), 0,
                    "relocation source read at the nominal of its start");
    allowed = '{codes.ev, codes.blank, codes.pv};
    cbr_tb.check_eq(foreign_strobes(PSECT_SPARE_BASE, allowed, "relocation spare"), 0,
                    "relocation spare at the codes of its start");
    entries[0] = {2'd1, 8'(COPY_SECTOR)};

    // Compaction: the log holds 63 slots after the relocation record, so
    // the second record write compacts into sector 265.
    band_low(codes);
    cbr_tb.rec_write_start(BANK, entries);
    cbr_tb.rec_wait_done(BANK, value, 400_000);
    band_low(codes);
    cbr_tb.rec_write_start(BANK, entries);
    change_during(INFO_SECTOR_1, 0, "compaction", change_cycle);
    cbr_tb.rec_wait_done(BANK, value, 400_000);
    check_inside(change_cycle, cbr_tb.cycle, INFO_SECTOR_1, "compaction");
    cbr_tb.check_eq(value & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, "compaction committed");
    allowed = '{codes.ev, codes.blank, codes.pv};
    cbr_tb.check_eq(foreign_strobes(INFO_SECTOR_1, allowed, "compaction"), 0,
                    "compaction at the codes of its start");

    cbr_tb.check(!cbr_tb.trim_model.ambiguous, "model: no sample at a dwell limit");
    cbr_tb.finish();
  end

endmodule
