// =============================================================================
// rec_lock.sv : user commands locked out after a record error
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int USER_SECTOR = 20;
  localparam int USER_LINE = 5;
  localparam int OTHER_SECTOR = PSECT_INFO_BASE + 1;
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

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  task automatic load_command(input int bank, input int sector, input int line,
                              input logic [DATA_W-1:0] data, input string tag);
    reg_write(pe_reg(PE_ADDR_OFFSET, bank), (32'(sector) << PE_ADDR_SECT_LSB) | 32'(line), tag);
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(PE_DATA_OFFSET, bank) + 12'(4 * word), data[32*word+:32], tag);
    end
  endtask

  function automatic logic [31:0] start_value(input bit erase);
    return PE_CTRL_START_MASK | (erase ? PE_CTRL_OP_MASK : 32'd0);
  endfunction

  task automatic wait_pe_done(input int bank, output logic [31:0] status, input string tag);
    int polls;
    polls = 0;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, bank), status, tag);
      polls++;
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && polls < 100_000);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  task automatic wait_record_done(input int bank, output logic [31:0] status, input string tag);
    int polls;
    polls = 0;
    do begin
      reg_read(rec_reg(REC_STATUS_OFFSET, bank), status, tag);
      polls++;
    end while (status[REC_STATUS_DONE_LSB] !== 1'b1 && polls < 100_000);
    cbr_tb.check(status[REC_STATUS_DONE_LSB] === 1'b1, {tag, " record write ended"});
  endtask

  // ---------------------------------------------------------------------------
  // Macro activity on the user line and in bank 0
  // ---------------------------------------------------------------------------
  int              user_accesses;
  longint unsigned user_first;
  longint unsigned record_first;
  longint unsigned record_last;
  longint unsigned edges;
  int              record_copy;
  int              copy_before_user;
  int              hv_rises;
  bit              hv_prev;

  always @(posedge cbr_tb.clk) begin
    maddr_t address;
    edges++;
    address = maddr_t'(cbr_tb.fm_addr[0]);
    if ((cbr_tb.fm_rd_strobe[0] === 1'b1 || cbr_tb.fm_prog_en[0] === 1'b1)
        && int'(address.psect) == USER_SECTOR && int'(address.line) == USER_LINE) begin
      if (user_accesses == 0) begin
        user_first       = edges;
        copy_before_user = record_first == 0 ? -1 : record_copy;
      end
      user_accesses++;
    end
    if ((cbr_tb.fm_rd_strobe[0] === 1'b1 || cbr_tb.fm_prog_en[0] === 1'b1)
        && int'(address.psect) == PSECT_INFO_BASE) begin
      if (record_first == 0) record_first = edges;
      record_last = edges;
      record_copy = int'(address.line) / LOG_SLOTS;
    end
    if (cbr_tb.fm_hv_req[0] === 1'b1 && !hv_prev) hv_rises++;
    hv_prev = cbr_tb.fm_hv_req[0] === 1'b1;
  end

  // Every slot of bank 0 below the given count holds a record.
  function automatic void fill_log(input int slots);
    logic [9:0] entries[SPARES];
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    cbr_tb.u_flash.preload_sector_erased(0, PSECT_INFO_BASE);
    for (int slot = 0; slot < slots; slot++) begin
      entries[0] = {2'd1, 8'(slot)};
      cbr_tb.preload_record(0, slot, slot + 1, entries);
    end
  endfunction

  // A cell of sector 265 outside its log and trim area stuck programmed. The
  // boot leaves the sector alone because slot 0 reads blank, and the erase of
  // a compaction fails its verify.
  function automatic void stick_other_sector();
    cbr_tb.u_flash.preload_sector_erased(0, OTHER_SECTOR);
    cbr_tb.u_flash.stick_cell(0, OTHER_SECTOR, STUCK_LINE, STUCK_BIT, 200.0);
  endfunction

  function automatic void check_stuck(input string tag);
    logic [CODE_W-1:0] cells;
    cells = cbr_tb.ref_model.read_cells(0, OTHER_SECTOR, STUCK_LINE, cbr_tb.ref_model.ev_code(0));
    cbr_tb.check_eq(cells[STUCK_BIT], 1'b0, {tag, " model: stuck cell fails the erase verify"});
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [       9:0] table_entries[SPARES];
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;
    logic [      31:0] value;
    logic [      31:0] status;
    logic              slverr;
    int                hv_before;
    int                cycles;
    int                attempts;
    int                spare_bit;
    bit                accepted;

    cbr_tb.begin_test("rec_lock");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    cbr_tb.preload_sector_random(0, 21, 32'h2121);

    // Record error from the failed compaction of a full log
    fill_log(LOG_SLOTS);
    stick_other_sector();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_stuck("full log");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    reg_write(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK, "record write, full log");
    wait_record_done(0, value, "record write, full log");
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_ERROR_MASK, "record error");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b1, "REC_ERROR set");

    // User starts refused in bank 0, with no effect; bank 1 still works
    hv_before = hv_rises;
    load_command(0, USER_SECTOR, USER_LINE, data, "bank 0 program");
    cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, 0), start_value(1'b0), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, "program start refused after the record error");
    cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, 0), start_value(1'b1), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, "erase start refused after the record error");
    reg_read(pe_reg(PE_STATUS_OFFSET, 0), value, "PE_STATUS bank 0");
    cbr_tb.check_eq(value & (PE_STATUS_BUSY_MASK | PE_STATUS_DONE_MASK), 32'd0,
                    "refused starts left the slot idle");
    cbr_tb.wait_cycles(50);
    cbr_tb.check_eq(hv_rises, hv_before, "no HV in bank 0");
    cbr_tb.check_eq(user_accesses, 0, "no macro access to the user line");
    load_command(1, USER_SECTOR, USER_LINE, data, "bank 1 program");
    reg_write(pe_reg(PE_CTRL_OFFSET, 1), start_value(1'b0), "bank 1 program start");
    wait_pe_done(1, status, "bank 1 program");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK, "bank 1 program OK");
    cbr_tb.host_read_check(host_addr(0, 21, 4, 3), "bank 0 host read with the lock", 1'b0, 3'd2,
                           cycles);
    cbr_tb.host_read_check(host_addr(1, USER_SECTOR, USER_LINE, 2), "bank 1 programmed line", 1'b0,
                           3'd2, cycles);
    reg_write(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK, "a further record write");
    wait_record_done(0, value, "a further record write");
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_ERROR_MASK,
                    "the compaction fails again");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value[REC_STATE_ACTIVE_LSB], 1'b0, "sector 264 still active");

    // A user start next to a record write that will fail. Slot 63 reads
    // blank, but one cell of its copy 2 that must be programmed is stuck
    // erased, so that copy ends EXHAUSTED after copies 0 and 1 pulsed. The
    // write then compacts, and the stuck cell of sector 265 fails the erase.
    fill_log(LOG_SLOTS - 1);
    stick_other_sector();
    for (int spare = 0; spare < SPARES; spare++) table_entries[spare] = '0;
    table_entries[4] = {2'd1, 8'd77};
    codeword = cbr_tb.ref_model.record_codeword(LOG_SLOTS, table_entries);
    spare_bit = -1;
    for (int bit_index = 0; bit_index < CODE_W && spare_bit < 0; bit_index++) begin
      if (!codeword[bit_index]) spare_bit = bit_index;
    end
    cbr_tb.u_flash.stick_cell(0, PSECT_INFO_BASE, 2 * LOG_SLOTS + LOG_SLOTS - 1, spare_bit, 90.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(0), LOG_SLOTS - 1, "model: slot 63 blank");
    check_stuck("slot 63");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value & (REC_STATE_REC_ERROR_MASK | REC_STATE_NEXT_SLOT_MASK),
                    32'(LOG_SLOTS - 1) << REC_STATE_NEXT_SLOT_LSB, "slot 63 next, no error");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_write(rec_reg(REC_TABLE_OFFSET, 0) + 12'(4 * spare), 32'(table_entries[spare]),
                "REC_TABLE");
    end
    load_command(0, USER_SECTOR, USER_LINE, data, "bank 0 program");
    user_accesses = 0;
    record_first  = 0;
    reg_write(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK, "record write into slot 63");
    cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, 0), start_value(1'b0), 4'hF, slverr);
    accepted = slverr === 1'b0;
    attempts = 1;
    cbr_tb.note($sformatf("user start right after the record start: pslverr %b", slverr));

    // Refused as busy: try again in every cycle pair until the record write
    // ends, to land in the gap between two copies
    while (!accepted && attempts < 200_000) begin
      reg_read(rec_reg(REC_STATUS_OFFSET, 0), value, "REC_STATUS");
      if (value[REC_STATUS_DONE_LSB] === 1'b1) break;
      cbr_tb.u_apb.write(pe_reg(PE_CTRL_OFFSET, 0), start_value(1'b0), 4'hF, slverr);
      accepted = slverr === 1'b0;
      attempts++;
    end
    cbr_tb.note($sformatf(
                "user start accepted %0b after %0d attempts, %0d user-line accesses so far",
                accepted,
                attempts,
                user_accesses
                ));
    wait_record_done(0, value, "record write into slot 63");
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_ERROR_MASK,
                    "record write failed at copy 2 and in the compaction");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value[REC_STATE_REC_ERROR_LSB], 1'b1, "REC_ERROR set by the failed write");
    cbr_tb.check_eq(value & REC_STATE_NEXT_SLOT_MASK, 32'(LOG_SLOTS) << REC_STATE_NEXT_SLOT_LSB,
                    "next slot moved above the abandoned slot");
    if (accepted) begin
      wait_pe_done(0, status, "user program");
      cbr_tb.note($sformatf(
                  "user program ended with status %0d after %0d accesses",
                  status[PE_STATUS_STATUS_LSB+:3],
                  user_accesses
                  ));
      if (status[PE_STATUS_STATUS_LSB+:3] == PE_ABORTED) begin
        cbr_tb.check_eq(user_accesses, 0, "an aborted command never reached the macro");
      end else begin
        cbr_tb.note($sformatf(
                    "user line accesses from edge %0d after copy %0d, record copies from %0d to %0d",
                    user_first,
                    copy_before_user,
                    record_first,
                    record_last
                    ));
        cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK,
                        "a command taken before the lock ran to the end");
        cbr_tb.check(user_first < record_first,
                     "a command that ran was taken before the record store");
        cbr_tb.check(user_accesses > 0, "a command that ran reached the macro");
        cbr_tb.check(cbr_tb.ref_model.program_verified(0, USER_SECTOR, USER_LINE, data),
                     "the command that ran programmed its line");
      end
    end else begin
      cbr_tb.note("no user start was accepted while the record store held the engine");
    end
    cbr_tb.measure("rec_lock_user_start_accepted", accepted);

    // A clean log after reset lifts the lock
    cbr_tb.u_flash.preload_sector_erased(0, PSECT_INFO_BASE);
    cbr_tb.u_flash.preload_sector_erased(0, OTHER_SECTOR);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value, REC_STATE_READY_MASK, "clean log, no record error");
    load_command(0, USER_SECTOR, USER_LINE + 1, data, "bank 0 program");
    reg_write(pe_reg(PE_CTRL_OFFSET, 0), start_value(1'b0), "program start after the reset");
    wait_pe_done(0, status, "program after the reset");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK, "program after the reset OK");
    cbr_tb.host_read_check(host_addr(0, USER_SECTOR, USER_LINE + 1, 0), "programmed line", 1'b0,
                           3'd2, cycles);

    cbr_tb.finish();
  end

endmodule
