// =============================================================================
// repair_reset.sv : power loss during the copy and the record write
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 70;
  localparam int USER_LINE = 500;
  localparam int CUT_LINES = 200;
  localparam int MAX_CUTS = 24;
  localparam int BOOTS = 4;
  localparam int CI_CUT_STRIDE = 7;
  localparam int CI_BOOTS = 2;
  localparam int CI_WRITTEN_LINES = 256;
  localparam real NOISE = 0.5;
  localparam real BLANK_CHECK_EDGE = 120.2;
  localparam int REPAIR_TIMEOUT = 2_000_000;
  localparam int PE_TIMEOUT = 200_000;

  line_t source      [    LINES];

  // ---------------------------------------------------------------------------
  // Macro activity by physical sector
  // ---------------------------------------------------------------------------
  int    erase_starts[NUM_BANKS] [PSECT_LAST+1];
  int    prog_starts [NUM_BANKS] [PSECT_LAST+1];
  int    strobes     [NUM_BANKS] [PSECT_LAST+1];
  bit    prog_on     [NUM_BANKS];
  bit    erase_on    [NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      address = maddr_t'(cbr_tb.fm_addr[bank]);
      if (!$isunknown(address) && int'(address.psect) <= PSECT_LAST) begin
        if (cbr_tb.fm_prog_en[bank] === 1'b1 && !prog_on[bank]) prog_starts[bank][address.psect]++;
        if (cbr_tb.fm_erase_en[bank] === 1'b1 && !erase_on[bank]) begin
          erase_starts[bank][address.psect]++;
        end
        if (cbr_tb.fm_rd_strobe[bank] === 1'b1) strobes[bank][address.psect]++;
      end
      prog_on[bank]  = cbr_tb.fm_prog_en[bank] === 1'b1;
      erase_on[bank] = cbr_tb.fm_erase_en[bank] === 1'b1;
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

  function automatic int field(input logic [31:0] value, input logic [31:0] mask, input int lsb);
    return int'((value & mask) >> lsb);
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Program and erase commands
  // ---------------------------------------------------------------------------
  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [31:0] pe_start_word(input bit erase);
    return PE_CTRL_START_MASK | (erase ? PE_CTRL_OP_MASK : 32'd0);
  endfunction

  task automatic load_command(input int bank, input int sector, input int line, input line_t data,
                              input string tag);
    reg_write(pe_reg(PE_ADDR_OFFSET, bank), (32'(sector) << PE_ADDR_SECT_LSB) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(PE_DATA_OFFSET, bank) + 12'(PE_DATA_STEP * word), data[32*word+:32], tag);
    end
  endtask

  task automatic wait_pe_done(input int bank, input int timeout, output logic [31:0] status,
                              input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, bank), status, tag);
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(32);
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < timeout);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  function automatic int pe_code(input logic [31:0] status);
    return field(status, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB);
  endfunction

  // ---------------------------------------------------------------------------
  // Repair command and result
  // ---------------------------------------------------------------------------
  typedef struct {
    bit             busy;
    bit             done;
    repair_status_e status;
    int             retired;
    int             spare;
    int             fail_line;
  } repair_seen_t;

  function automatic logic [31:0] repair_word(input int bank, input int sector,
                                              input repair_mode_e mode, input int line);
    return REPAIR_CTRL_START_MASK | (32'(bank) << REPAIR_CTRL_BANK_LSB)
         | (32'(sector) << REPAIR_CTRL_SECT_LSB) | (32'(mode) << REPAIR_CTRL_MODE_LSB)
         | (32'(line) << REPAIR_CTRL_LINE_LSB);
  endfunction

  task automatic start_repair(input int bank, input int sector, input repair_mode_e mode,
                              input int line, input line_t data, input string tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(REPAIR_DATA_OFFSET + 12'(REPAIR_DATA_STEP * word), data[32*word+:32], tag);
    end
    reg_write(REPAIR_CTRL_OFFSET, repair_word(bank, sector, mode, line), {tag, " start"});
  endtask

  task automatic read_repair(output repair_seen_t seen, input string tag);
    logic [31:0] value;
    reg_read(REPAIR_STATUS_OFFSET, value, tag);
    seen.busy = value[REPAIR_STATUS_BUSY_LSB];
    seen.done = value[REPAIR_STATUS_DONE_LSB];
    seen.status =
        repair_status_e'(field(value, REPAIR_STATUS_STATUS_MASK, REPAIR_STATUS_STATUS_LSB));
    seen.retired = field(value, REPAIR_STATUS_RETIRED_MASK, REPAIR_STATUS_RETIRED_LSB);
    seen.spare = field(value, REPAIR_STATUS_SPARE_MASK, REPAIR_STATUS_SPARE_LSB);
    seen.fail_line = field(value, REPAIR_STATUS_FAIL_LINE_MASK, REPAIR_STATUS_FAIL_LINE_LSB);
  endtask

  task automatic wait_repair(input int timeout, output repair_seen_t seen, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      read_repair(seen, tag);
      if (!seen.done) cbr_tb.wait_cycles(64);
    end while (!seen.done && cbr_tb.cycle - start < timeout);
    cbr_tb.check(seen.done && !seen.busy, $sformatf("%s ended within %0d cycles", tag, timeout));
  endtask

  // ---------------------------------------------------------------------------
  // Spare table, CAM and sector data
  // ---------------------------------------------------------------------------
  // Corrected data of every line of a physical sector, read from the cells
  function automatic void take_snapshot(input int bank, input int psect,
                                        output line_t lines[LINES]);
    cbr_ref_pkg::decode_t result;
    for (int line = 0; line < LINES; line++) begin
      result = cbr_tb.ref_model.decode(
          cbr_tb.ref_model.read_cells(bank, psect, line, cbr_tb.ref_model.nominal_ref));
      lines[line] = result.data;
    end
  endfunction

  // One host read of every line, rotating through the words. Each word must
  // equal the expected data and the model's prediction from the sector that
  // its own boot of the record log maps.
  task automatic check_sector(input int bank, input int sector, input line_t expected[LINES],
                              input string tag);
    cbr_ref_pkg::host_result_t        predicted;
    logic                      [31:0] addr;
    logic                      [31:0] data;
    logic                             resp;
    int                               cycles;
    int                               wrong;
    wrong = 0;
    for (int line = 0; line < LINES; line++) begin
      addr      = host_addr(bank, sector, line, line % 4);
      predicted = cbr_tb.ref_model.host_read(addr);
      cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
      if (resp !== 1'b0 || data !== expected[line][32*(line%4)+:32]
          || predicted.resp !== 1'b0 || predicted.data !== data) begin
        wrong++;
        if (wrong <= 4) begin
          cbr_tb.note($sformatf(
                      "%s @%h: resp %b data %h, model resp %b data %h, expected %h",
                      tag,
                      addr,
                      resp,
                      data,
                      predicted.resp,
                      predicted.data,
                      expected[line][32*(line%4)+:32]
                      ));
        end
      end
    end
    cbr_tb.check_eq(wrong, 0, {tag, ": lines that differ"});
  endtask

  // The model learns of a commit by booting the record log from the cells.
  function automatic void model_commit(input int bank);
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
  endfunction

  // ---------------------------------------------------------------------------
  // Record pulses of the bank with the copy they write
  // ---------------------------------------------------------------------------
  int record_pulses;
  int record_copy;
  bit record_on;

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    address = maddr_t'(cbr_tb.fm_addr[BANK]);
    if (cbr_tb.fm_prog_en[BANK] === 1'b1 && !record_on && int'(address.psect) == PSECT_INFO_BASE)
    begin
      record_pulses++;
      record_copy = int'(address.line) / LOG_SLOTS;
    end
    record_on = cbr_tb.fm_prog_en[BANK] === 1'b1;
  end

  // Mapping of the sector as the design shows it: -1 for none, else the spare
  task automatic read_mapping(output int spare, input string tag);
    logic [31:0] value;
    spare = -1;
    for (int index = 0; index < SPARES; index++) begin
      reg_read(CAM_ENTRY_OFFSET + 12'(CAM_ENTRY_STEP * (SPARES * BANK + index)), value, tag);
      if (value[CAM_ENTRY_VALID_LSB] && field(
              value, CAM_ENTRY_LSECT_MASK, CAM_ENTRY_LSECT_LSB
          ) == SECTOR) begin
        spare = index;
      end
    end
  endtask

  task automatic fresh_start(input string tag);
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.u_flash.preload_sector_erased(BANK, PSECT_INFO_BASE);
    cbr_tb.u_flash.preload_sector_erased(BANK, spare_psect(0));
    cbr_tb.u_flash.preload_line(BANK, SECTOR, USER_LINE, {CODE_W{1'b1}});
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.note(tag);
  endtask

  // Several boots with read noise. The mapping must be old or new, the same
  // on every boot, agree with the model once the first boot has made the log
  // final, and carry a program made after the first boot (M4).
  task automatic noisy_boots(input bit allow_new, input string tag);
    line_t        expected  [LINES];
    line_t        user_data;
    logic  [31:0] status;
    int           first;
    int           spare;
    expected = source;
    for (int word = 0; word < 4; word++) user_data[32*word+:32] = $urandom();
    cbr_tb.u_flash.set_noise(NOISE);
    for (int boot = 1; boot <= cbr_tb.tb_length(CI_BOOTS, BOOTS); boot++) begin
      cbr_tb.power_cycle();
      cbr_tb.wait_bank_ready();
      cbr_tb.wait_banks_idle();
      read_mapping(spare, $sformatf("%s boot %0d", tag, boot));
      if (boot == 1) begin
        first = spare;
        cbr_tb.check(spare == -1 || (allow_new && spare == 0), $sformatf(
                     "%s boot 1: old or new mapping (spare %0d)", tag, spare));
        model_commit(BANK);
        cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR),
                        spare < 0 ? SECTOR : spare_psect(spare), {tag, " model agrees after boot 1"
                        });
        load_command(BANK, SECTOR, USER_LINE, user_data, {tag, " user program"});
        reg_write(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b0), {tag, " user program"});
        wait_pe_done(BANK, PE_TIMEOUT, status, {tag, " user program"});
        cbr_tb.check_eq(pe_code(status), PE_OK, {tag, " user program status"});
        expected[USER_LINE] = user_data;
      end else begin
        cbr_tb.check_eq(spare, first, $sformatf("%s boot %0d: same mapping", tag, boot));
        cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR),
                        spare < 0 ? SECTOR : spare_psect(spare), $sformatf(
                        "%s boot %0d: model agrees", tag, boot));
      end
      check_sector(BANK, SECTOR, expected, $sformatf("%s boot %0d", tag, boot));
    end
    cbr_tb.u_flash.set_noise(0.0);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic         [       9:0] entries    [SPARES];
    logic         [CODE_W-1:0] common;
    repair_seen_t              seen;
    int                        torn_bit;
    int                        cut;
    int                        copy;
    int                        spare;
    int                        lines_done;
    int                        waited;
    bit                        completed;
    int                        stride;
    int                        cuts;

    cbr_tb.begin_test("repair_reset");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h7001);
    cbr_tb.ci_erase_tail(BANK, SECTOR, CI_WRITTEN_LINES);
    cbr_tb.u_flash.preload_line(BANK, SECTOR, USER_LINE, {CODE_W{1'b1}});
    take_snapshot(BANK, SECTOR, source);

    // Power cut during the copy: no record, old mapping, data intact
    fresh_start("cut during the copy");
    lines_done = prog_starts[BANK][spare_psect(0)];
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
    waited = 0;
    while (prog_starts[BANK][spare_psect(
        0
    )] - lines_done < CUT_LINES && waited < REPAIR_TIMEOUT) begin
      cbr_tb.wait_cycles(16);
      waited += 16;
    end
    cbr_tb.check(record_pulses == 0, "cut lands before the record");
    cbr_tb.power_cycle();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    read_repair(seen, "REPAIR_STATUS after the cut");
    cbr_tb.check(!seen.busy && !seen.done, "engine idle after the reset");
    read_mapping(spare, "after the cut");
    cbr_tb.check_eq(spare, -1, "old mapping after a cut in the copy");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), SECTOR, "model: old mapping");
    check_sector(BANK, SECTOR, source, "after the cut in the copy");
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair after the cut");
    wait_repair(REPAIR_TIMEOUT, seen, "repair after the cut");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "repair after the cut status");
    cbr_tb.check_eq(seen.spare, 0, "partly copied spare used again");
    model_commit(BANK);
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "after the repeated repair");

    // Power cut in each pulse of the record write, or in every seventh one
    // from the first at CI length
    completed = 1'b0;
    stride    = cbr_tb.tb_length(CI_CUT_STRIDE, 1);
    cuts      = 0;
    for (cut = 1; cut <= MAX_CUTS && !completed; cut += stride) begin
      fresh_start($sformatf("cut in record pulse %0d", cut));
      record_pulses = 0;
      start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
      waited = 0;
      do begin
        read_repair(seen, "REPAIR_STATUS");
        waited += 2;
      end while (record_pulses < cut && !seen.done && waited < REPAIR_TIMEOUT);
      if (record_pulses < cut) begin
        cbr_tb.check(seen.done && seen.status == REPAIR_OK, "uncut repair ends OK");
        cbr_tb.note($sformatf("record write took %0d pulses", record_pulses));
        completed = 1'b1;
        break;
      end
      copy = record_copy;
      cbr_tb.wait_cycles(20);
      cbr_tb.note($sformatf("power cut in record pulse %0d (copy %0d)", cut, copy));
      noisy_boots(copy != 0, $sformatf("cut %0d copy %0d", cut, copy));
      cuts++;
    end
    cbr_tb.check(completed, $sformatf("record write cut at every pulse of stride %0d", stride));
    cbr_tb.measure("repair_reset_record_cuts", cuts);

    // A torn slot that reads blank on some boots lies below the next record.
    // A cut this early can leave every cell under the blank-check code, so
    // one cell is placed just above it (M5).
    fresh_start("torn slot below a record");
    record_pulses = 0;
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
    waited = 0;
    while (record_pulses < 1 && waited < REPAIR_TIMEOUT) begin
      cbr_tb.wait_cycles(1);
      waited++;
    end
    cbr_tb.wait_cycles(3);
    cbr_tb.u_flash.power_loss();

    // The cell stays 1 in every record that slot 0 may be asked to hold
    for (int index = 0; index < SPARES; index++) entries[index] = '0;
    common = cbr_tb.ref_model.record_codeword(1, entries);
    entries[0] = {2'd1, 8'(SECTOR)};
    common = common & cbr_tb.ref_model.record_codeword(1, entries) &
        cbr_tb.ref_model.record_codeword(2, entries);
    torn_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && torn_bit < 0; bit_index++) begin
      if (common[bit_index]) torn_bit = bit_index;
    end
    cbr_tb.u_flash.force_threshold(BANK, PSECT_INFO_BASE, 0, torn_bit, BLANK_CHECK_EDGE);
    cbr_tb.u_flash.set_noise(NOISE);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    read_mapping(spare, "after the early cut");
    cbr_tb.check_eq(spare, -1, "old mapping after a cut in copy 0");
    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair over the torn slot");
    wait_repair(REPAIR_TIMEOUT, seen, "repair over the torn slot");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "repair over the torn slot status");
    for (int boot = 1; boot <= cbr_tb.tb_length(CI_BOOTS, BOOTS); boot++) begin
      cbr_tb.power_cycle();
      cbr_tb.wait_bank_ready();
      read_mapping(spare, $sformatf("torn slot boot %0d", boot));
      cbr_tb.check_eq(spare, 0, $sformatf("torn slot boot %0d: new mapping", boot));
    end
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "over the torn slot");

    cbr_tb.finish();
  end

endmodule
