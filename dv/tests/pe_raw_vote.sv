// =============================================================================
// pe_raw_vote.sv : test-mode raw reads with votes and read noise
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam real NOISE_SIGMA = 0.5;
  localparam int NOISY_LINES = 40;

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

  task automatic reg_write_refused(input logic [11:0] addr, input logic [31:0] data,
                                   input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " write refused"});
  endtask

  task automatic reg_read_refused(input logic [11:0] addr, input string tag);
    logic [31:0] data;
    logic        slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " read refused"});
  endtask

  function automatic logic [31:0] raw_addr(input int bank, input int psect, input int line);
    return (32'(bank) << RAW_ADDR_BANK_LSB) | (32'(psect) << RAW_ADDR_SECT_LSB) | 32'(line);
  endfunction

  function automatic logic [1:0] votes_code(input int votes);
    return votes == 5 ? 2'(RAW_CTRL_VOTES_FIVE) : votes == 3 ? 2'(RAW_CTRL_VOTES_THREE)
                                                              : 2'(RAW_CTRL_VOTES_ONE);
  endfunction

  // ---------------------------------------------------------------------------
  // Macro reads, each with the data the macro delivered
  // ---------------------------------------------------------------------------
  // The data of a strobe is taken RD_WAIT edges after the edge that saw the
  // strobe, which is past the 25 ns access and before the next strobe of a
  // client spaced RD_WAIT + 1 cycles apart can clear it.
  longint unsigned              edge_count;
  longint unsigned              due_cycle  [$];
  int                           due_bank   [$];
  int                           due_psect  [$];
  int                           due_line   [$];
  int                           due_code   [$];
  logic            [CODE_W-1:0] seen_data  [$];
  int                           seen_psect [$];
  int                           seen_line  [$];
  int                           seen_code  [$];
  int                           seen_bank  [$];

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    edge_count++;
    while (due_cycle.size() > 0 && due_cycle[0] <= edge_count) begin
      seen_data.push_back(cbr_tb.fm_rdata[due_bank[0]]);
      seen_bank.push_back(due_bank[0]);
      seen_psect.push_back(due_psect[0]);
      seen_line.push_back(due_line[0]);
      seen_code.push_back(due_code[0]);
      void'(due_cycle.pop_front());
      void'(due_bank.pop_front());
      void'(due_psect.pop_front());
      void'(due_line.pop_front());
      void'(due_code.pop_front());
    end
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.fm_rd_strobe[bank] === 1'b1) begin
        address = maddr_t'(cbr_tb.fm_addr[bank]);
        due_cycle.push_back(edge_count + longint'(cbr_tb.ref_model.rd_wait));
        due_bank.push_back(bank);
        due_psect.push_back(int'(address.psect));
        due_line.push_back(int'(address.line));
        due_code.push_back(int'(cbr_tb.fm_ref_code[bank]));
      end
    end
  end

  function automatic void clear_seen();
    seen_data.delete();
    seen_bank.delete();
    seen_psect.delete();
    seen_line.delete();
    seen_code.delete();
  endfunction

  // ---------------------------------------------------------------------------
  // One raw read and its checks
  // ---------------------------------------------------------------------------
  typedef struct {
    logic [CODE_W-1:0] voted;
    logic [DATA_W-1:0] corrected;
    logic [31:0]       status;
  } raw_result_t;

  task automatic raw_read(input int bank, input int psect, input int line, input int code,
                          input int votes, output raw_result_t result, input string tag);
    logic [31:0] value;
    int          polls;
    reg_write(RAW_ADDR_OFFSET, raw_addr(bank, psect, line), tag);
    clear_seen();
    reg_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | (32'(votes_code(votes
              )) << RAW_CTRL_VOTES_LSB) | 32'(code), tag);
    polls = 0;
    do begin
      reg_read(RAW_STATUS_OFFSET, value, tag);
      polls++;
    end while (value[RAW_STATUS_DONE_LSB] !== 1'b1 && polls < 5000);
    cbr_tb.check(value[RAW_STATUS_DONE_LSB] === 1'b1, {tag, " raw read ended"});
    result.status = value;
    for (int word = 0; word < 5; word++) begin
      reg_read(RAW_DATA_OFFSET + 12'(4 * word), value, tag);
      if (word < 4) result.voted[32*word+:32] = value;
      else result.voted[DATA_W+:CHECK_W] = value[CHECK_W-1:0];
      if (word == 4) cbr_tb.check_eq(value[31:CHECK_W], '0, {tag, " RAW_DATA4 upper bits"});
    end
    for (int word = 0; word < 4; word++) begin
      reg_read(RAW_CORR_OFFSET + 12'(4 * word), value, tag);
      result.corrected[32*word+:32] = value;
    end
    cbr_tb.wait_cycles(2 * cbr_tb.ref_model.rd_wait);
  endtask

  // The voted word is the per-bit majority of the reads the macro delivered,
  // and the flags and corrected data follow from it through the code.
  function automatic void check_raw(input int bank, input int psect, input int line, input int code,
                                    input int votes, input raw_result_t result, input string tag);
    cbr_ref_pkg::decode_t              decoded;
    logic                 [CODE_W-1:0] majority;
    int                                ones;
    int                                reads;
    int                                strays;
    reads  = 0;
    strays = 0;
    for (int index = 0; index < seen_data.size(); index++) begin
      if (seen_bank[index] == bank && seen_psect[index] == psect && seen_line[index] == line
          && seen_code[index] == code) begin
        reads++;
      end else begin
        strays++;
      end
    end
    cbr_tb.check_eq(reads, votes, {tag, " macro reads"});
    cbr_tb.check_eq(strays, 0, {tag, " no other macro read"});
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      ones = 0;
      for (int index = 0; index < seen_data.size(); index++) begin
        if (seen_data[index][bit_index] === 1'b1) ones++;
      end
      majority[bit_index] = 2 * ones > seen_data.size();
    end
    if (reads == votes) cbr_tb.check_eq(result.voted, majority, {tag, " voted word"});
    decoded = cbr_tb.ref_model.decode(result.voted);
    cbr_tb.check_eq(result.corrected, decoded.data, {tag, " corrected data"});
    cbr_tb.check_eq(result.status[RAW_STATUS_SINGLE_LSB], decoded.single, {tag, " SINGLE"});
    cbr_tb.check_eq(result.status[RAW_STATUS_DOUBLE_LSB], decoded.double_error, {tag, " DOUBLE"});
    cbr_tb.check_eq((result.status & RAW_STATUS_SYNDROME_MASK) >> RAW_STATUS_SYNDROME_LSB,
                    32'(decoded.syndrome), {tag, " SYNDROME"});
    cbr_tb.check_eq((result.status & RAW_STATUS_STATUS_MASK) >> RAW_STATUS_STATUS_LSB,
                    RAW_STATUS_STATUS_OK, {tag, " STATUS"});
    cbr_tb.check_eq(result.status[RAW_STATUS_BUSY_LSB], 1'b0, {tag, " BUSY low"});
  endfunction

  // Noise-free read: the voted word is the ideal read at the code.
  task automatic exact_read(input int bank, input int psect, input int line, input int code,
                            input int votes, input string tag);
    raw_result_t result;
    raw_read(bank, psect, line, code, votes, result, tag);
    check_raw(bank, psect, line, code, votes, result, tag);
    cbr_tb.check_eq(result.voted, cbr_tb.u_flash.read_ideal(bank, psect, line, code), {
                    tag, " ideal cells"});
  endtask

  // Cells whose threshold lies within reach of the noise at a code
  function automatic logic [CODE_W-1:0] near_cells(input int bank, input int psect, input int line,
                                                   input int code);
    logic [CODE_W-1:0] near;
    real               distance;
    for (int bit_index = 0; bit_index < CODE_W; bit_index++) begin
      distance = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index) - real'(code);
      if (distance < 0.0) distance = -distance;
      near[bit_index] = distance < 6.0 * NOISE_SIGMA;
    end
    return near;
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    raw_result_t              result;
    logic        [DATA_W-1:0] data;
    logic        [DATA_W-1:0] inverse;
    logic        [CODE_W-1:0] codeword;
    logic        [CODE_W-1:0] near;
    logic        [CODE_W-1:0] ideal;
    logic        [      31:0] value;
    int                       codes          [5] = '{128, 100, 112, 150, 90};
    int                       misses         [6];
    int                       near_total;
    int                       strobes_before;

    cbr_tb.begin_test("pe_raw_vote");
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.preload_sector_random(0, 20, 32'h2020);
    cbr_tb.preload_sector_random(1, 21, 32'h2121);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    cbr_tb.u_flash.preload_line(0, PSECT_SPARE_BASE + 5, 9, cbr_tb.ref_model.encode(data));
    inverse = ~data;
    cbr_tb.u_flash.preload_line(1, PSECT_INFO_BASE, 700 - LINES, cbr_tb.ref_model.encode(inverse));
    cbr_tb.u_flash.preload_line(0, PSECT_LAST, 511, cbr_tb.ref_model.encode(
                                data ^ {4{32'h0F0F_F0F0}}));
    codeword = cbr_tb.ref_model.encode(data);
    codeword[33] = ~codeword[33];
    cbr_tb.u_flash.preload_line(0, 20, 100, codeword);
    codeword[90] = ~codeword[90];
    cbr_tb.u_flash.preload_line(0, 20, 101, codeword);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();

    // Refused outside test mode, with no macro access
    strobes_before = cbr_tb.u_flash.reads[0] + cbr_tb.u_flash.reads[1];
    reg_read_refused(RAW_ADDR_OFFSET, "RAW_ADDR outside test mode");
    reg_write_refused(RAW_ADDR_OFFSET, raw_addr(0, 20, 3), "RAW_ADDR outside test mode");
    reg_write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "RAW_CTRL outside test mode");
    reg_read_refused(RAW_STATUS_OFFSET, "RAW_STATUS outside test mode");
    reg_read_refused(RAW_DATA_OFFSET, "RAW_DATA0 outside test mode");
    reg_read_refused(RAW_CORR_OFFSET + 12'd12, "RAW_CORR3 outside test mode");
    cbr_tb.wait_cycles(40);
    cbr_tb.check_eq(cbr_tb.u_flash.reads[0] + cbr_tb.u_flash.reads[1], strobes_before,
                    "refused raw read made no macro access");

    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test mode");

    // Noise-free reads at several codes and votes, both banks
    foreach (codes[index]) begin
      exact_read(0, 20, 3 + index, codes[index], 1, $sformatf(
                 "bank 0 code %0d votes 1", codes[index]));
      exact_read(1, 21, 40 + index, codes[index], 3, $sformatf(
                 "bank 1 code %0d votes 3", codes[index]));
      exact_read(0, 20, 80 + index, codes[index], 5, $sformatf(
                 "bank 0 code %0d votes 5", codes[index]));
    end

    // Decoder flags of the raw path
    exact_read(0, 20, 100, 128, 1, "single error line");
    exact_read(0, 20, 101, 128, 3, "double error line");

    // Spare, information block and reserved information sector
    raw_read(0, PSECT_SPARE_BASE + 5, 9, 128, 1, result, "spare 5");
    check_raw(0, PSECT_SPARE_BASE + 5, 9, 128, 1, result, "spare 5");
    cbr_tb.check_eq(result.corrected, data, "spare 5 data");
    raw_read(1, PSECT_INFO_BASE, 700 - LINES, 128, 5, result, "information block");
    check_raw(1, PSECT_INFO_BASE, 700 - LINES, 128, 5, result, "information block");
    cbr_tb.check_eq(result.corrected, inverse, "information block data");
    raw_read(0, PSECT_LAST, 511, 128, 3, result, "sector 265");
    check_raw(0, PSECT_LAST, 511, 128, 3, result, "sector 265");
    cbr_tb.check_eq(result.corrected, data ^ {4{32'h0F0F_F0F0}}, "sector 265 data");
    exact_read(1, PSECT_INFO_BASE, 3, 120, 1, "blank information slot");

    // Refused starts: reserved vote code, sector past 265, raw read in flight
    reg_write(RAW_ADDR_OFFSET, raw_addr(0, 20, 3), "RAW_ADDR");
    reg_write_refused(RAW_CTRL_OFFSET,
                      RAW_CTRL_START_MASK | (32'd3 << RAW_CTRL_VOTES_LSB) | 32'd128, "VOTES 3");
    reg_write(RAW_ADDR_OFFSET, raw_addr(0, PSECT_LAST + 1, 3), "RAW_ADDR sector 266");
    reg_write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "sector 266");
    reg_write(RAW_ADDR_OFFSET, raw_addr(1, 511, 0), "RAW_ADDR sector 511");
    reg_write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "sector 511");
    reg_write(RAW_ADDR_OFFSET, raw_addr(0, 20, 3), "RAW_ADDR");
    reg_write(RAW_CTRL_OFFSET,
              RAW_CTRL_START_MASK | (32'(RAW_CTRL_VOTES_FIVE) << RAW_CTRL_VOTES_LSB) | 32'd90,
              "start of a five-vote read");
    reg_write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "start while busy");
    reg_read(STATUS_OFFSET, value, "STATUS");
    cbr_tb.check_eq(value[STATUS_RAW_BUSY_LSB], 1'b1, "STATUS RAW_BUSY during the read");
    do
    reg_read(RAW_STATUS_OFFSET, value, "RAW_STATUS");
    while (value[RAW_STATUS_DONE_LSB] !== 1'b1);
    reg_read(RAW_CTRL_OFFSET, value, "RAW_CTRL after the refusal");
    cbr_tb.check_eq(value & RAW_CTRL_REF_MASK, 32'd90, "refused start left REF");

    // Read noise: far cells exact, near cells settled by the vote
    cbr_tb.u_flash.set_noise(NOISE_SIGMA);
    for (int votes = 1; votes <= 5; votes++) misses[votes] = 0;
    near_total = 0;
    for (int line = 0; line < NOISY_LINES; line++) begin
      for (int votes = 1; votes <= 5; votes += 2) begin
        int bank;
        int psect;
        int code;
        bank  = line % 2;
        psect = bank == 0 ? 130 : 131;
        code  = 88 + (line % 3) - 1;
        raw_read(bank, psect, line, code, votes, result, $sformatf(
                 "noisy line %0d votes %0d", line, votes));
        check_raw(bank, psect, line, code, votes, result, $sformatf(
                  "noisy line %0d votes %0d", line, votes));
        near  = near_cells(bank, psect, line, code);
        ideal = cbr_tb.u_flash.read_ideal(bank, psect, line, code);
        cbr_tb.check_eq(result.voted & ~near, ideal & ~near, $sformatf(
                        "noisy line %0d votes %0d far cells", line, votes));
        misses[votes] += $countones((result.voted ^ ideal) & near);
        if (votes == 1) near_total += $countones(near);
      end
    end
    cbr_tb.note($sformatf(
                "near cells %0d, disagreeing with the noise-free read: %0d (1 vote), %0d (3), %0d (5)",
                near_total,
                misses[1],
                misses[3],
                misses[5]
                ));
    cbr_tb.measure("raw_vote_near_cells", near_total);
    cbr_tb.measure("raw_vote_misses_1", misses[1]);
    cbr_tb.measure("raw_vote_misses_5", misses[5]);
    cbr_tb.check(misses[1] > 0, "noise reached some near cells");
    cbr_tb.check(misses[5] < misses[1], "five votes agree with the noise-free read more often");

    // Noise on programmed lines at a verify code
    for (int line = 0; line < 6; line++) begin
      raw_read(0, 20, 200 + line, 150 + line % 3, 5, result, $sformatf("programmed line %0d", line
               ));
      check_raw(0, 20, 200 + line, 150 + line % 3, 5, result, $sformatf("programmed line %0d", line
                ));
      near  = near_cells(0, 20, 200 + line, 150 + line % 3);
      ideal = cbr_tb.u_flash.read_ideal(0, 20, 200 + line, 150 + line % 3);
      cbr_tb.check_eq(result.voted & ~near, ideal & ~near, $sformatf(
                      "programmed line %0d far cells", line));
    end
    cbr_tb.u_flash.set_noise(0.0);

    // Locked: test mode left and every raw register refused
    reg_write(TEST_LOCK_OFFSET, TEST_LOCK_LOCK_MASK, "TEST_LOCK");
    reg_write_refused(TEST_CTRL_OFFSET, TEST_KEY, "key while locked");
    strobes_before = cbr_tb.u_flash.reads[0] + cbr_tb.u_flash.reads[1];
    reg_read_refused(RAW_ADDR_OFFSET, "RAW_ADDR while locked");
    reg_write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "RAW_CTRL while locked");
    reg_read_refused(RAW_DATA_OFFSET + 12'd16, "RAW_DATA4 while locked");
    cbr_tb.wait_cycles(40);
    cbr_tb.check_eq(cbr_tb.u_flash.reads[0] + cbr_tb.u_flash.reads[1], strobes_before,
                    "no macro access while locked");

    cbr_tb.finish();
  end

endmodule
