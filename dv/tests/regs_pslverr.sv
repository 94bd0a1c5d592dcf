// =============================================================================
// regs_pslverr.sv : every refused register access and its lack of effect
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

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

  task automatic reg_expect(input logic [11:0] addr, input logic [31:0] expected, input string tag);
    logic [31:0] value;
    reg_read(addr, value, tag);
    cbr_tb.check_eq(value, expected, tag);
  endtask

  task automatic write_refused(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " refused"});
  endtask

  task automatic read_refused(input logic [11:0] addr, input string tag);
    logic [31:0] data;
    logic        slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b1, {tag, " read refused"});
  endtask

  function automatic logic [11:0] pe_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * PE_STRIDE;
  endfunction

  function automatic logic [11:0] rec_reg(input logic [11:0] offset, input int bank);
    return offset + 12'(bank) * REC_STRIDE;
  endfunction

  function automatic int reg_index(input logic [11:0] addr);
    for (int index = 0; index < REG_COUNT; index++) begin
      if (REG_ADDR[index] == {addr[11:2], 2'b00}) return index;
    end
    return -1;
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

  // ---------------------------------------------------------------------------
  // Macro activity, to show that a refused command did nothing
  // ---------------------------------------------------------------------------
  int hv_rises[NUM_BANKS];
  bit hv_prev [NUM_BANKS];

  always @(posedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.fm_hv_req[bank] === 1'b1 && !hv_prev[bank]) hv_rises[bank]++;
      hv_prev[bank] = cbr_tb.fm_hv_req[bank] === 1'b1;
    end
  end

  function automatic int macro_activity();
    return cbr_tb.u_flash.reads[0] + cbr_tb.u_flash.reads[1] + hv_rises[0] + hv_rises[1];
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data;
    logic [      31:0] value;
    logic [      31:0] status;
    logic [      31:0] kept;
    logic              slverr;
    int                index;
    int                activity;
    int                unmapped;
    int                wrong;

    cbr_tb.begin_test("regs_pslverr");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    cbr_tb.u_flash.preload_line(0, 8, 4, cbr_tb.ref_model.encode(data));

    // Bank not ready: commands refused during the boot load
    cbr_tb.reset_dut();
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key during boot");
    reg_write(pe_reg(PE_ADDR_OFFSET, 0), 32'd8 << PE_ADDR_SECT_LSB, "PE_ADDR during boot");
    reg_read(STATUS_OFFSET, value, "STATUS during boot");
    cbr_tb.check_eq(value & STATUS_BANK_READY_MASK, 32'd0, "banks not ready yet");
    activity = macro_activity();
    write_refused(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_MASK,
                  "erase while bank 0 loads");
    write_refused(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK, "program while bank 1 loads");
    reg_write(RAW_ADDR_OFFSET, 32'd8 << RAW_ADDR_SECT_LSB, "RAW_ADDR during boot");
    write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "raw read while bank 0 loads");
    write_refused(rec_reg(REC_CTRL_OFFSET, 0), REC_CTRL_START_MASK, "record write while loading");
    reg_read(STATUS_OFFSET, value, "STATUS during boot");
    cbr_tb.check_eq(value & STATUS_BANK_READY_MASK, 32'd0, "still loading after the refusals");
    reg_expect(pe_reg(PE_STATUS_OFFSET, 0), 32'd0, "refused erase left PE_STATUS");
    cbr_tb.wait_bank_ready();
    cbr_tb.check_eq(hv_rises[0] + hv_rises[1], 0, "no HV for a refused command");
    reg_read(RAW_STATUS_OFFSET, value, "RAW_STATUS");
    cbr_tb.check_eq(value & (RAW_STATUS_BUSY_MASK | RAW_STATUS_DONE_MASK), 32'd0,
                    "refused raw read never ran");
    reg_read(rec_reg(REC_STATE_OFFSET, 0), value, "REC_STATE");
    cbr_tb.check_eq(value, REC_STATE_READY_MASK, "refused record write wrote nothing");
    reg_write(TEST_CTRL_OFFSET, 32'd0, "test mode off");

    // Unmapped offsets of the 4 KB window, read and write
    unmapped = 0;
    wrong    = 0;
    for (int offset = 0; offset < 4096; offset += 4) begin
      index = reg_index(12'(offset));
      if (index >= 0) continue;
      unmapped++;
      cbr_tb.u_apb.read(12'(offset), value, slverr);
      if (slverr !== 1'b1) begin
        wrong++;
        cbr_tb.note($sformatf("read of unmapped offset %h not refused", offset));
      end
      cbr_tb.u_apb.write(12'(offset), 32'hFFFF_FFFF, 4'hF, slverr);
      if (slverr !== 1'b1) begin
        wrong++;
        cbr_tb.note($sformatf("write of unmapped offset %h not refused", offset));
      end
    end
    cbr_tb.check_eq(unmapped, 4096 / 4 - REG_COUNT, "unmapped offsets swept");
    cbr_tb.check_eq(wrong, 0, "every unmapped access refused");

    // Mapped registers answer at every byte address, refused or not by their
    // own rule alone
    wrong = 0;
    for (int index_reg = 0; index_reg < REG_COUNT; index_reg++) begin
      cbr_tb.u_apb.read(REG_ADDR[index_reg] | 12'(index_reg % 4), value, slverr);
      if (slverr !== REG_TEST_MODE[index_reg]) begin
        wrong++;
        cbr_tb.note($sformatf(
                    "read of %s at byte %0d: pslverr %b", REG_NAME[index_reg], index_reg % 4, slverr
                    ));
      end
    end
    cbr_tb.check_eq(wrong, 0, "mapped reads outside test mode refused exactly for test registers");

    // Nothing was changed by the sweep
    for (int index_reg = 0; index_reg < REG_COUNT; index_reg++) begin
      if (REG_TEST_MODE[index_reg] || REG_RESET_MASK[index_reg] == 0) continue;
      if (REG_ADDR[index_reg] == STATUS_OFFSET) continue;
      reg_read(REG_ADDR[index_reg], value, REG_NAME[index_reg]);
      kept = REG_RESET[index_reg];
      if (REG_ADDR[index_reg] == pe_reg(PE_ADDR_OFFSET, 0)) kept = 32'd8 << PE_ADDR_SECT_LSB;
      cbr_tb.check_eq(value & REG_RESET_MASK[index_reg], kept & REG_RESET_MASK[index_reg], {
                      REG_NAME[index_reg], " unchanged by the sweep"});
    end

    // Writes to read-only registers
    for (int index_reg = 0; index_reg < REG_COUNT; index_reg++) begin
      if (!REG_READ_ONLY[index_reg] || REG_TEST_MODE[index_reg]) continue;
      reg_read(REG_ADDR[index_reg], kept, REG_NAME[index_reg]);
      write_refused(REG_ADDR[index_reg], ~kept, {"write of read-only ", REG_NAME[index_reg]});
      reg_expect(REG_ADDR[index_reg], kept, {REG_NAME[index_reg], " unchanged"});
    end

    // Test-mode registers with test mode off, then a write that sticks later
    activity = macro_activity();
    for (int index_reg = 0; index_reg < REG_COUNT; index_reg++) begin
      if (!REG_TEST_MODE[index_reg]) continue;
      read_refused(REG_ADDR[index_reg], {REG_NAME[index_reg], " with test mode off"});
      write_refused(REG_ADDR[index_reg], 32'h0000_0155 & ~REG_START_MASK[index_reg], {
                    REG_NAME[index_reg], " write with test mode off"});
    end
    write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd100, "raw start with test mode off");
    write_refused(rec_reg(REC_CTRL_OFFSET, 1), REC_CTRL_START_MASK, "record start, test mode off");
    reg_write(pe_reg(PE_ADDR_OFFSET, 0), PE_ADDR_PHYS_MASK | (32'd264 << PE_ADDR_SECT_LSB),
              "PE_ADDR physical 264");
    write_refused(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK,
                  "physical program outside test mode");
    reg_write(pe_reg(PE_ADDR_OFFSET, 0), 32'd256 << PE_ADDR_SECT_LSB, "PE_ADDR logical 256");
    write_refused(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_MASK,
                  "logical sector out of range");
    cbr_tb.wait_cycles(20);
    cbr_tb.check_eq(macro_activity(), activity, "refused test accesses made no macro access");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");
    reg_expect(RAW_ADDR_OFFSET, 32'd8 << RAW_ADDR_SECT_LSB, "refused RAW_ADDR write had no effect");
    reg_expect(rec_reg(REC_TABLE_OFFSET, 0), 32'd0, "refused REC_TABLE write had no effect");
    reg_expect(RAW_CTRL_OFFSET, RAW_CTRL_RESET, "refused RAW_CTRL write had no effect");

    // Test mode: physical sector past 265 and a raw read of a bad vote code
    reg_write(pe_reg(PE_ADDR_OFFSET, 1), PE_ADDR_PHYS_MASK | (32'd266 << PE_ADDR_SECT_LSB),
              "PE_ADDR physical 266");
    write_refused(pe_reg(PE_CTRL_OFFSET, 1), PE_CTRL_START_MASK | PE_CTRL_OP_MASK,
                  "physical sector 266");
    reg_write(RAW_ADDR_OFFSET, 32'd8 << RAW_ADDR_SECT_LSB, "RAW_ADDR");
    write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | (32'd3 << RAW_CTRL_VOTES_LSB) | 32'd128,
                  "raw read with VOTES 3");

    // Busy engine: a second start, a record start and a REC_TABLE write
    reg_write(pe_reg(PE_ADDR_OFFSET, 0), 32'd9 << PE_ADDR_SECT_LSB, "PE_ADDR 9");
    reg_write(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_MASK, "erase 0/9");
    reg_read(pe_reg(PE_STATUS_OFFSET, 0), status, "PE_STATUS busy");
    cbr_tb.check_eq(status[PE_STATUS_BUSY_LSB], 1'b1, "erase busy");
    reg_write(pe_reg(PE_ADDR_OFFSET, 0), 32'd8 << PE_ADDR_SECT_LSB, "PE_ADDR 8 while busy");
    write_refused(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK, "program while erase busy");
    write_refused(pe_reg(PE_CTRL_OFFSET, 0), PE_CTRL_START_MASK | PE_CTRL_OP_MASK,
                  "erase while erase busy");
    reg_write(rec_reg(REC_CTRL_OFFSET, 1), REC_CTRL_START_MASK, "record write bank 1");
    write_refused(rec_reg(REC_CTRL_OFFSET, 1), REC_CTRL_START_MASK, "record start while busy");
    write_refused(rec_reg(REC_TABLE_OFFSET, 1) + 12'd4, 32'h0000_0105,
                  "REC_TABLE while the record write runs");
    reg_write(RAW_ADDR_OFFSET, (32'd1 << RAW_ADDR_BANK_LSB) | (32'd8 << RAW_ADDR_SECT_LSB),
              "RAW_ADDR bank 1");
    reg_write(RAW_CTRL_OFFSET,
              RAW_CTRL_START_MASK | (32'(RAW_CTRL_VOTES_FIVE) << RAW_CTRL_VOTES_LSB) | 32'd128,
              "raw read");
    write_refused(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | 32'd128, "raw start while busy");
    wait_pe_done(0, status, "erase 0/9");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK, "erase 0/9 status after refusals");
    cbr_tb.check_eq(cbr_tb.u_flash.read_ideal(0, 8, 4, 128), cbr_tb.ref_model.encode(data),
                    "sector 8 line 4 untouched");
    do
    reg_read(rec_reg(REC_STATUS_OFFSET, 1), value, "REC_STATUS");
    while (value[REC_STATUS_DONE_LSB] !== 1'b1);
    cbr_tb.check_eq(value, REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK,
                    "record write ended once");
    reg_expect(rec_reg(REC_TABLE_OFFSET, 1) + 12'd4, 32'd0,
               "refused REC_TABLE write had no effect");
    reg_read(rec_reg(REC_STATE_OFFSET, 1), value, "REC_STATE bank 1");
    cbr_tb.check_eq(value & (REC_STATE_NEXT_SLOT_MASK | REC_STATE_SEQ_MASK),
                    (32'd1 << REC_STATE_NEXT_SLOT_LSB) | 32'd1, "one record written");

    // Key while locked
    reg_write(TEST_LOCK_OFFSET, TEST_LOCK_LOCK_MASK, "TEST_LOCK");
    write_refused(TEST_CTRL_OFFSET, TEST_KEY, "key while locked");
    reg_expect(TEST_CTRL_OFFSET, 32'd0, "test mode stays off");
    for (int index_reg = 0; index_reg < REG_COUNT; index_reg++) begin
      if (!REG_TEST_MODE[index_reg]) continue;
      read_refused(REG_ADDR[index_reg], {REG_NAME[index_reg], " while locked"});
    end

    // Refused accesses left the block working
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check({10'd0, 1'b0, 8'd8, 9'd4, 2'd2, 2'b00}, "read after the refusals", 1'b1,
                           3'd2, index);

    cbr_tb.finish();
  end

endmodule
