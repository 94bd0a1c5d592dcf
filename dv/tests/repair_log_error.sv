// =============================================================================
// repair_log_error.sv : record error at the end of a relocation
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int SECTOR = 30;
  localparam int MAPPED_SECTOR = 200;
  localparam int USER_LINE = 5;
  localparam int BOOTS = 3;
  localparam real NOISE = 0.5;
  localparam int REPAIR_TIMEOUT = 2_000_000;
  localparam int PE_TIMEOUT = 200_000;
  localparam int STUCK_LINE = 300;
  localparam int STUCK_BIT = 5;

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

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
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
  // The logical sector of a spare that is not mapped carries no meaning.
  task automatic check_table(input int bank, input logic [9:0] expected[SPARES], input string tag);
    logic [31:0] value;
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_read(rec_reg(REC_SPARE_OFFSET, bank) + 12'(REC_SPARE_STEP * spare), value, tag);
      cbr_tb.check_eq(field(value, REC_SPARE_STATE_MASK, REC_SPARE_STATE_LSB), expected[spare][9:8],
                      $sformatf("%s REC_SPARE%0d state", tag, spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, REC_SPARE_LSECT_MASK, REC_SPARE_LSECT_LSB),
                        expected[spare][7:0], $sformatf("%s REC_SPARE%0d sector", tag, spare));
      end
      reg_read(CAM_ENTRY_OFFSET + 12'(CAM_ENTRY_STEP * (SPARES * bank + spare)), value, tag);
      cbr_tb.check_eq(value[CAM_ENTRY_VALID_LSB], expected[spare][9:8] == 2'd1, $sformatf(
                      "%s CAM entry %0d valid", tag, SPARES * bank + spare));
      if (expected[spare][9:8] == 2'd1) begin
        cbr_tb.check_eq(field(value, CAM_ENTRY_LSECT_MASK, CAM_ENTRY_LSECT_LSB),
                        expected[spare][7:0], $sformatf(
                        "%s CAM entry %0d sector", tag, SPARES * bank + spare));
      end
    end
  endtask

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
  // Sequence
  // ---------------------------------------------------------------------------
  // The record of the relocation gets the last slot, whose copy 2 runs out of
  // pulses on a stuck cell after copies 0 and 1 were programmed. The bank must then take
  // no user program or erase until reset (M6).
  initial begin
    logic           [       9:0] entries        [SPARES];
    logic           [       9:0] expected       [SPARES];
    line_t                       source         [ LINES];
    line_t                       user_data;
    logic           [CODE_W-1:0] codeword;
    logic           [      31:0] value;
    logic           [      31:0] status;
    repair_seen_t                seen;
    repair_status_e              predicted;
    int                          spare;
    int                          high_bit;
    bit                          record_written;
    logic           [CODE_W-1:0] cells;

    cbr_tb.begin_test("repair_log_error");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) user_data[32*word+:32] = $urandom();
    cbr_tb.preload_sector_random(BANK, SECTOR, 32'h3001);
    cbr_tb.preload_sector_random(BANK, spare_psect(0), 32'hC800);
    take_snapshot(BANK, SECTOR, source);

    // Log full but for its last slot, whose copy 2 fails. The write then
    // compacts, and a stuck cell of sector 265 fails the erase.
    for (int index = 0; index < SPARES; index++) entries[index] = '0;
    entries[0] = {2'd1, 8'(MAPPED_SECTOR)};
    for (int slot = 0; slot < LOG_SLOTS - 1; slot++)
    cbr_tb.preload_record(BANK, slot, slot + 1, entries);
    expected    = entries;
    expected[1] = {2'd1, 8'(SECTOR)};
    codeword    = cbr_tb.ref_model.record_codeword(LOG_SLOTS, expected);
    high_bit    = -1;
    for (int bit_index = 0; bit_index < CODE_W && high_bit < 0; bit_index++) begin
      if (!codeword[bit_index]) high_bit = bit_index;
    end
    cbr_tb.u_flash.stick_cell(BANK, PSECT_INFO_BASE, 2 * LOG_SLOTS + LOG_SLOTS - 1, high_bit, 90.0);
    cbr_tb.u_flash.stick_cell(BANK, PSECT_INFO_BASE + 1, STUCK_LINE, STUCK_BIT, 200.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(BANK), LOG_SLOTS - 1,
                    "model: last slot next");
    cells = cbr_tb.ref_model.read_cells(BANK, PSECT_INFO_BASE + 1, STUCK_LINE,
                                        cbr_tb.ref_model.ev_code(BANK));
    cbr_tb.check_eq(cells[STUCK_BIT], 1'b0, "model: stuck cell fails the erase verify");
    predicted = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(spare, 1, "model: spare 1");
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");

    start_repair(BANK, SECTOR, REPAIR_COPY, 0, '0, "repair");
    wait_repair(REPAIR_TIMEOUT, seen, "repair");
    cbr_tb.check_eq(seen.status, REPAIR_RECORD_ERROR, "repair status");
    reg_read(IRQ_RAW_OFFSET, value, "IRQ_RAW");
    cbr_tb.check_eq(value[IRQ_RAW_REPAIR_FAILED_LSB], 1'b1, "REPAIR_FAILED");
    cbr_tb.check_eq(value[IRQ_RAW_REPAIR_DONE_LSB], 1'b0, "no REPAIR_DONE");
    cbr_tb.check_eq(value[IRQ_RAW_RECORD_ERROR_LSB], 1'b1, "RECORD_ERROR");
    reg_read(rec_reg(REC_STATE_OFFSET, BANK), value, "REC_STATE");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b1, "REC_ERROR set");
    check_table(BANK, entries, "no swap without a commit");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, SECTOR, source, "sector before the reboot");

    // Refusals while the log is in doubt
    load_command(BANK, SECTOR, USER_LINE, user_data, "user program");
    reg_refused(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b0), "user program");
    reg_refused(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b1), "user erase");
    reg_refused(REPAIR_CTRL_OFFSET, repair_word(BANK, SECTOR + 1, REPAIR_COPY, 0), "repair start");
    load_command(1 - BANK, SECTOR, USER_LINE, user_data, "other bank program");
    reg_write(pe_reg(PE_CTRL_OFFSET, 1 - BANK), pe_start_word(1'b0), "other bank program");
    wait_pe_done(1 - BANK, PE_TIMEOUT, status, "other bank program");
    cbr_tb.check_eq(pe_code(status), PE_OK, "other bank program status");

    // Two good copies decide every noisy boot for the new mapping
    model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), spare_psect(1),
                    "model: torn last slot resolves to the new mapping");
    cbr_tb.u_flash.set_noise(NOISE);
    for (int boot = 1; boot <= BOOTS; boot++) begin
      cbr_tb.power_cycle();
      cbr_tb.wait_bank_ready();
      check_table(BANK, expected, $sformatf("boot %0d", boot));
      cbr_tb.check(cbr_tb.ref_model.boot_compact[BANK]
                   && !cbr_tb.ref_model.boot_compact_refused[BANK], $sformatf(
                   "boot %0d model: the whole record compacts into the stuck sector", boot));
      reg_read(rec_reg(REC_STATE_OFFSET, BANK), value, "REC_STATE");
      cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b1, $sformatf(
                      "boot %0d: rewrite into a full log fails", boot));
      reg_refused(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(1'b0), $sformatf(
                  "boot %0d user program", boot));
      cbr_tb.wait_banks_idle();
      check_sector(BANK, SECTOR, source, $sformatf("boot %0d", boot));
    end

    cbr_tb.finish();
  end

endmodule
