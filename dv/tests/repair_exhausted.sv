// =============================================================================
// repair_exhausted.sv : relocation after exhausted erase and program commands
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 1;
  localparam int ERASE_SECTOR = 80;
  localparam int AUTO_ERASE_SECTOR = 81;
  localparam int PROGRAM_SECTOR = 82;
  localparam int AUTO_PROGRAM_SECTOR = 83;
  localparam int STUCK_LINE = 9;
  localparam int PATCH_LINE = 33;
  localparam int ERASE_LIMIT = 4;
  localparam int REPAIR_TIMEOUT = 2_000_000;
  localparam int PE_TIMEOUT = 400_000;

  // ---------------------------------------------------------------------------
  // Macro activity by physical sector
  // ---------------------------------------------------------------------------
  int erase_starts[NUM_BANKS] [PSECT_LAST+1];
  int prog_starts [NUM_BANKS] [PSECT_LAST+1];
  int strobes     [NUM_BANKS] [PSECT_LAST+1];
  bit prog_on     [NUM_BANKS];
  bit erase_on    [NUM_BANKS];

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

  // Two programmed cells of one line that no erase can move
  function automatic void stick_pair(input int sector);
    cbr_tb.u_flash.stick_cell(BANK, sector, STUCK_LINE, 7, 130.0);
    cbr_tb.u_flash.stick_cell(BANK, sector, STUCK_LINE, 8, 130.0);
  endfunction

  // One target-0 cell of the patch line that no program can move
  function automatic void stick_target(input int sector, input line_t data);
    logic [CODE_W-1:0] target;
    int                stuck_bit;
    target    = cbr_tb.ref_model.encode(data);
    stuck_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && stuck_bit < 0; bit_index++) begin
      if (!target[bit_index]) stuck_bit = bit_index;
    end
    cbr_tb.u_flash.preload_line(BANK, sector, PATCH_LINE, {CODE_W{1'b1}});
    cbr_tb.u_flash.stick_cell(BANK, sector, PATCH_LINE, stuck_bit, 100.0);
  endfunction

  task automatic check_candidate(input int sector, input int kind, input int line,
                                 input string tag);
    logic [31:0] value;
    reg_read(pe_reg(PE_CAND_OFFSET, BANK), value, tag);
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, {tag, " candidate valid"});
    cbr_tb.check_eq(field(value, PE_CAND_LSECT_MASK, PE_CAND_LSECT_LSB), sector, {
                    tag, " candidate sector"});
    cbr_tb.check_eq(field(value, PE_CAND_KIND_MASK, PE_CAND_KIND_LSB), kind, {tag, " candidate kind"
                    });
    cbr_tb.check_eq(field(value, PE_CAND_LINE_MASK, PE_CAND_LINE_LSB), line, {tag, " candidate line"
                    });
  endtask

  task automatic check_command(input int sector, input repair_mode_e mode, input int line,
                               input bit auto_issued, input string tag);
    logic [31:0] value;
    reg_read(REPAIR_CMD_OFFSET, value, tag);
    cbr_tb.check_eq(field(value, REPAIR_CMD_SECT_MASK, REPAIR_CMD_SECT_LSB), sector, {
                    tag, " REPAIR_CMD sector"});
    cbr_tb.check_eq(field(value, REPAIR_CMD_BANK_MASK, REPAIR_CMD_BANK_LSB), BANK, {
                    tag, " REPAIR_CMD bank"});
    cbr_tb.check_eq(field(value, REPAIR_CMD_MODE_MASK, REPAIR_CMD_MODE_LSB), mode, {
                    tag, " REPAIR_CMD mode"});
    cbr_tb.check_eq(value[REPAIR_CMD_AUTO_LSB], auto_issued, {tag, " REPAIR_CMD auto"});
    if (mode == REPAIR_PATCH) begin
      cbr_tb.check_eq(field(value, REPAIR_CMD_LINE_MASK, REPAIR_CMD_LINE_LSB), line, {
                      tag, " REPAIR_CMD line"});
    end
  endtask

  task automatic run_command(input int sector, input int line, input line_t data, input bit erase,
                             input string tag);
    logic [31:0] status;
    load_command(BANK, sector, line, data, tag);
    reg_write(pe_reg(PE_CTRL_OFFSET, BANK), pe_start_word(erase), tag);
    wait_pe_done(BANK, PE_TIMEOUT, status, tag);
    cbr_tb.check_eq(pe_code(status), PE_EXHAUSTED, {tag, " ends EXHAUSTED"});
  endtask

  // Waits for a repair issued by the register block on its own
  task automatic wait_auto_repair(output repair_seen_t seen, input string tag);
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      read_repair(seen, tag);
      if (!seen.busy && !seen.done) cbr_tb.wait_cycles(16);
    end while (!seen.busy && !seen.done && cbr_tb.cycle - start < 10_000);
    cbr_tb.check(seen.busy || seen.done, {tag, " issued from the candidate"});
    wait_repair(REPAIR_TIMEOUT, seen, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic                 [ 9:0] expected       [SPARES];
    line_t                       erased         [ LINES];
    line_t                       source         [ LINES];
    line_t                       patch_data;
    line_t                       auto_data;
    logic                 [31:0] value;
    cbr_ref_pkg::decode_t        result;
    repair_seen_t                seen;
    repair_status_e              predicted;
    int                          spare;
    int                          source_reads;
    bit                          record_written;

    cbr_tb.begin_test("repair_exhausted");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) begin
      patch_data[32*word+:32] = $urandom();
      auto_data[32*word+:32]  = $urandom();
    end
    for (int line = 0; line < LINES; line++) erased[line] = '1;
    cbr_tb.preload_sector_random(BANK, ERASE_SECTOR, 32'h8001);
    cbr_tb.ci_erase_tail(BANK, ERASE_SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, AUTO_ERASE_SECTOR, 32'h8101);
    cbr_tb.ci_erase_tail(BANK, AUTO_ERASE_SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, PROGRAM_SECTOR, 32'h8201);
    cbr_tb.ci_erase_tail(BANK, PROGRAM_SECTOR, 64);
    cbr_tb.preload_sector_random(BANK, AUTO_PROGRAM_SECTOR, 32'h8301);
    cbr_tb.ci_erase_tail(BANK, AUTO_PROGRAM_SECTOR, 64);
    stick_pair(ERASE_SECTOR);
    stick_pair(AUTO_ERASE_SECTOR);
    stick_target(PROGRAM_SECTOR, patch_data);
    stick_target(AUTO_PROGRAM_SECTOR, auto_data);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(CFG_ERASE_MAX_PULSES_OFFSET, ERASE_LIMIT, "CFG_ERASE_MAX_PULSES");
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");

    // Erase exhausted, then a manual repair without a copy
    run_command(ERASE_SECTOR, 0, '0, 1'b1, "erase");
    check_candidate(ERASE_SECTOR, PE_CAND_KIND_ERASE, 0, "erase");
    result = cbr_tb.ref_model.decode(
        cbr_tb.ref_model.read_cells(BANK, ERASE_SECTOR, STUCK_LINE, cbr_tb.ref_model.nominal_ref));
    cbr_tb.check(result.double_error, "stuck line decodes as a double error");
    reg_write(pe_reg(PE_CAND_OFFSET, BANK), PE_CAND_VALID_MASK, "PE_CAND clear");
    predicted = cbr_tb.ref_model.repair_predict(BANK, ERASE_SECTOR, REPAIR_NO_COPY, '0, 1'b1,
                                                expected, spare, record_written);
    cbr_tb.check_eq(spare, 0, "model: spare 0");
    source_reads = strobes[BANK][ERASE_SECTOR];
    start_repair(BANK, ERASE_SECTOR, REPAIR_NO_COPY, 0, '0, "no-copy repair");
    wait_repair(REPAIR_TIMEOUT, seen, "no-copy repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "no-copy repair status");
    cbr_tb.check_eq(seen.spare, spare, "no-copy repair spare");
    cbr_tb.check_eq(strobes[BANK][ERASE_SECTOR], source_reads, "no source read");
    cbr_tb.check(erase_starts[BANK][spare_psect(spare)] > 0, "spare erased");
    check_command(ERASE_SECTOR, REPAIR_NO_COPY, 0, 1'b0, "no-copy repair");
    model_commit(BANK);
    check_table(BANK, expected, "after the no-copy repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, ERASE_SECTOR, erased, "no-copy sector reads erased");

    // Erase exhausted with AUTO_REPAIR set
    reg_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, "AUTO_REPAIR on");
    predicted = cbr_tb.ref_model.repair_predict(BANK, AUTO_ERASE_SECTOR, REPAIR_NO_COPY, '0, 1'b1,
                                                expected, spare, record_written);
    run_command(AUTO_ERASE_SECTOR, 0, '0, 1'b1, "auto erase");
    wait_auto_repair(seen, "auto no-copy repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "auto no-copy repair status");
    cbr_tb.check_eq(seen.spare, spare, "auto no-copy repair spare");
    check_command(AUTO_ERASE_SECTOR, REPAIR_NO_COPY, 0, 1'b1, "auto no-copy repair");
    reg_read(pe_reg(PE_CAND_OFFSET, BANK), value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b0, "candidate taken");
    model_commit(BANK);
    check_table(BANK, expected, "after the auto no-copy repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, AUTO_ERASE_SECTOR, erased, "auto no-copy sector reads erased");
    reg_write(REPAIR_CFG_OFFSET, 32'd0, "AUTO_REPAIR off");

    // Program exhausted, then a manual patch repair
    take_snapshot(BANK, PROGRAM_SECTOR, source);
    source[PATCH_LINE] = patch_data;
    run_command(PROGRAM_SECTOR, PATCH_LINE, patch_data, 1'b0, "program");
    check_candidate(PROGRAM_SECTOR, PE_CAND_KIND_PROGRAM, PATCH_LINE, "program");
    reg_write(pe_reg(PE_CAND_OFFSET, BANK), PE_CAND_VALID_MASK, "PE_CAND clear");
    predicted = cbr_tb.ref_model.repair_predict(BANK, PROGRAM_SECTOR, REPAIR_PATCH, '0, 1'b0,
                                                expected, spare, record_written);
    start_repair(BANK, PROGRAM_SECTOR, REPAIR_PATCH, PATCH_LINE, patch_data, "patch repair");
    wait_repair(REPAIR_TIMEOUT, seen, "patch repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "patch repair status");
    cbr_tb.check_eq(seen.spare, spare, "patch repair spare");
    check_command(PROGRAM_SECTOR, REPAIR_PATCH, PATCH_LINE, 1'b0, "patch repair");
    cbr_tb.check_eq(cbr_tb.ref_model.read_cells(
                    BANK, spare_psect(spare), PATCH_LINE, cbr_tb.ref_model.nominal_ref),
                    cbr_tb.ref_model.encode(patch_data), "patch line cells on the spare");
    model_commit(BANK);
    check_table(BANK, expected, "after the patch repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, PROGRAM_SECTOR, source, "patched sector");

    // Program exhausted with AUTO_REPAIR set
    take_snapshot(BANK, AUTO_PROGRAM_SECTOR, source);
    source[PATCH_LINE] = auto_data;
    reg_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, "AUTO_REPAIR on");
    predicted = cbr_tb.ref_model.repair_predict(BANK, AUTO_PROGRAM_SECTOR, REPAIR_PATCH, '0, 1'b0,
                                                expected, spare, record_written);
    run_command(AUTO_PROGRAM_SECTOR, PATCH_LINE, auto_data, 1'b0, "auto program");
    wait_auto_repair(seen, "auto patch repair");
    cbr_tb.check_eq(seen.status, REPAIR_OK, "auto patch repair status");
    cbr_tb.check_eq(seen.spare, spare, "auto patch repair spare");
    check_command(AUTO_PROGRAM_SECTOR, REPAIR_PATCH, PATCH_LINE, 1'b1, "auto patch repair");
    model_commit(BANK);
    check_table(BANK, expected, "after the auto patch repair");
    cbr_tb.wait_banks_idle();
    check_sector(BANK, AUTO_PROGRAM_SECTOR, source, "auto patched sector");

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    check_table(BANK, expected, "after the reboot");
    check_sector(BANK, ERASE_SECTOR, erased, "no-copy sector after the reboot");
    check_sector(BANK, AUTO_PROGRAM_SECTOR, source, "auto patched sector after the reboot");

    cbr_tb.finish();
  end

endmodule
