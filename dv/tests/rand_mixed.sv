// =============================================================================
// rand_mixed.sv : seeded host, register, raw-read and program traffic
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Line-buffer model on pulse starts
  // ---------------------------------------------------------------------------
  // The bench clears the model's buffers at the rising edge, in a race with
  // the macro model that Verilator loses. They are cleared here again in the
  // low phase of the first pulse cycle, which is harmless when both run.
  bit pulse_high[NUM_BANKS];

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if ((cbr_tb.fm_prog_en[bank] === 1'b1 || cbr_tb.fm_erase_en[bank] === 1'b1)
          && !pulse_high[bank]) begin
        cbr_tb.ref_model.buffer_invalidate(bank);
      end
      pulse_high[bank] = cbr_tb.fm_prog_en[bank] === 1'b1 || cbr_tb.fm_erase_en[bank] === 1'b1;
    end
  end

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

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  task automatic start_program(input int bank, input int sector, input int line,
                               input logic [DATA_W-1:0] data, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
    end
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank), cbr_regs_pkg::PE_CTRL_START_MASK, tag);
  endtask

  task automatic start_erase(input int bank, input int sector, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), 32'(sector) << 16, tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
              cbr_regs_pkg::PE_CTRL_START_MASK | 32'(cbr_regs_pkg::PE_CTRL_OP_ERASE), tag);
  endtask

  // Polls PE_STATUS until DONE and returns the whole register.
  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
      waited += 66;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  // ---------------------------------------------------------------------------
  // Raw reads
  // ---------------------------------------------------------------------------
  task automatic raw_start(input int bank, input int psect, input int line, input int code,
                           input int votes, input string tag);
    reg_write(cbr_regs_pkg::RAW_ADDR_OFFSET,
              (32'(bank) << cbr_regs_pkg::RAW_ADDR_BANK_LSB)
              | (32'(psect) << cbr_regs_pkg::RAW_ADDR_SECT_LSB) | 32'(line),
              tag);
    reg_write(cbr_regs_pkg::RAW_CTRL_OFFSET,
              cbr_regs_pkg::RAW_CTRL_START_MASK
              | (32'(votes) << cbr_regs_pkg::RAW_CTRL_VOTES_LSB) | 32'(code),
              tag);
  endtask

  task automatic raw_wait(input int timeout, output logic [31:0] status, input string tag);
    int waited;
    waited = 0;
    do begin
      reg_read(cbr_regs_pkg::RAW_STATUS_OFFSET, status, tag);
      waited += 2;
      if (status[cbr_regs_pkg::RAW_STATUS_DONE_LSB] !== 1'b1) begin
        cbr_tb.wait_cycles(8);
        waited += 8;
      end
    end while (status[cbr_regs_pkg::RAW_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::RAW_STATUS_DONE_LSB] === 1'b1, {tag, " raw read ended"});
  endtask

  // Codeword, corrected data and flags of a finished raw read against the
  // cells, noise off.
  task automatic raw_check(input int bank, input int psect, input int line, input int code,
                           input logic [31:0] status, input string tag);
    logic                 [CODE_W-1:0] cells;
    cbr_ref_pkg::decode_t              decoded;
    logic                 [      31:0] value;
    cells   = cbr_tb.ref_model.read_cells(bank, psect, line, code);
    decoded = cbr_tb.ref_model.decode(cells);
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_STATUS_LSB+:2],
                    cbr_regs_pkg::RAW_STATUS_STATUS_OK, {tag, " raw status"});
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_SINGLE_LSB], decoded.single, {
                    tag, " raw single flag"});
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_DOUBLE_LSB], decoded.double_error, {
                    tag, " raw double flag"});
    cbr_tb.check_eq(status[cbr_regs_pkg::RAW_STATUS_SYNDROME_LSB+:SYND_W], decoded.syndrome, {
                    tag, " raw syndrome"});
    for (int word = 0; word < 5; word++) begin
      reg_read(cbr_regs_pkg::RAW_DATA_OFFSET + 12'(4 * word), value, tag);
      cbr_tb.check_eq(value, word < 4 ? cells[32*word+:32] : 32'(cells[CODE_W-1:DATA_W]), $sformatf(
                      "%s RAW_DATA%0d at code %0d", tag, word, code));
    end
    for (int word = 0; word < 4; word++) begin
      reg_read(cbr_regs_pkg::RAW_CORR_OFFSET + 12'(4 * word), value, tag);
      cbr_tb.check_eq(value, decoded.data[32*word+:32], $sformatf("%s RAW_CORR%0d", tag, word));
    end
  endtask

  localparam logic [1:0] TRANS_IDLE = 2'b00;
  localparam logic [1:0] TRANS_NONSEQ = 2'b10;
  localparam int STATE_MAPPED = 1;
  localparam int REMAPPED_SECTOR[NUM_BANKS] = '{100, 200};
  localparam int REMAP_SPARE[NUM_BANKS] = '{2, 7};
  localparam int PROGRAM_SECTOR_BASE = 50;
  localparam int ERASE_SEARCH_BASE = 60;
  localparam int ERASE_SEARCH_SECTORS = 40;
  localparam int CFG_FIRST_INDEX = 7;
  localparam int CFG_REGISTERS = 14;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  int          host_beats;
  int          register_reads;
  int          raw_reads;
  int          programs;
  int          erases;

  // ---------------------------------------------------------------------------
  // Address pools
  // ---------------------------------------------------------------------------
  // Host reads use the preloaded sectors, the remapped sector and lines whose
  // program has ended. A line under program is read by nobody.
  logic [31:0] programmed     [        $];
  bit          line_used      [NUM_BANKS] [4][LINES];

  function automatic logic [31:0] random_addr(input bit burst_safe);
    int bank;
    int sector;
    bank = $urandom_range(1);
    if (!burst_safe && programmed.size() > 0 && $urandom_range(5) == 0) begin
      return programmed[$urandom_range(programmed.size()-1)] | {30'd0, 2'($urandom)} |
          32'(2'($urandom)) << 2 | 32'(10'($urandom)) << 22;
    end
    sector = $urandom_range(4) == 4 ? REMAPPED_SECTOR[bank] : $urandom_range(3);
    return {10'($urandom), line_addr(
        bank, sector, $urandom_range(14), $urandom_range(3)
    ) [21:0]} | 32'(burst_safe ? 2'b00 : 2'($urandom));
  endfunction

  // ---------------------------------------------------------------------------
  // Host traffic
  // ---------------------------------------------------------------------------
  logic [31:0] expected_data  [$];
  logic        expected_resp  [$];
  int          expected_cycles[$];

  function automatic void expect_read(input logic [31:0] addr);
    cbr_ref_pkg::host_result_t result;
    result = cbr_tb.ref_model.host_read(addr);
    expected_data.push_back(result.data);
    expected_resp.push_back(result.resp);
    expected_cycles.push_back(result.latency);
  endfunction

  function automatic void add_segment();
    logic [31:0] addr;
    logic [ 2:0] burst;
    int          beats;
    int          kind;
    kind = $urandom_range(11);
    case (kind)
      0, 1, 2, 3: begin
        addr = random_addr(1'b0);
        cbr_tb.u_ahb.add_item(addr, TRANS_NONSEQ, 3'($urandom_range(2)));
        expect_read(addr);
      end
      4, 5, 6: begin
        addr  = random_addr(1'b1);
        burst = 3'($urandom_range(5, 1));
        beats = $urandom_range(8, 2);
        cbr_tb.u_ahb.add_burst(addr, burst, 3'd2, beats, $urandom_range(3) == 0 ? 1 : -1,
                               $urandom_range(2));
        for (int beat = 0; beat < cbr_tb.u_ahb.burst_beats(burst, beats); beat++) begin
          expect_read(cbr_tb.u_ahb.beat_address(addr, burst, 3'd2, beat));
        end
      end
      7: begin
        cbr_tb.u_ahb.add_item(random_addr(1'b0), TRANS_NONSEQ, 3'd2, 3'd0, 1'b1, $urandom);
        expected_data.push_back('x);
        expected_resp.push_back(1'b1);
        expected_cycles.push_back(2);
      end
      8, 9: begin
        repeat ($urandom_range(3, 1)) cbr_tb.u_ahb.add_item(random_addr(1'b0), TRANS_IDLE);
      end
      default: begin
        cbr_tb.u_ahb.add_item(random_addr(1'b0), TRANS_NONSEQ, 3'd2, 3'd0, 1'b0, '0, 1'b0,
                              $urandom_range(4));
      end
    endcase
  endfunction

  task automatic host_group(input bit timed, input string tag);
    expected_data.delete();
    expected_resp.delete();
    expected_cycles.delete();
    cbr_tb.u_ahb.clear_plan();
    repeat ($urandom_range(5, 1)) add_segment();
    cbr_tb.u_ahb.execute();
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp.size(), expected_resp.size(), {tag, " beat count"});
    foreach (expected_resp[beat]) begin
      if (beat >= cbr_tb.u_ahb.rd_resp.size()) break;
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[beat], expected_resp[beat], $sformatf(
                      "%s beat %0d resp @%h", tag, beat, cbr_tb.u_ahb.rd_addr[beat]));
      if (expected_resp[beat] === 1'b0) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], expected_data[beat], $sformatf(
                        "%s beat %0d data @%h", tag, beat, cbr_tb.u_ahb.rd_addr[beat]));
      end else begin
        cbr_tb.check(cbr_tb.u_ahb.rd_error_ok[beat], $sformatf(
                     "%s beat %0d two-cycle ERROR", tag, beat));
      end
      if (timed) begin
        cbr_tb.check_eq(cbr_tb.u_ahb.rd_cycles[beat], expected_cycles[beat], $sformatf(
                        "%s beat %0d cycles @%h", tag, beat, cbr_tb.u_ahb.rd_addr[beat]));
      end
    end
    host_beats += expected_resp.size();
  endtask

  // ---------------------------------------------------------------------------
  // Register traffic
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] expected_cam_entry(input int entry);
    logic [9:0] spare;
    spare = cbr_tb.ref_model.spare_table[entry/SPARES][entry%SPARES];
    return spare[9:8] == 2'(STATE_MAPPED) ? (32'h8000_0000 | 32'(spare[7:0])) : 32'd0;
  endfunction

  // While the banks load their records only ID and configuration are read,
  // because STATUS and the CAM change during the load.
  task automatic register_read(input bit loading, input string tag);
    logic [31:0] value;
    int          entry;
    int          kind;
    kind = loading ? 3 * $urandom_range(1) : $urandom_range(3);
    case (kind)
      0: begin
        reg_read(cbr_regs_pkg::ID_OFFSET, value, tag);
        cbr_tb.check_eq(value, cbr_regs_pkg::ID_RESET, {tag, " ID"});
      end
      1: begin
        entry = $urandom_range(CAM_ENTRIES - 1);
        reg_read(cbr_regs_pkg::CAM_ENTRY_OFFSET + 12'(4 * entry), value, tag);
        cbr_tb.check_eq(value, expected_cam_entry(entry), $sformatf("%s CAM_ENTRY%0d", tag, entry));
      end
      2: begin
        reg_read(cbr_regs_pkg::STATUS_OFFSET, value, tag);
        cbr_tb.check_eq(
            value & (cbr_regs_pkg::STATUS_BANK_READY_MASK
                                 | cbr_regs_pkg::STATUS_TEST_MODE_MASK
                                 | cbr_regs_pkg::STATUS_TEST_LOCK_MASK),
            cbr_regs_pkg::STATUS_BANK_READY_MASK | cbr_regs_pkg::STATUS_TEST_MODE_MASK, {
            tag, " STATUS"});
      end
      default: begin
        entry = CFG_FIRST_INDEX + $urandom_range(CFG_REGISTERS - 1);
        reg_read(cbr_regs_pkg::REG_ADDR[entry], value, tag);
        cbr_tb.check_eq(value, cbr_regs_pkg::REG_RESET[entry], {
                        tag, " ", cbr_regs_pkg::REG_NAME[entry]});
      end
    endcase
    register_reads++;
  endtask

  task automatic random_raw(input string tag);
    logic [31:0] status;
    int          bank;
    int          psect;
    int          line;
    int          code;
    int          votes;
    bank = $urandom_range(1);
    psect = $urandom_range(4) == 4 ? int'(spare_psect(SPARE_W'(REMAP_SPARE[bank]))) :
        $urandom_range(3);
    line = $urandom_range(LINES - 1);
    code = $urandom_range(2) == 0 ? cbr_tb.ref_model.nominal_ref : $urandom_range(220, 40);
    votes = $urandom_range(2);
    raw_start(bank, psect, line, code, votes, tag);
    raw_wait(20_000, status, tag);
    raw_check(bank, psect, line, code, status, $sformatf(
              "%s raw %0d/%0d/%0d code %0d", tag, bank, psect, line, code));
    raw_reads++;
  endtask

  // Programs an erased line. The expected status comes from the cells, and the
  // line is blank when every cell that must stay 1 reads 1 at the
  // blank-check code, halfway between erase verify and nominal.
  task automatic random_program(input string tag);
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] target;
    logic [CODE_W-1:0] erased_view;
    logic [      31:0] status;
    int                bank;
    int                slot;
    int                line;
    bit                blank;
    bank = $urandom_range(1);
    slot = $urandom_range(3);
    do line = $urandom_range(LINES - 1); while (line_used[bank][slot][line]);
    line_used[bank][slot][line] = 1'b1;
    data = {$urandom, $urandom, $urandom, $urandom};
    target = cbr_tb.ref_model.encode(data);
    erased_view = cbr_tb.ref_model.read_cells(
        bank,
        PROGRAM_SECTOR_BASE + slot,
        line,
        cbr_tb.ref_model.nominal_ref - cbr_tb.ref_model.ev_offset / 2
    );
    blank = (target & ~erased_view) == '0;
    start_program(bank, PROGRAM_SECTOR_BASE + slot, line, data, tag);
    wait_pe_done(bank, 100_000, status, tag);
    cbr_tb.check_eq(
        status[cbr_regs_pkg::PE_STATUS_STATUS_LSB+:3],
        blank ? cbr_regs_pkg::PE_STATUS_STATUS_OK : cbr_regs_pkg::PE_STATUS_STATUS_NOT_BLANK,
        $sformatf("%s program %0d/%0d/%0d status", tag, bank, PROGRAM_SECTOR_BASE + slot, line));
    if (blank) begin
      for (int word = 0; word < 4; word++) begin
        cbr_tb.check_eq(cbr_tb.ref_model.host_word(
                        line_addr(bank, PROGRAM_SECTOR_BASE + slot, line, word)), data[32*word+:32],
                        $sformatf("%s programmed word %0d in the cells", tag, word));
      end
      programmed.push_back(line_addr(bank, PROGRAM_SECTOR_BASE + slot, line, 0));
    end
    programs++;
  endtask

  // Each bank has two sectors that no host or raw read touches, so host
  // reads of the other sectors of the bank meet erase suspends. In the
  // first every erased cell lies below the erase-verify code, in the second
  // a weak-tail cell does not, which no erase can move.
  int erase_sectors[NUM_BANKS][2];

  function automatic bit erasable(input int bank, input int sector);
    for (int line = 0; line < LINES; line++) begin
      if (cbr_tb.ref_model.read_cells(
              bank, sector, line, cbr_tb.ref_model.nominal_ref - cbr_tb.ref_model.ev_offset
          ) != '1) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic void find_erase_sectors();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      erase_sectors[bank][0] = -1;
      erase_sectors[bank][1] = -1;
      for (
          int sector = ERASE_SEARCH_BASE;
          sector < ERASE_SEARCH_BASE + ERASE_SEARCH_SECTORS;
          sector++
      ) begin
        if (erasable(bank, sector)) begin
          if (erase_sectors[bank][0] < 0) erase_sectors[bank][0] = sector;
        end else if (erase_sectors[bank][1] < 0) begin
          erase_sectors[bank][1] = sector;
        end
      end
      cbr_tb.check(erase_sectors[bank][0] >= 0 && erase_sectors[bank][1] >= 0, $sformatf(
                   "bank %0d has an erasable and a weak sector to erase", bank));
    end
  endfunction

  // The sector verifies only when every cell reads 1 at the erase-verify
  // code once the command ends.
  task automatic random_erase(input string tag);
    logic [31:0] status;
    logic [31:0] candidate;
    int          bank;
    int          erase_sector;
    bit          erased;
    bank = $urandom_range(1);
    erase_sector = erase_sectors[bank][$urandom_range(3)==0];
    start_erase(bank, erase_sector, tag);
    wait_pe_done(bank, 1_000_000, status, tag);
    erased = 1'b1;
    for (int line = 0; line < LINES; line++) begin
      if (cbr_tb.ref_model.read_cells(
              bank, erase_sector, line, cbr_tb.ref_model.nominal_ref - cbr_tb.ref_model.ev_offset
          ) != '1) begin
        erased = 1'b0;
      end
    end
    cbr_tb.check_eq(
        status[cbr_regs_pkg::PE_STATUS_STATUS_LSB+:3],
        erased ? cbr_regs_pkg::PE_STATUS_STATUS_OK : cbr_regs_pkg::PE_STATUS_STATUS_EXHAUSTED,
        $sformatf("%s erase bank %0d status", tag, bank));
    if (!erased) begin
      reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, bank), candidate, tag);
      cbr_tb.check_eq(candidate, cbr_regs_pkg::PE_CAND_VALID_MASK | 32'(erase_sector), {
                      tag, " repair candidate"});
      reg_write(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, bank), cbr_regs_pkg::PE_CAND_VALID_MASK, {
                tag, " candidate cleared"});
    end
    erases++;
  endtask

  // Commands to a bank that loads its records are refused, so commands wait
  // for ready, while register reads start at once.
  task automatic register_traffic(input int operations, input string tag);
    int kind;
    while (cbr_tb.bank_ready !== 2'b11) register_read(1'b1, tag);
    for (int index = 0; index < operations; index++) begin
      kind = $urandom_range(7);
      case (kind)
        0, 1, 2, 3: register_read(1'b0, tag);
        4, 5: random_raw(tag);
        default: random_program(tag);
      endcase
    end
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // After concurrent traffic the model's buffer state and ECC log may differ
  // from the design's only in hit or miss, never in data. Two misses per bank
  // on lines read nowhere else refill both entries alike, and the logs are
  // cleared on both sides.
  int flush_line;

  task automatic resync(input string tag);
    int cycles;
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int entry = 0; entry < 2; entry++) begin
        cbr_tb.host_read_check(line_addr(bank, 3, 100 + flush_line, 0), {tag, " flush"}, 1'b0, 3'd2,
                               cycles);
        flush_line++;
      end
    end
    reg_write(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, 32'd0, {tag, " clear log"});
    reg_write(cbr_regs_pkg::ECC_UNCORR_COUNT_OFFSET, 32'd0, {tag, " clear log"});
    cbr_tb.ref_model.clear_log();
  endtask

  task automatic quiet_phase(input int phase);
    string tag;
    tag = $sformatf("quiet %0d", phase);
    cbr_tb.wait_banks_idle();
    for (int group = 0; group < 20; group++)
      host_group(1'b1, $sformatf("%s group %0d", tag, group));
    cbr_tb.check_ecc_log(tag);
  endtask

  task automatic mixed_phase(input int phase);
    string tag;
    tag = $sformatf("mixed %0d", phase);
    fork
      for (int group = 0; group < 25; group++) begin
        host_group(1'b0, $sformatf("%s group %0d", tag, group));
      end
      begin
        if (phase % 8 == 2) begin
          while (cbr_tb.bank_ready !== 2'b11) register_read(1'b1, tag);
          random_erase(tag);
        end
        register_traffic(12, tag);
      end
    join
    resync(tag);
  endtask

  // Host and program traffic cut by a reset. Nothing is checked until the
  // next phase, which starts in the first cycle after the reset.
  task automatic reset_phase();
    logic slverr;
    int   bank;
    int   slot;
    int   line;
    bank = $urandom_range(1);
    slot = $urandom_range(3);
    do line = $urandom_range(LINES - 1); while (line_used[bank][slot][line]);
    line_used[bank][slot][line] = 1'b1;
    cbr_tb.u_ahb.clear_plan();
    repeat (4) add_segment();
    fork
      cbr_tb.u_ahb.execute();
      begin
        cbr_tb.u_apb.write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank),
                           32'(PROGRAM_SECTOR_BASE + slot) << 16 | 32'(line), 4'hF, slverr);
        cbr_tb.u_apb.write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
                           cbr_regs_pkg::PE_CTRL_START_MASK, 4'hF, slverr);
      end
      begin
        cbr_tb.wait_cycles($urandom_range(400, 1));
        cbr_tb.reset_dut($urandom_range(4, 2));
      end
    join
    expected_data.delete();
    expected_resp.delete();
    expected_cycles.delete();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode after reset");
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] spares[SPARES];

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("rand_mixed");
    flush_line = 0;
    find_erase_sectors();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int sector = 0; sector < 4; sector++) begin
        cbr_tb.preload_sector_random(bank, sector, 32'hC000 + 16 * bank + sector);
      end
      cbr_tb.preload_sector_random(bank, REMAPPED_SECTOR[bank], 32'hC100 + bank);
      cbr_tb.preload_sector_random(bank, erase_sectors[bank][0], 32'hC300 + bank);
      cbr_tb.preload_sector_random(bank, erase_sectors[bank][1], 32'hC310 + bank);
      cbr_tb.preload_sector_random(bank, int'(spare_psect(SPARE_W'(REMAP_SPARE[bank]))),
                                   32'hC200 + bank);
      foreach (spares[spare]) spares[spare] = '0;
      spares[REMAP_SPARE[bank]] = {2'(STATE_MAPPED), 8'(REMAPPED_SECTOR[bank])};
      cbr_tb.preload_record(bank, 0, 5, spares);

      // one uncorrectable line per bank among the weak-tail single errors
      cbr_tb.u_flash.force_threshold(bank, 1, 6, 17, 60.0);
      cbr_tb.u_flash.force_threshold(bank, 1, 6, 70, 60.0);
    end

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");

    for (int phase = 0; phase < 48; phase++) begin
      case (phase % 6)
        0, 3: quiet_phase(phase);
        5: begin
          reset_phase();
          mixed_phase(phase);
        end
        default: mixed_phase(phase);
      endcase
    end

    cbr_tb.note($sformatf(
                "traffic: %0d host beats, %0d register reads, %0d raw reads",
                host_beats,
                register_reads,
                raw_reads
                ));
    cbr_tb.note($sformatf("traffic: %0d programs, %0d erases", programs, erases));
    cbr_tb.check(raw_reads > 0 && programs > 0 && programmed.size() > 0 && erases > 0,
                 "every kind of traffic ran");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
