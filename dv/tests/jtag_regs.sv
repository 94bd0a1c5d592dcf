// =============================================================================
// jtag_regs.sv : register access through the bridge, every access class
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_jtag_pkg::*;

  localparam int SENSOR_PERIOD = 2000;
  localparam int unsigned ERROR_LINES = 4;
  localparam int unsigned ERROR_SECTOR = 5;
  localparam int unsigned PROGRAM_SECTOR = 7;
  localparam int unsigned PROGRAM_LINE = 3;
  localparam int unsigned ERASE_SECTOR = 40;
  localparam int unsigned POLLS = 400;
  localparam int unsigned APB_POLLS = 4000;
  localparam logic [11:0] UNMAPPED[4] = '{12'h030, 12'h0FC, 12'hFF8, 12'hFFC};
  localparam logic [31:0] SLOW_SETTLE = 32'd3000;
  localparam logic [7:0] FAR_REF = 8'h40;

  // ---------------------------------------------------------------------------
  // Accesses against the model
  // ---------------------------------------------------------------------------
  task automatic jtag_write(input logic [11:0] addr, input logic [31:0] data, input string tag,
                            input bit start_refused = 1'b0);
    bridge_result_t expected;
    bridge_status_e status;
    expected = cbr_tb.jtag_model.bridge_access(1'b1, addr, data, start_refused);
    cbr_tb.u_jtag.reg_write(addr, data, status);
    cbr_tb.check_eq(status, expected.status, {tag, " bridge write status"});
  endtask

  task automatic jtag_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    bridge_result_t expected;
    bridge_status_e status;
    expected = cbr_tb.jtag_model.bridge_access(1'b0, addr, '0);
    cbr_tb.u_jtag.reg_read(addr, data, status);
    cbr_tb.check_eq(status, expected.status, {tag, " bridge read status"});
    if (expected.status != BRIDGE_DONE) cbr_tb.check_eq(data, 32'd0, {tag, " refused read data"});
    else if (expected.data_known) cbr_tb.check_eq(data, expected.data, {tag, " bridge read data"});
  endtask

  task automatic apb_write(input logic [11:0] addr, input logic [31:0] data, input string tag,
                           input bit start_refused = 1'b0);
    logic slverr;
    logic expected;
    expected = cbr_tb.jtag_model.apb_access(1'b1, addr, data, start_refused);
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, expected, {tag, " APB write PSLVERR"});
  endtask

  task automatic apb_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic        slverr;
    logic [31:0] expected;
    bit          known;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, cbr_tb.jtag_model.refused(1'b0, addr, '0), {tag, " APB read PSLVERR"});
    known = cbr_tb.jtag_model.predict_read(addr, expected);
    if (!slverr && known) cbr_tb.check_eq(data, expected, {tag, " APB read data"});
  endtask

  // Both masters read the register and agree
  task automatic read_both(input logic [11:0] addr, input string tag, output logic [31:0] data);
    logic [31:0] over_apb;
    jtag_read(addr, data, tag);
    apb_read(addr, over_apb, tag);
    if (!cbr_tb.jtag_model.refused(1'b0, addr, '0)) begin
      cbr_tb.check_eq(data, over_apb, {tag, " bridge and APB agree"});
    end
  endtask

  task automatic expect_both(input logic [11:0] addr, input logic [31:0] expected,
                             input string tag);
    logic [31:0] data;
    read_both(addr, tag, data);
    cbr_tb.check_eq(data, expected, tag);
  endtask

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  task automatic wait_pe_apb(input int bank, output logic [31:0] status, input string tag);
    logic slverr;
    int   polls;
    polls = 0;
    do begin
      cbr_tb.wait_cycles(50);
      cbr_tb.u_apb.read(PE_STATUS_OFFSET + 12'(bank) * PE_STRIDE, status, slverr);
      polls++;
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && polls < APB_POLLS);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " ended"});
  endtask

  // ---------------------------------------------------------------------------
  // Classes
  // ---------------------------------------------------------------------------
  task automatic check_read_only();
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [11:0] registers[4] = '{
        ID_OFFSET,
        STATUS_OFFSET,
        IRQ_STATUS_OFFSET,
        ECC_CORR_ADDR_OFFSET
    };
    foreach (registers[index]) begin
      read_both(registers[index], $sformatf("RO %h", registers[index]), old_value);
      jtag_write(registers[index], ~old_value, $sformatf("RO %h write", registers[index]));
      read_both(registers[index], $sformatf("RO %h after", registers[index]), new_value);
      cbr_tb.check_eq(new_value, old_value, $sformatf(
                      "RO %h unchanged by a refused write", registers[index]));
    end
  endtask

  // Every plain read-write register: a pattern over JTAG, read back over
  // both, then the old value put back over APB. START bits are left out of
  // the pattern, and the patrol and automatic repair stay off.
  task automatic check_read_write();
    logic [31:0] previous;
    logic [31:0] pattern;
    logic [31:0] data;
    for (int index = 0; index < REG_COUNT; index++) begin
      if (!cbr_tb.jtag_model.plain(index) || REG_RW_MASK[index] == '0) continue;
      if (REG_TEST_MODE[index] || REG_ADDR[index] inside {PATROL_CTRL_OFFSET, REPAIR_CFG_OFFSET}) begin
        continue;
      end
      read_both(REG_ADDR[index], REG_NAME[index], previous);
      pattern = $urandom() & ~REG_START_MASK[index];
      jtag_write(REG_ADDR[index], pattern, {REG_NAME[index], " pattern"});
      read_both(REG_ADDR[index], {REG_NAME[index], " pattern back"}, data);
      apb_write(REG_ADDR[index], previous, {REG_NAME[index], " put back"});
      expect_both(REG_ADDR[index], previous, {REG_NAME[index], " put back"});
    end
  endtask

  // ECC_CORR in IRQ_RAW (W1C) and ECC_CORR_COUNT (WC) from corrected misses
  task automatic check_event_registers();
    logic [31:0] data;
    int          cycles;
    cbr_tb.wait_banks_idle();
    for (int line = 0; line < ERROR_LINES; line++) begin
      cbr_tb.host_read_check(host_addr(0, ERROR_SECTOR, line, 0), "corrected miss", 1'b1, 3'd2,
                             cycles);
    end
    read_both(ECC_CORR_COUNT_OFFSET, "ECC_CORR_COUNT after the misses", data);
    read_both(IRQ_RAW_OFFSET, "IRQ_RAW after the misses", data);
    cbr_tb.check_eq(data, IRQ_RAW_ECC_CORR_MASK, "IRQ_RAW holds ECC_CORR only");

    jtag_write(IRQ_RAW_OFFSET, 32'd0, "IRQ_RAW write of zeros");
    expect_both(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK, "IRQ_RAW kept by zeros");
    jtag_write(IRQ_RAW_OFFSET, IRQ_RAW_ECC_CORR_MASK, "IRQ_RAW clear");
    expect_both(IRQ_RAW_OFFSET, 32'd0, "IRQ_RAW cleared over the bridge");

    jtag_write(ECC_CORR_COUNT_OFFSET, 32'h1234, "ECC_CORR_COUNT clear");
    read_both(ECC_CORR_COUNT_OFFSET, "ECC_CORR_COUNT cleared", data);
    cbr_tb.check_eq(data, 32'd0, "ECC_CORR_COUNT cleared over the bridge");
    read_both(ECC_CORR_ADDR_OFFSET, "ECC_CORR_ADDR kept", data);
  endtask

  // Program over the bridge, and a start refused while the engine erases
  task automatic check_command_start();
    logic [DATA_W-1:0] line_data;
    logic [      31:0] status;
    logic [      31:0] value;
    logic [      31:0] word;
    logic              resp;
    int                polls;
    int                cycles;

    for (int word_index = 0; word_index < 4; word_index++) begin
      line_data[32*word_index+:32] = $urandom();
    end
    jtag_write(PE_ADDR_OFFSET, (32'(PROGRAM_SECTOR) << PE_ADDR_SECT_LSB) | PROGRAM_LINE,
               "PE_ADDR bank 0");
    for (int word_index = 0; word_index < 4; word_index++) begin
      jtag_write(PE_DATA_OFFSET + 12'(4 * word_index), line_data[32*word_index+:32], "PE_DATA");
    end
    jtag_write(PE_CTRL_OFFSET, PE_CTRL_START_MASK, "program start over the bridge");
    polls = 0;
    do begin
      jtag_read(PE_STATUS_OFFSET, status, "PE_STATUS poll");
      polls++;
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && polls < POLLS);
    cbr_tb.check_eq(status[PE_STATUS_DONE_LSB], 1'b1, "program ended");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK, "program OK");
    read_both(PE_STATUS_OFFSET, "PE_STATUS after the program", value);
    read_both(PE_CTRL_OFFSET, "PE_CTRL reads START as 0", value);
    cbr_tb.check_eq(value & PE_CTRL_START_MASK, 32'd0, "PE_CTRL START reads 0");
    cbr_tb.wait_banks_idle();
    for (int word_index = 0; word_index < 4; word_index++) begin
      cbr_tb.u_ahb.read(host_addr(0, PROGRAM_SECTOR, PROGRAM_LINE, word_index), 3'd2, word, resp,
                        cycles);
      cbr_tb.check_eq(word, line_data[32*word_index+:32], $sformatf(
                      "programmed word %0d", word_index));
    end

    // erase of bank 1 over APB, then a bridge program start to the busy bank
    apb_write(PE_ADDR_OFFSET + PE_STRIDE, 32'(ERASE_SECTOR) << PE_ADDR_SECT_LSB, "PE_ADDR bank 1");
    apb_write(PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK | PE_CTRL_OP_MASK, "erase bank 1");
    jtag_write(PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK, "program start on a busy bank",
               1'b1);
    wait_pe_apb(1, status, "erase bank 1");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK, "erase bank 1 OK");
    cbr_tb.check_eq(status[PE_STATUS_PULSES_LSB+:8] != 0, 1'b1, "erase bank 1 pulsed");
    read_both(PE_STATUS_OFFSET + PE_STRIDE, "PE_STATUS bank 1 shows the erase", value);
    cbr_tb.check_eq(value[PE_STATUS_STATUS_LSB+:3], PE_OK, "refused start left the erase result");
  endtask

  task automatic poll_raw(input bit over_bridge, output logic [31:0] status, input string tag);
    logic slverr;
    int   polls;
    polls = 0;
    do begin
      if (over_bridge) begin
        jtag_read(RAW_STATUS_OFFSET, status, {tag, " RAW_STATUS poll"});
      end else begin
        cbr_tb.wait_cycles(50);
        cbr_tb.u_apb.read(RAW_STATUS_OFFSET, status, slverr);
      end
      polls++;
    end while (status[RAW_STATUS_DONE_LSB] !== 1'b1 && polls < POLLS);
    cbr_tb.check_eq(status[RAW_STATUS_DONE_LSB], 1'b1, {tag, " raw read ended"});
  endtask

  // Raw read in test mode, a refused VOTES value, a start while busy, then
  // the lock
  task automatic check_test_mode();
    cbr_ref_pkg::decode_t              decoded;
    logic                 [CODE_W-1:0] cells;
    logic                 [      31:0] data;
    logic                 [      31:0] status;
    logic                 [      31:0] nominal;
    int                                reads_before;

    nominal = 32'(cbr_tb.ref_model.nominal_ref);
    jtag_read(RAW_ADDR_OFFSET, data, "RAW_ADDR old_value the key");
    jtag_write(TEST_CTRL_OFFSET, TEST_KEY, "key over the bridge");
    expect_both(TEST_CTRL_OFFSET, 32'd1, "test mode on");
    read_both(STATUS_OFFSET, "STATUS in test mode", data);
    cbr_tb.check_eq(data[STATUS_TEST_MODE_LSB], 1'b1, "STATUS TEST_MODE");
    jtag_write(TEST_CTRL_OFFSET, ~TEST_KEY, "other value over the bridge");
    expect_both(TEST_CTRL_OFFSET, 32'd0, "test mode left");
    jtag_read(RAW_ADDR_OFFSET, data, "RAW_ADDR after leaving");
    jtag_write(TEST_CTRL_OFFSET, TEST_KEY, "key over the bridge again");
    expect_both(TEST_CTRL_OFFSET, 32'd1, "test mode on again");

    // raw read of a line with one flipped cell
    jtag_write(RAW_ADDR_OFFSET, (32'(ERROR_SECTOR) << RAW_ADDR_SECT_LSB) | 32'd1, "RAW_ADDR");
    jtag_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | nominal, "raw read start");
    poll_raw(1'b1, status, "bridge raw read");
    cells   = cbr_tb.ref_model.read_cells(0, ERROR_SECTOR, 1, int'(nominal));
    decoded = cbr_tb.ref_model.decode(cells);
    cbr_tb.check_eq(status[RAW_STATUS_SINGLE_LSB], 1'b1, "raw read SINGLE");
    cbr_tb.check_eq(status[RAW_STATUS_DOUBLE_LSB], 1'b0, "raw read DOUBLE");
    cbr_tb.check_eq(status[RAW_STATUS_STATUS_LSB+:2], 2'd0, "raw read OK");
    for (int word = 0; word < 5; word++) begin
      expect_both(RAW_DATA_OFFSET + 12'(4 * word), 32'(cells >> (32 * word)), $sformatf(
                  "RAW_DATA%0d", word));
    end
    for (int word = 0; word < 4; word++) begin
      expect_both(RAW_CORR_OFFSET + 12'(4 * word), decoded.data[32*word+:32], $sformatf(
                  "RAW_CORR%0d", word));
    end

    // refused starts
    jtag_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | (32'd3 << RAW_CTRL_VOTES_LSB) | nominal,
               "raw start with VOTES 3", 1'b1);
    apb_write(CFG_SETTLE_MIN_OFFSET, SLOW_SETTLE, "slow settle");
    apb_write(CFG_SETTLE_TIMEOUT_OFFSET, 32'hFFFF, "long settle time-out");
    apb_write(RAW_CTRL_OFFSET,
              RAW_CTRL_START_MASK | (32'(RAW_CTRL_VOTES_FIVE) << RAW_CTRL_VOTES_LSB) | 32'(FAR_REF),
              "slow raw read");
    jtag_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | nominal, "raw start while busy", 1'b1);
    poll_raw(1'b0, status, "slow raw read");
    apb_write(CFG_SETTLE_MIN_OFFSET, CFG_SETTLE_MIN_RESET, "settle back");
    apb_write(CFG_SETTLE_TIMEOUT_OFFSET, CFG_SETTLE_TIMEOUT_RESET, "settle time-out back");
    read_both(RAW_CTRL_OFFSET, "RAW_CTRL after the refused start", data);
    cbr_tb.check_eq(data[7:0], FAR_REF, "RAW_CTRL REF of the slow read kept");
    cbr_tb.wait_banks_idle();

    // TEST_LOCK: set-only, ends test mode, refuses the key and test registers
    jtag_write(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK zero");
    expect_both(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK not set by zero");
    jtag_write(TEST_LOCK_OFFSET, TEST_LOCK_LOCK_MASK, "TEST_LOCK set");
    expect_both(TEST_LOCK_OFFSET, 32'd1, "TEST_LOCK set over the bridge");
    expect_both(TEST_CTRL_OFFSET, 32'd0, "test mode left by the lock");
    jtag_write(TEST_LOCK_OFFSET, 32'd0, "TEST_LOCK zero again");
    expect_both(TEST_LOCK_OFFSET, 32'd1, "TEST_LOCK stays set");
    jtag_write(TEST_CTRL_OFFSET, TEST_KEY, "key under the lock");
    apb_write(TEST_CTRL_OFFSET, TEST_KEY, "key under the lock");
    expect_both(TEST_CTRL_OFFSET, 32'd0, "test mode stays off");
    reads_before = cbr_tb.u_flash.reads[0];
    jtag_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | nominal, "raw start under the lock");
    jtag_read(RAW_DATA_OFFSET, data, "RAW_DATA0 under the lock");
    apb_read(RAW_DATA_OFFSET, data, "RAW_DATA0 under the lock");
    cbr_tb.wait_cycles(200);
    cbr_tb.check_eq(cbr_tb.u_flash.reads[0], reads_before, "no raw read under the lock");
    read_both(STATUS_OFFSET, "STATUS under the lock", data);
    cbr_tb.check_eq(data[9:8], 2'b10, "STATUS lock set, test mode off");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;

    cbr_tb.begin_test("jtag_regs");
    cbr_tb.sensor_start(SENSOR_PERIOD);
    for (int line = 0; line < ERROR_LINES; line++) begin
      for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
      codeword = cbr_tb.ref_model.encode(data);
      codeword[line*17+3] = ~codeword[line*17+3];
      cbr_tb.u_flash.preload_line(0, ERROR_SECTOR, line, codeword);
    end
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.jtag_model.banks_ready();

    check_read_only();
    foreach (UNMAPPED[index]) begin
      jtag_write(UNMAPPED[index], 32'hFFFF_FFFF, $sformatf("unmapped %h", UNMAPPED[index]));
      jtag_read(UNMAPPED[index], data[31:0], $sformatf("unmapped %h", UNMAPPED[index]));
    end
    check_read_write();
    check_event_registers();
    check_command_start();
    check_test_mode();

    cbr_tb.finish();
  end

endmodule
