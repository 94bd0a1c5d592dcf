// =============================================================================
// bch_random.sv : random traffic on BCH and SECDED banks
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"
  import cbr_regs_pkg::*;

  localparam int FIRST = 10;
  localparam int COUNT = 3;
  localparam int HOST_ONLY = 255;
  localparam int RAW_SECTOR = 250;
  localparam int WRITTEN_PAIRS = 8;
  localparam int BLANK_FROM = 2 * WRITTEN_PAIRS;
  localparam longint CI_PHASE_CYCLES = 40_000;
  localparam longint PHASE_CYCLES = 1_500_000;
  localparam longint FORCED_CYCLES = 1_000_000;
  localparam int PE_TIMEOUT = 3_000_000;
  localparam int QUIET_TIMEOUT = 4_000_000;

  // ---------------------------------------------------------------------------
  // Expected data
  // ---------------------------------------------------------------------------
  // image holds the latest programmed data of every logical sector in play,
  // whatever its place. A pair of a BCH bank is lines 2k and 2k + 1 of it.
  line_t image              [NUM_BANKS] [COUNT][LINES];
  bit    bch                [NUM_BANKS];
  int    reads = 0;
  int    wrong = 0;
  int    programs = 0;
  int    odd_programs = 0;
  int    erases = 0;
  int    raw_reads = 0;
  int    scan_starts = 0;
  int    copy_starts = 0;
  int    refresh_starts = 0;

  function automatic logic [31:0] word_addr(input int bank, input int lsect, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(word), 2'b00};
  endfunction

  // The host-only sector never moves, so its words come from the cells
  function automatic void expected_word(input int bank, input int lsect, input int line,
                                        input int word, output logic [31:0] data,
                                        output logic resp);
    cbr_ref_pkg::decode_t decoded;
    ref_bch_result_t      pair;
    resp = 1'b0;
    if (lsect != HOST_ONLY) begin
      data = image[bank][lsect-FIRST][line][32*word+:32];
    end else if (bch[bank]) begin
      pair = bch_model_pair(bank, HOST_ONLY, line);
      data = pair.code[line&1][32*word+:32];
      resp = pair.uncorrectable;
    end else begin
      decoded = cbr_tb.ref_model.decode(
          cbr_tb.ref_model.read_cells(bank, HOST_ONLY, line, cbr_tb.ref_model.nominal_code(bank)));
      data = decoded.data[32*word+:32];
      resp = decoded.double_error;
    end
  endfunction

  function automatic void compare(input int bank, input int lsect, input int line, input int word,
                                  input logic [31:0] data, input logic resp, input string tag);
    logic [31:0] expected;
    logic        expected_resp;
    expected_word(bank, lsect, line, word, expected, expected_resp);
    reads++;
    if (resp !== expected_resp || (expected_resp === 1'b0 && data !== expected)) begin
      wrong++;
      if (wrong <= 8) begin
        cbr_tb.note($sformatf(
                    "%s %0d/%0d line %0d word %0d: resp %b data %h, expected %b %h",
                    tag,
                    bank,
                    lsect,
                    line,
                    word,
                    resp,
                    data,
                    expected_resp,
                    expected
                    ));
      end
    end
  endfunction

  task automatic host_read(input int bank, input int lsect, input int line, input int word);
    logic [31:0] data;
    logic        resp;
    int          cycles;
    cbr_tb.u_ahb.read(word_addr(bank, lsect, line, word), 3'd2, data, resp, cycles);
    compare(bank, lsect, line, word, data, resp, "read");
  endtask

  task automatic host_stream(input int bank, input int lsect, input int line, input int beats);
    logic [31:0] addrs[$];
    for (int beat = 0; beat < beats; beat++) begin
      addrs.push_back(word_addr(bank, lsect, (line + beat / 4) % LINES, beat % 4));
    end
    cbr_tb.u_ahb.read_stream(addrs);
    foreach (addrs[index]) begin
      compare(bank, lsect, (line + index / 4) % LINES, index % 4, cbr_tb.u_ahb.rd_data[index],
              cbr_tb.u_ahb.rd_resp[index], "stream");
    end
  endtask

  // ---------------------------------------------------------------------------
  // Invariants on the CAM
  // ---------------------------------------------------------------------------
  logic [31:0] cam_seen        [NUM_BANKS] [SPARES];
  int          commit_base     [NUM_BANKS];
  int          bank_changes    [NUM_BANKS];
  int          cam_changes = 0;

  task automatic read_cam(output logic [31:0] cam[NUM_BANKS][SPARES]);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int spare = 0; spare < SPARES; spare++) begin
        reg_read(CAM_ENTRY_OFFSET + 12'(4 * (SPARES * bank + spare)), cam[bank][spare],
                 "CAM_ENTRY");
      end
    end
  endtask

  // A swap can fall between the reads of one look, so the CAM is read until
  // two looks in a row agree.
  task automatic read_cam_stable(output logic [31:0] cam[NUM_BANKS][SPARES]);
    logic [31:0] again[NUM_BANKS][SPARES];
    read_cam(cam);
    for (int tries = 0; tries < 4; tries++) begin
      read_cam(again);
      if (again == cam) break;
      cam = again;
    end
  endtask

  // One place per logical sector, and no more CAM changes in a bank than
  // record commits seen at the pins of its information sectors since boot
  task automatic check_cam(input string tag);
    logic [31:0] cam     [NUM_BANKS][SPARES];
    bit          changed;
    read_cam_stable(cam);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      changed = 1'b0;
      for (int spare = 0; spare < SPARES; spare++) begin
        if (cam[bank][spare] != cam_seen[bank][spare]) changed = 1'b1;
        for (int other = spare + 1; other < SPARES; other++) begin
          if (cam[bank][spare][CAM_ENTRY_VALID_LSB] && cam[bank][other][CAM_ENTRY_VALID_LSB]
              && cam[bank][spare][7:0] == cam[bank][other][7:0]) begin
            cbr_tb.check(1'b0, $sformatf(
                         "%s: bank %0d sector %0d on spares %0d and %0d",
                         tag,
                         bank,
                         cam[bank][spare][7:0],
                         spare,
                         other
                         ));
          end
        end
      end
      if (changed) begin
        cam_changes++;
        bank_changes[bank]++;
        cbr_tb.check(
            bank_changes[bank] <= cbr_tb.rf_copy2_writes[bank] - commit_base[bank], $sformatf(
            "%s: CAM change %0d of bank %0d follows a record commit", tag, bank_changes[bank], bank
            ));
      end
      cam_seen[bank] = cam[bank];
    end
  endtask

  task automatic take_cam();
    read_cam_stable(cam_seen);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      commit_base[bank]  = cbr_tb.rf_copy2_writes[bank];
      bank_changes[bank] = 0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Program and erase commands
  // ---------------------------------------------------------------------------
  // A BCH bank programs a pair at an even line and refuses an odd one with
  // ODD_LINE. A SECDED bank programs one line. Only erased places of the
  // image are programmed, so every program must end OK.
  task automatic user_program(input int bank, input int index);
    bch_pe_seen_t seen;
    bch_data_t    data;
    int           line;
    string        tag;
    line = -1;
    for (int tries = 0; tries < 16 && line < 0; tries++) begin
      line = BLANK_FROM + $urandom_range(0, LINES - BLANK_FROM - 1);
      if (bch[bank]) line &= ~1;
      if (image[bank][index][line] != '1 || (bch[bank] && image[bank][index][line+1] != '1)) begin
        line = -1;
      end
    end
    if (line < 0) return;
    data = bch_random_data();
    tag  = $sformatf("program %0d/%0d line %0d", bank, FIRST + index, line);
    bch_program_start(bank, FIRST + index, line, data, tag);
    bch_pe_wait(bank, PE_TIMEOUT, seen, tag);
    cbr_tb.check_eq(seen.status, PE_STATUS_STATUS_OK, {tag, " status"});
    if (seen.status == PE_STATUS_STATUS_OK) begin
      if (bch[bank]) begin
        image[bank][index][line]   = data[127:0];
        image[bank][index][line+1] = data[255:128];
      end else begin
        image[bank][index][line] = data[127:0];
      end
    end
    programs++;
  endtask

  task automatic odd_program(input int bank, input int index);
    bch_pe_seen_t seen;
    string        tag;
    int           line;
    line = 2 * $urandom_range(0, LINES / 2 - 1) + 1;
    tag  = $sformatf("odd program %0d/%0d line %0d", bank, FIRST + index, line);
    bch_program_start(bank, FIRST + index, line, bch_random_data(), tag);
    bch_pe_wait(bank, PE_TIMEOUT, seen, tag);
    cbr_tb.check_eq(seen.status, PE_STATUS_STATUS_ODD_LINE, {tag, " status"});
    cbr_tb.check_eq(seen.pulses, 0, {tag, " pulses"});
    odd_programs++;
  endtask

  task automatic user_erase(input int bank, input int index, input bit counted = 1'b1);
    bch_pe_seen_t seen;
    string        tag;
    tag = $sformatf("erase %0d/%0d", bank, FIRST + index);
    bch_erase_start(bank, FIRST + index, tag);
    bch_pe_wait(bank, PE_TIMEOUT, seen, tag);
    cbr_tb.check_eq(seen.status, PE_STATUS_STATUS_OK, {tag, " status"});
    if (seen.status == PE_STATUS_STATUS_OK) begin
      for (int line = 0; line < LINES; line++) image[bank][index][line] = '1;
    end
    erases += int'(counted);
  endtask

  // ---------------------------------------------------------------------------
  // Raw reads
  // ---------------------------------------------------------------------------
  // Raw reads need test mode, which every boot turns on. The raw sector is
  // read by nothing else. A SECDED bank returns the decode of the voted
  // line, a BCH bank the line as read with no flags.
  task automatic raw_read(input int bank);
    cbr_ref_pkg::decode_t              decoded;
    logic                 [CODE_W-1:0] cells;
    logic                 [      31:0] status;
    logic                 [      31:0] value;
    string                             tag;
    int                                line;
    int                                code;
    int                                votes;
    int                                waited;
    logic                              slverr;
    line = $urandom_range(0, LINES - 1);
    code = $urandom_range(0, 2) == 0 ? cbr_tb.ref_model.nominal_code(bank) :
        $urandom_range(60, 200);
    votes = $urandom_range(0, 2);
    tag = $sformatf("raw %0d/%0d/%0d code %0d", bank, RAW_SECTOR, line, code);
    reg_write(RAW_ADDR_OFFSET,
              (32'(bank) << RAW_ADDR_BANK_LSB) | (32'(RAW_SECTOR) << RAW_ADDR_SECT_LSB) | 32'(line),
              tag);
    reg_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | (32'(votes) << RAW_CTRL_VOTES_LSB) | 32'(code),
              tag);
    waited = 0;
    do begin
      cbr_tb.u_apb.read(RAW_STATUS_OFFSET, status, slverr);
      if (slverr !== 1'b0) break;
      if (status[RAW_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(16);
      waited += 18;
    end while (status[RAW_STATUS_DONE_LSB] !== 1'b1 && waited < PE_TIMEOUT);
    cbr_tb.check(slverr === 1'b0 && status[RAW_STATUS_DONE_LSB] === 1'b1, {tag, " ended"});
    if (slverr !== 1'b0 || status[RAW_STATUS_DONE_LSB] !== 1'b1) return;

    cells   = cbr_tb.ref_model.read_cells(bank, RAW_SECTOR, line, code);
    decoded = cbr_tb.ref_model.decode(cells);
    if (bch[bank]) begin
      decoded.data         = cells[DATA_W-1:0];
      decoded.single       = 1'b0;
      decoded.double_error = 1'b0;
      decoded.syndrome     = '0;
    end
    cbr_tb.check_eq(status[RAW_STATUS_STATUS_LSB+:2], RAW_STATUS_STATUS_OK, {tag, " status"});
    cbr_tb.check_eq(status[RAW_STATUS_SINGLE_LSB], decoded.single, {tag, " SINGLE"});
    cbr_tb.check_eq(status[RAW_STATUS_DOUBLE_LSB], decoded.double_error, {tag, " DOUBLE"});
    cbr_tb.check_eq(status[RAW_STATUS_SYNDROME_LSB+:SYND_W], decoded.syndrome, {tag, " SYNDROME"});
    for (int word = 0; word < 5; word++) begin
      reg_read(RAW_DATA_OFFSET + 12'(4 * word), value, tag);
      cbr_tb.check_eq(value, word < 4 ? cells[32*word+:32] : 32'(cells[CODE_W-1:DATA_W]), $sformatf(
                      "%s RAW_DATA%0d", tag, word));
    end
    for (int word = 0; word < 4; word++) begin
      reg_read(RAW_CORR_OFFSET + 12'(4 * word), value, tag);
      cbr_tb.check_eq(value, decoded.data[32*word+:32], $sformatf("%s RAW_CORR%0d", tag, word));
    end
    raw_reads++;
  endtask

  // ---------------------------------------------------------------------------
  // Engine starts
  // ---------------------------------------------------------------------------
  // Starts that meet a busy engine or a held sector are refused then
  task automatic try_start(input logic [11:0] addr, input logic [31:0] data, output bit taken);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    taken = slverr === 1'b0;
  endtask

  task automatic engine_start(input int kind, input int bank, input int index, output bit taken);
    case (kind)
      0: begin
        try_start(BIST_CTRL_OFFSET,
                  BIST_CTRL_START_MASK | (32'(bank) << BIST_CTRL_BANK_LSB)
                  | (32'(FIRST + index) << BIST_CTRL_SECT_LSB),
                  taken);
        scan_starts += int'(taken);
      end
      1: try_start(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, taken);
      2: begin
        try_start(REPAIR_CTRL_OFFSET,
                  REPAIR_CTRL_START_MASK | (32'(bank) << REPAIR_CTRL_BANK_LSB)
                  | (32'(FIRST + index) << REPAIR_CTRL_SECT_LSB)
                  | (32'(REPAIR_COPY) << REPAIR_CTRL_MODE_LSB),
                  taken);
        copy_starts += int'(taken);
      end
      default: begin
        try_start(REPAIR_CTRL_OFFSET, cbr_tb.rf_refresh_word(bank, FIRST + index), taken);
        refresh_starts += int'(taken);
      end
    endcase
  endtask

  // ---------------------------------------------------------------------------
  // Phases
  // ---------------------------------------------------------------------------
  // Step kinds of the traffic
  localparam int STEP_READS = 0;
  localparam int STEP_STREAM = 1;
  localparam int STEP_HOST_ONLY = 2;
  localparam int STEP_PROGRAM = 3;
  localparam int STEP_ODD_PROGRAM = 4;
  localparam int STEP_ERASE = 5;
  localparam int STEP_RAW = 6;
  localparam int STEP_SCAN = 7;
  localparam int STEP_RELEASE = 8;
  localparam int STEP_COPY = 9;
  localparam int STEP_REFRESH = 10;
  localparam int STEP_WAIT = 11;

  function automatic int random_kind();
    int choice;
    choice = $urandom_range(0, 99);
    if (choice < 40) return STEP_READS;
    if (choice < 50) return STEP_STREAM;
    if (choice < 56) return STEP_HOST_ONLY;
    if (choice < 68) return STEP_PROGRAM;
    if (choice < 70) return STEP_ODD_PROGRAM;
    if (choice < 72) return STEP_ERASE;
    if (choice < 80) return STEP_RAW;
    if (choice < 85) return STEP_SCAN;
    if (choice < 88) return STEP_RELEASE;
    if (choice < 92) return STEP_COPY;
    if (choice < 96) return STEP_REFRESH;
    return STEP_WAIT;
  endfunction

  // Returns 0 when an engine start was refused
  task automatic step(input int kind, input int bank, input int index, output bit done);
    done = 1'b1;
    case (kind)
      STEP_READS: begin
        for (int count = 0; count < 8; count++) begin
          host_read(bank, FIRST + index, $urandom_range(0, LINES - 1), $urandom_range(0, 3));
        end
      end
      STEP_STREAM: begin
        host_stream(bank, FIRST + index, $urandom_range(0, LINES - 1), $urandom_range(2, 12));
      end
      STEP_HOST_ONLY: begin
        for (int count = 0; count < 4; count++) begin
          host_read(bank, HOST_ONLY, $urandom_range(0, LINES - 1), $urandom_range(0, 3));
        end
      end
      STEP_PROGRAM: user_program(bank, index);
      STEP_ODD_PROGRAM: if (bch[bank]) odd_program(bank, index);
      STEP_ERASE: user_erase(bank, index);
      STEP_RAW: raw_read(bank);
      STEP_SCAN: engine_start(0, bank, index, done);
      STEP_RELEASE: engine_start(1, bank, index, done);
      STEP_COPY: engine_start(2, bank, index, done);
      STEP_REFRESH: engine_start(3, bank, index, done);
      default: cbr_tb.wait_cycles($urandom_range(100, 3000));
    endcase
  endtask

  // Every second step is taken from a list that holds each engine start,
  // an erase, an odd program of bank 0, and a program, a raw read and a
  // host-only read of each bank,
  // so that a short phase runs all of them. A refused start goes back to
  // the end of the list, and the phase runs on until the list is empty or
  // FORCED_CYCLES have passed beyond its length.
  task automatic traffic(input longint run_cycles, input string tag);
    longint start;
    int     kinds  [$];
    int     banks  [$];
    int     count;
    int     kind;
    int     bank;
    int     index;
    int     pick;
    bit     forced;
    bit     done;
    kinds = '{
        STEP_COPY,
        STEP_REFRESH,
        STEP_SCAN,
        STEP_PROGRAM,
        STEP_PROGRAM,
        STEP_ERASE,
        STEP_ODD_PROGRAM,
        STEP_RAW,
        STEP_RAW,
        STEP_HOST_ONLY,
        STEP_HOST_ONLY
    };
    banks = '{0, 1, 0, 0, 1, 1, 0, 0, 1, 0, 1};
    for (int entry = kinds.size() - 1; entry > 0; entry--) begin
      pick = $urandom_range(0, entry);
      kind = kinds[entry];
      bank = banks[entry];
      kinds[entry] = kinds[pick];
      banks[entry] = banks[pick];
      kinds[pick] = kind;
      banks[pick] = bank;
    end
    count = 0;
    start = cbr_tb.cycle;
    while (cbr_tb.cycle - start < run_cycles
           || (kinds.size() > 0 && cbr_tb.cycle - start < run_cycles + FORCED_CYCLES)) begin
      index  = $urandom_range(0, COUNT - 1);
      forced = count % 2 == 1 && kinds.size() > 0;
      if (forced) begin
        kind = kinds.pop_front();
        bank = banks.pop_front();
      end else begin
        kind = random_kind();
        bank = $urandom_range(0, NUM_BANKS - 1);
      end
      step(kind, bank, index, done);
      if (forced && !done) begin
        kinds.push_back(kind);
        banks.push_back(bank);
      end
      check_cam(tag);
      count++;
    end
  endtask

  // Every word of each written line and one word of every eighth erased
  // line through the host
  task automatic check_sector(input int bank, input int index, input string tag);
    int wrong_before;
    wrong_before = wrong;
    for (int line = 0; line < LINES; line++) begin
      if (image[bank][index][line] != '1) begin
        for (int word = 0; word < 4; word++) host_read(bank, FIRST + index, line, word);
      end else if (line % 8 == 0) begin
        host_read(bank, FIRST + index, line, (line / 8) % 4);
      end
    end
    cbr_tb.check_eq(wrong - wrong_before, 0, $sformatf(
                    "%s %0d/%0d: words that differ", tag, bank, FIRST + index));
  endtask

  // Engines idle, then the sectors in play read where the CAM puts them
  task automatic drain(input string tag);
    logic   [31:0] value;
    longint        start;
    bit            quiet;
    bit            taken;
    quiet = 1'b0;
    start = cbr_tb.cycle;
    while (!quiet && cbr_tb.cycle - start < QUIET_TIMEOUT) begin
      cbr_tb.wait_cycles(1000);
      reg_read(STATUS_OFFSET, value, "STATUS");
      quiet = !value[STATUS_REPAIR_BUSY_LSB] && !value[STATUS_SCAN_BUSY_LSB]
           && (value & STATUS_REC_BUSY_MASK) == 0;
      check_cam({tag, " drain"});
    end
    cbr_tb.check(quiet, {tag, ": engines idle"});
    try_start(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, taken);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < COUNT; index++) check_sector(bank, index, tag);
      bch_model_commit(bank);
    end
    check_cam({tag, " end"});
  endtask

  task automatic boot(input string tag);
    cbr_tb.wait_bank_ready();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.bch_require_mode(bank, bch[bank], tag);
      cbr_tb.host_sector[bank] = HOST_ONLY;
    end
    cbr_tb.refresh_setup(0, 1'b0);
    cbr_tb.test_mode_on();
    take_cam();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic      [9:0] entries    [SPARES];
    bch_data_t       pairs      [int];
    longint          run_cycles;

    cbr_tb.begin_test("bch_random");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    bch_empty_table(entries);
    bch = '{1'b1, 1'b0};
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.bch_preload_mode(bank, bch[bank], entries);
      for (int index = 0; index < COUNT; index++) begin
        if (bch[bank]) begin
          bch_preload_pairs(bank, FIRST + index, 0, WRITTEN_PAIRS, 32'hB0A0 + 32'(index), pairs);
        end else begin
          cbr_tb.preload_sector_random(bank, FIRST + index, 32'hB0B0 + 32'(index));
          for (int line = BLANK_FROM; line < LINES; line++) begin
            cbr_tb.u_flash.preload_line(bank, FIRST + index, line, {CODE_W{1'b1}});
          end
        end
        if (bch[bank]) begin
          for (int line = 0; line < LINES; line++) begin
            image[bank][index][line] = line < BLANK_FROM ?
                pairs[line/2][128*(line%2)+:128] : {DATA_W{1'b1}};
          end
        end else begin
          cbr_tb.rf_snapshot(bank, FIRST + index, image[bank][index]);
        end
      end
      if (bch[bank]) cbr_tb.bch_preload_sector_random(bank, HOST_ONLY, 32'hB0C0);
      else cbr_tb.preload_sector_random(bank, HOST_ONLY, 32'hB0C1);
      cbr_tb.preload_sector_random(bank, RAW_SECTOR, 32'hB0D0 + 32'(bank));
    end
    run_cycles = cbr_tb.tb_regress() ? PHASE_CYCLES : CI_PHASE_CYCLES;
    cbr_tb.reset_dut();
    boot("first boot");

    // Bank 0 in BCH mode beside bank 1 in SECDED
    traffic(run_cycles, "BCH and SECDED");
    cbr_tb.note("traffic of the first phase ended");
    drain("BCH and SECDED");
    cbr_tb.note("first phase drained");

    // Bank 1 changes to BCH: its sectors in play and the host-only sector
    // are erased, the mode goes into a record, and a reset applies it.
    cbr_tb.host_sector[1] = -1;
    for (int index = 0; index < COUNT; index++) user_erase(1, index, 1'b0);
    begin
      bch_pe_seen_t seen;
      bch_erase_start(1, HOST_ONLY, "erase of the host-only sector");
      bch_pe_wait(1, PE_TIMEOUT, seen, "erase of the host-only sector");
      cbr_tb.check_eq(seen.status, PE_STATUS_STATUS_OK, "erase of the host-only sector status");
    end
    cbr_tb.bch_set_mode(1, 1'b1, "bank 1 to BCH");
    bch[1] = 1'b1;
    boot("boot with both banks in BCH");
    cbr_tb.note("both banks in BCH mode");

    // Both banks in BCH mode
    traffic(run_cycles, "both BCH");
    drain("both BCH");

    cbr_tb.note($sformatf(
                "traffic: %0d host words, %0d programs, %0d odd programs, %0d erases",
                reads,
                programs,
                odd_programs,
                erases
                ));
    cbr_tb.note($sformatf(
                "traffic: %0d raw reads, %0d scans, %0d copies, %0d refreshes taken",
                raw_reads,
                scan_starts,
                copy_starts,
                refresh_starts
                ));
    cbr_tb.check_eq(wrong, 0, "reads that differ from the latest programmed data");
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the nominal code");
    cbr_tb.check(cbr_tb.host_strobes[0] > 0 && cbr_tb.host_strobes[1] > 0,
                 "host strobes of both host-only sectors seen");
    cbr_tb.check(
        programs > 0 && odd_programs > 0 && erases > 0 && raw_reads > 0
                 && scan_starts > 0 && copy_starts > 0 && refresh_starts > 0,
        "every kind of command ran");
    cbr_tb.check(cam_changes > 0, "CAM changes seen, so the commit order was checked");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.measure("bch_random_host_words", reads);
    cbr_tb.measure("bch_random_cam_changes", cam_changes);
    cbr_tb.finish();
  end

endmodule
