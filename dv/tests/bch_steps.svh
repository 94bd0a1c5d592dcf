// =============================================================================
// bch_steps.svh : shared steps of the BCH program and mode tests
// =============================================================================

  import cbr_pkg::*;
  import cbr_ref_bch_pkg::*;

  // ---------------------------------------------------------------------------
  // Registers of the BCH mode
  // ---------------------------------------------------------------------------
  // The program and repair registers are not yet in the generated register
  // package, so their places come from the register table of the BCH mode.
  localparam logic [11:0] BCH_PE_DATA_HI_OFFSET     = 12'h120;
  localparam logic [11:0] BCH_PE_RESULT_OFFSET      = 12'h130;
  localparam logic [11:0] BCH_REC_MODE_OFFSET       = cbr_regs_pkg::REC_MODE_OFFSET;
  localparam logic [11:0] BCH_REPAIR_DATA_HI_OFFSET = 12'h820;

  localparam int BCH_RESULT_PULSES_SECOND_LSB     = 24;
  localparam int BCH_RESULT_UNVERIFIED_SECOND_LSB = 16;
  localparam int BCH_RESULT_UNVERIFIED_FIRST_LSB  = 0;
  localparam int BCH_REC_MODE_USE_LSB             = cbr_regs_pkg::REC_MODE_USE_LSB;
  localparam int BCH_REC_MODE_STORE_LSB           = cbr_regs_pkg::REC_MODE_STORE_LSB;
  localparam int BCH_CORR_BITS_LSB                = 24;

  localparam real BCH_PROG_STEP  = 24.0;
  localparam real BCH_ERASE_STEP = 40.0;

  typedef cbr_bch_pkg::pair_data_t bch_data_t;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_refused(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " refused"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * cbr_regs_pkg::PE_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Pairs and records in the cells
  // ---------------------------------------------------------------------------
  function automatic bch_data_t bch_random_data();
    bch_data_t data;
    for (int word = 0; word < 8; word++) data[32*word+:32] = $urandom();
    return data;
  endfunction

  function automatic void bch_preload_pair(input int bank, input int psect, input int line,
                                           input bch_data_t data);
    ref_pair_t pair;
    pair = ref_bch_encode(data);
    cbr_tb.u_flash.preload_line(bank, psect, line, pair[0]);
    cbr_tb.u_flash.preload_line(bank, psect, line + 1, pair[1]);
  endfunction

  // Pairs first_pair to first_pair + count - 1 of seeded random data
  function automatic void bch_preload_pairs(input int bank, input int psect, input int first_pair,
                                            input int count, input int unsigned pattern_seed,
                                            output bch_data_t data[int]);
    int unsigned state;
    bch_data_t   value;
    state = pattern_seed ^ (32'(bank) << 20) ^ (32'(psect) << 8) ^ 32'h2545f491;
    for (int pair = first_pair; pair < first_pair + count; pair++) begin
      for (int word = 0; word < 8; word++) begin
        state = state * 32'd1664525 + 32'd1013904223;
        value[32*word+:32] = state ^ (state >> 13);
      end
      data[pair] = value;
      bch_preload_pair(bank, psect, 2 * pair, value);
    end
  endfunction

  // Flips cells of a written pair. Each flip is half * CODE_W + bit.
  function automatic void bch_flip_cells(input int bank, input int psect, input int pair,
                                         input int flips[$]);
    ref_pair_t cells;
    cells[0] = cbr_tb.u_flash.read_ideal(bank, psect, 2 * pair, int'(NOMINAL_REF_RESET));
    cells[1] = cbr_tb.u_flash.read_ideal(bank, psect, 2 * pair + 1, int'(NOMINAL_REF_RESET));
    foreach (flips[index]) cells[flips[index]/CODE_W][flips[index]%CODE_W] ^= 1'b1;
    cbr_tb.u_flash.preload_line(bank, psect, 2 * pair, cells[0]);
    cbr_tb.u_flash.preload_line(bank, psect, 2 * pair + 1, cells[1]);
  endfunction

  // Three flips in line 2k that the decoder cannot resolve
  function automatic void bch_flip_uncorrectable(input int bank, input int psect, input int pair);
    ref_pair_t       cells;
    ref_bch_result_t result;
    int              flips  [$];
    cells[0] = cbr_tb.u_flash.read_ideal(bank, psect, 2 * pair, int'(NOMINAL_REF_RESET));
    cells[1] = cbr_tb.u_flash.read_ideal(bank, psect, 2 * pair + 1, int'(NOMINAL_REF_RESET));
    for (int first = 3; first < CODE_W; first += 5) begin
      flips = '{first, (first + 41) % CODE_W, (first + 97) % CODE_W};
      foreach (flips[index]) cells[0][flips[index]] ^= 1'b1;
      result = ref_bch_decode(cells);
      foreach (flips[index]) cells[0][flips[index]] ^= 1'b1;
      if (result.uncorrectable) break;
    end
    cbr_tb.check(result.uncorrectable, $sformatf(
                 "uncorrectable pattern found for pair %0d of sector %0d", pair, psect));
    bch_flip_cells(bank, psect, pair, flips);
  endfunction

  // Record line of a given type, for the information block
  function automatic logic [127:0] bch_record(input int sequence_number,
                                              input logic [9:0] entries[SPARES], input bit bch);
    logic [127:0] record;
    record          = cbr_tb.ref_model.make_record(sequence_number, entries);
    record[127:124] = bch ? RECORD_TYPE_BCH : RECORD_TYPE;
    record[31:0]    = cbr_tb.ref_model.crc32(record[127:32]);
    return record;
  endfunction

  function automatic void bch_preload_record(input int bank, input int psect, input int slot,
                                             input int sequence_number,
                                             input logic [9:0] entries[SPARES], input bit bch);
    logic [CODE_W-1:0] codeword;
    codeword = cbr_tb.ref_model.encode(bch_record(sequence_number, entries, bch));
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      cbr_tb.u_flash.preload_line(bank, psect, LOG_SLOTS * copy + slot, codeword);
    end
  endfunction

  function automatic void bch_empty_table(output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
  endfunction

  // ---------------------------------------------------------------------------
  // Model views
  // ---------------------------------------------------------------------------
  // Mode of a bank from the record that the model's last boot_load chose,
  // SECDED without one. A boot rewrite copies the type, so this holds after
  // any rewrite too.
  function automatic bit bch_model_mode(input int bank);
    return cbr_tb.ref_model.bch_mode[bank];
  endfunction

  // Type of the record in a slot of an information sector, as voted
  function automatic logic [3:0] bch_slot_type(input int bank, input int psect, input int slot);
    cbr_ref_pkg::slot_result_t result;
    result = cbr_tb.ref_model.read_slot(bank, slot, psect);
    return result.accepted ? result.voted[127:124] : 4'h0;
  endfunction

  // The pair holding a line, read noise-free at the nominal code and decoded
  function automatic ref_bch_result_t bch_model_pair(input int bank, input int psect,
                                                     input int line);
    ref_pair_t pair;
    int        first;
    first   = line & ~1;
    pair[0] = cbr_tb.ref_model.read_cells(bank, psect, first, cbr_tb.ref_model.nominal_code(bank));
    pair[1] = cbr_tb.ref_model.read_cells(bank, psect, first + 1,
                                          cbr_tb.ref_model.nominal_code(bank));
    return ref_bch_decode(pair);
  endfunction

  // Program verify of one line against its half of the pair code: cells
  // that must be 0 and still read 1 at the program-verify code
  function automatic int bch_unverified(input int bank, input int psect, input int line,
                                        input logic [CODE_W-1:0] target);
    logic [CODE_W-1:0] cells;
    cells = cbr_tb.ref_model.read_cells(bank, psect, line, cbr_tb.ref_model.pv_code(bank));
    return $countones(~target & cells);
  endfunction

  // Blank check of one line against its half of the pair code
  function automatic bit bch_blank_ok(input int bank, input int psect, input int line,
                                      input logic [CODE_W-1:0] target);
    logic [CODE_W-1:0] cells;
    cells = cbr_tb.ref_model.read_cells(bank, psect, line, cbr_tb.ref_model.blank_code(bank));
    return (target & ~cells) == '0;
  endfunction

  // Pulses of one line's program loop with zero step spread: a masked cell
  // moves BCH_PROG_STEP per pulse, a stuck cell never moves, and the loop
  // stops at the pulse limit.
  function automatic int bch_predict_pulses(input int bank, input int psect, input int line,
                                            input logic [CODE_W-1:0] target,
                                            input logic [CODE_W-1:0] stuck, input int limit);
    real threshold;
    real verify_code;
    int  worst;
    int  pulses;
    verify_code = real'(cbr_tb.ref_model.pv_code(bank));
    worst       = 0;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      if (target[bit_index]) continue;
      threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
      if (threshold >= verify_code) continue;
      if (stuck[bit_index]) return limit;
      pulses = 0;
      while (threshold < verify_code && pulses < limit) begin
        threshold += BCH_PROG_STEP;
        pulses++;
      end
      if (pulses > worst) worst = pulses;
    end
    return worst;
  endfunction

  // ---------------------------------------------------------------------------
  // Pin monitors
  // ---------------------------------------------------------------------------
  // Program pulses by bank and macro line address, read strobes and HV
  // requests by bank
  int bch_line_pulses[NUM_BANKS][int];
  int bch_strobes    [NUM_BANKS];
  int bch_hv_rises   [NUM_BANKS];
  bit bch_prog_prev  [NUM_BANKS];
  bit bch_hv_prev    [NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.fm_prog_en[bank] === 1'b1 && !bch_prog_prev[bank]) begin
        bch_line_pulses[bank][int'(cbr_tb.fm_addr[bank])]++;
      end
      if (cbr_tb.fm_rd_strobe[bank] === 1'b1) bch_strobes[bank]++;
      if (cbr_tb.fm_hv_req[bank] === 1'b1 && !bch_hv_prev[bank]) bch_hv_rises[bank]++;
      bch_prog_prev[bank] = cbr_tb.fm_prog_en[bank] === 1'b1;
      bch_hv_prev[bank]   = cbr_tb.fm_hv_req[bank] === 1'b1;
    end
  end

  function automatic int bch_pulses_at(input int bank, input int psect, input int line);
    int key;
    key = (psect << 9) | line;
    return bch_line_pulses[bank].exists(key) ? bch_line_pulses[bank][key] : 0;
  endfunction

  function automatic void bch_clear_pulses();
    for (int bank = 0; bank < NUM_BANKS; bank++) bch_line_pulses[bank].delete();
  endfunction

  // ---------------------------------------------------------------------------
  // Program commands
  // ---------------------------------------------------------------------------
  typedef struct {
    int status;
    int pulses;
    int pulses_second;
    int unverified_second;
    int unverified_first;
  } bch_pe_seen_t;

  task automatic bch_program_start(input int bank, input int sector, input int line,
                                   input bch_data_t data, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), (32'(sector) << 16) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(cbr_regs_pkg::PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
      reg_write(pe_reg(BCH_PE_DATA_HI_OFFSET, bank) + 12'(4 * word), data[128+32*word+:32], tag);
    end
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank), cbr_regs_pkg::PE_CTRL_START_MASK, tag);
  endtask

  task automatic bch_erase_start(input int bank, input int sector, input string tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_ADDR_OFFSET, bank), 32'(sector) << 16, tag);
    reg_write(pe_reg(cbr_regs_pkg::PE_CTRL_OFFSET, bank),
              cbr_regs_pkg::PE_CTRL_START_MASK | cbr_regs_pkg::PE_CTRL_OP_MASK, tag);
  endtask

  // Waits for DONE, then reads PE_STATUS and PE_RESULT
  task automatic bch_pe_wait(input int bank, input int timeout, output bch_pe_seen_t seen,
                             input string tag);
    logic [31:0] status;
    logic [31:0] result;
    int          waited;
    waited = 0;
    do begin
      reg_read(pe_reg(cbr_regs_pkg::PE_STATUS_OFFSET, bank), status, tag);
      if (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
      waited += 34;
    end while (status[cbr_regs_pkg::PE_STATUS_DONE_LSB] !== 1'b1 && waited < timeout);
    cbr_tb.check(status[cbr_regs_pkg::PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
    reg_read(pe_reg(BCH_PE_RESULT_OFFSET, bank), result, {tag, " PE_RESULT"});
    seen.status = field(status, cbr_regs_pkg::PE_STATUS_STATUS_MASK,
                        cbr_regs_pkg::PE_STATUS_STATUS_LSB);
    seen.pulses = field(status, cbr_regs_pkg::PE_STATUS_PULSES_MASK,
                        cbr_regs_pkg::PE_STATUS_PULSES_LSB);
    seen.pulses_second     = int'(result[BCH_RESULT_PULSES_SECOND_LSB+:8]);
    seen.unverified_second = int'(result[BCH_RESULT_UNVERIFIED_SECOND_LSB+:8]);
    seen.unverified_first  = int'(result[BCH_RESULT_UNVERIFIED_FIRST_LSB+:8]);
  endtask

  function automatic void bch_check_pe(input bch_pe_seen_t seen, input bch_pe_seen_t expected,
                                       input string tag);
    cbr_tb.check_eq(seen.status, expected.status, {tag, " PE_STATUS.STATUS"});
    cbr_tb.check_eq(seen.pulses, expected.pulses, {tag, " PE_STATUS.PULSES"});
    cbr_tb.check_eq(seen.pulses_second, expected.pulses_second, {tag, " PE_RESULT.PULSES_SECOND"});
    cbr_tb.check_eq(seen.unverified_second, expected.unverified_second, {
                    tag, " PE_RESULT.UNVERIFIED_SECOND"});
    cbr_tb.check_eq(seen.unverified_first, expected.unverified_first, {
                    tag, " PE_RESULT.UNVERIFIED_FIRST"});
  endfunction

  // ---------------------------------------------------------------------------
  // Mode and host reads
  // ---------------------------------------------------------------------------
  task automatic bch_read_mode(input int bank, output bit use_bch, output bit store_bch,
                               input string tag);
    logic [31:0] value;
    reg_read(BCH_REC_MODE_OFFSET + 12'(bank) * cbr_regs_pkg::REC_STRIDE, value, {tag, " REC_MODE"});
    use_bch   = value[BCH_REC_MODE_USE_LSB];
    store_bch = value[BCH_REC_MODE_STORE_LSB];
  endtask

  task automatic bch_check_mode(input int bank, input bit expected_use, input bit expected_store,
                                input string tag);
    bit use_bch;
    bit store_bch;
    bch_read_mode(bank, use_bch, store_bch, tag);
    cbr_tb.check_eq(use_bch, expected_use, $sformatf("%s bank %0d REC_MODE.USE", tag, bank));
    cbr_tb.check_eq(store_bch, expected_store, $sformatf("%s bank %0d REC_MODE.STORE", tag, bank));
  endtask

  // The four words of one line through the host against the model's decode
  // of its pair, and against the data the test wrote when it is given.
  // Latency is not checked here.
  task automatic bch_host_line(input int bank, input int lsect, input int line,
                               input bit known, input bch_data_t written, input string tag);
    ref_bch_result_t expected;
    logic [31:0]     word;
    logic            resp;
    int              cycles;
    int              half;
    expected = bch_model_pair(bank, cbr_tb.ref_model.phys_sector(bank, lsect), line);
    half     = line & 1;
    if (known) begin
      cbr_tb.check(!expected.uncorrectable &&
                   ref_bch_data(expected.code) == written, $sformatf(
                   "%s model decodes %0d/%0d/%0d to the data written", tag, bank, lsect, line));
    end
    for (int index = 0; index < 4; index++) begin
      cbr_tb.u_ahb.read(host_addr(bank, lsect, line, index), 3'd2, word, resp, cycles);
      cbr_tb.check_eq(resp, expected.uncorrectable, $sformatf(
                      "%s resp %0d/%0d/%0d word %0d", tag, bank, lsect, line, index));
      if (!expected.uncorrectable) begin
        cbr_tb.check_eq(word, expected.code[half][32*index+:32], $sformatf(
                        "%s data %0d/%0d/%0d word %0d", tag, bank, lsect, line, index));
      end
    end
  endtask

  // ---------------------------------------------------------------------------
  // Relocation
  // ---------------------------------------------------------------------------
  typedef struct {
    int status;
    int spare;
    int retired;
    int fail_line;
  } bch_repair_seen_t;

  task automatic bch_repair_start(input int bank, input int lsect, input repair_mode_e mode,
                                  input int line, input bch_data_t data, input bit expect_refused,
                                  input string tag);
    logic        slverr;
    logic [31:0] word;
    for (int index = 0; index < 4; index++) begin
      reg_write(cbr_regs_pkg::REPAIR_DATA_OFFSET + 12'(4 * index), data[32*index+:32], tag);
      reg_write(BCH_REPAIR_DATA_HI_OFFSET + 12'(4 * index), data[128+32*index+:32], tag);
    end
    word = cbr_regs_pkg::REPAIR_CTRL_START_MASK
         | (32'(bank) << cbr_regs_pkg::REPAIR_CTRL_BANK_LSB)
         | (32'(lsect) << cbr_regs_pkg::REPAIR_CTRL_SECT_LSB)
         | (32'(mode) << cbr_regs_pkg::REPAIR_CTRL_MODE_LSB)
         | (32'(line) << cbr_regs_pkg::REPAIR_CTRL_LINE_LSB);
    cbr_tb.u_apb.write(cbr_regs_pkg::REPAIR_CTRL_OFFSET, word, 4'hF, slverr);
    cbr_tb.check_eq(slverr, expect_refused, {tag, expect_refused ? " start refused" : " start"});
  endtask

  task automatic bch_repair_wait(input int timeout, output bch_repair_seen_t seen,
                                 input string tag);
    logic [31:0] value;
    cbr_tb.disturb_repair_wait(value, tag, timeout);
    seen.status = field(value, cbr_regs_pkg::REPAIR_STATUS_STATUS_MASK,
                        cbr_regs_pkg::REPAIR_STATUS_STATUS_LSB);
    seen.spare = field(value, cbr_regs_pkg::REPAIR_STATUS_SPARE_MASK,
                       cbr_regs_pkg::REPAIR_STATUS_SPARE_LSB);
    seen.retired = field(value, cbr_regs_pkg::REPAIR_STATUS_RETIRED_MASK,
                         cbr_regs_pkg::REPAIR_STATUS_RETIRED_LSB);
    seen.fail_line = field(value, cbr_regs_pkg::REPAIR_STATUS_FAIL_LINE_MASK,
                           cbr_regs_pkg::REPAIR_STATUS_FAIL_LINE_LSB);
  endtask

  // The model learns of a commit by booting the record log from the cells
  function automatic void bch_model_commit(input int bank);
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
  endfunction

  // The written pairs of a logical sector and every eighth pair through the
  // host, against the model and the data written (erased elsewhere)
  task automatic bch_host_sector(input int bank, input int lsect, input bch_data_t written[int],
                                 input string tag);
    for (int pair = 0; pair < LINES / 2; pair++) begin
      if (!written.exists(pair) && pair % 8 != 0) continue;
      bch_host_line(bank, lsect, 2 * pair + (pair & 1), 1'b1,
                    written.exists(pair) ? written[pair] : {256{1'b1}}, tag);
      if (pair % 8 == 0) begin
        bch_host_line(bank, lsect, 2 * pair + 1 - (pair & 1), 1'b1,
                      written.exists(pair) ? written[pair] : {256{1'b1}}, tag);
      end
    end
  endtask
