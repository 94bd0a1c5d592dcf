// =============================================================================
// regs_irq.sv : interrupt sources, enables, W1C and the irq pin
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam logic [31:0] SOURCES = IRQ_RAW_ECC_CORR_MASK | IRQ_RAW_ECC_UNCORR_MASK
                                  | IRQ_RAW_PE_DONE_MASK | IRQ_RAW_PE_ERROR_MASK
                                  | IRQ_RAW_RECORD_DONE_MASK | IRQ_RAW_RECORD_ERROR_MASK;
  localparam int SENSOR_PERIOD = 2000;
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

  function automatic logic [31:0] host_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  task automatic wait_pe_done(input int bank, output logic [31:0] status, input string tag);
    int polls;
    polls = 0;
    do begin
      reg_read(PE_STATUS_OFFSET + 12'(bank) * PE_STRIDE, status, tag);
      polls++;
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && polls < 100_000);
    cbr_tb.check(status[PE_STATUS_DONE_LSB] === 1'b1, {tag, " command ended"});
  endtask

  task automatic wait_record_done(input int bank, output logic [31:0] status, input string tag);
    int polls;
    polls = 0;
    do begin
      reg_read(REC_STATUS_OFFSET + 12'(bank) * REC_STRIDE, status, tag);
      polls++;
    end while (status[REC_STATUS_DONE_LSB] !== 1'b1 && polls < 100_000);
    cbr_tb.check(status[REC_STATUS_DONE_LSB] === 1'b1, {tag, " record write ended"});
  endtask

  // ---------------------------------------------------------------------------
  // irq pin: changes only at a rising edge, and the edges it changed at
  // ---------------------------------------------------------------------------
  realtime         last_rise;
  longint unsigned edges;
  longint unsigned irq_change_cycle;
  int              irq_changes;
  int              irq_off_edge;

  always @(posedge cbr_tb.clk) begin
    last_rise = $realtime;
    edges++;
  end

  always @(cbr_tb.irq) begin
    if (cbr_tb.rst_n === 1'b1 && $realtime != last_rise) irq_off_edge++;
    irq_change_cycle = edges;
    irq_changes++;
  end

  // Checks IRQ_RAW, IRQ_STATUS and the pin against the expected raw bits and
  // enables.
  task automatic check_irq(input logic [31:0] raw, input logic [31:0] enable, input string tag);
    logic [31:0] value;
    reg_read(IRQ_RAW_OFFSET, value, tag);
    cbr_tb.check_eq(value, raw, {tag, " IRQ_RAW"});
    reg_read(IRQ_STATUS_OFFSET, value, tag);
    cbr_tb.check_eq(value, raw & enable, {tag, " IRQ_STATUS"});
    cbr_tb.check_eq(cbr_tb.irq, |(raw & enable), {tag, " irq pin"});
  endtask

  // An APB write takes effect at the edge that ends its setup phase. The pin
  // must follow at that edge or the next one, from a flop.
  task automatic timed_write(input logic [11:0] addr, input logic [31:0] data,
                             input bit expect_change, input string tag);
    longint unsigned setup_edge;
    int              changes_before;
    logic            slverr;
    changes_before = irq_changes;
    setup_edge     = edges + 1;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
    cbr_tb.wait_cycles(3);
    if (expect_change) begin
      cbr_tb.check_eq(irq_changes - changes_before, 1, {tag, " irq changed once"});
      cbr_tb.check(irq_change_cycle == setup_edge || irq_change_cycle == setup_edge + 1, $sformatf(
                   "%s irq changed %0d edges after the write took effect",
                   tag,
                   int'(irq_change_cycle) - int'(setup_edge)
                   ));
      cbr_tb.measure({"irq_delay_", tag}, real'(int'(irq_change_cycle) - int'(setup_edge)));
    end else begin
      cbr_tb.check_eq(irq_changes - changes_before, 0, {tag, " irq unchanged"});
    end
  endtask

  // Raises one source and checks raw, status and pin with every other source
  // enabled, then with its own enable, then clears it.
  task automatic source_cycle(input logic [31:0] bit_mask, input string tag);
    check_irq(bit_mask, SOURCES & ~bit_mask, {tag, " raised, own enable off"});
    reg_write(IRQ_EN_OFFSET, SOURCES & ~bit_mask, "IRQ_EN");
    cbr_tb.check_eq(cbr_tb.irq, 1'b0, {tag, " masked source keeps irq low"});
    timed_write(IRQ_EN_OFFSET, SOURCES, 1'b1, {tag, "_enable"});
    check_irq(bit_mask, SOURCES, {tag, " enabled"});
    timed_write(IRQ_RAW_OFFSET, ~bit_mask, 1'b0, {tag, "_clear_others"});
    check_irq(bit_mask, SOURCES, {tag, " other W1C bits"});
    timed_write(IRQ_RAW_OFFSET, bit_mask, 1'b1, {tag, "_clear"});
    check_irq(32'd0, SOURCES, {tag, " cleared"});
    reg_write(IRQ_EN_OFFSET, 32'd0, "IRQ_EN off");
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [       9:0] entries  [SPARES];
    logic [DATA_W-1:0] data;
    logic [CODE_W-1:0] codeword;
    logic [      31:0] status;
    logic [CODE_W-1:0] cells;
    logic [      31:0] value;
    int                cycles;

    cbr_tb.begin_test("regs_irq");
    cbr_tb.sensor_start(SENSOR_PERIOD);
    for (int word = 0; word < 4; word++) data[32*word+:32] = $urandom();
    codeword = cbr_tb.ref_model.encode(data);
    cbr_tb.u_flash.preload_line(1, 3, 0, codeword);
    codeword[100] = ~codeword[100];
    cbr_tb.u_flash.preload_line(1, 3, 1, codeword);
    codeword[5] = ~codeword[5];
    cbr_tb.u_flash.preload_line(1, 3, 2, codeword);

    // Bank 0 log full with a stuck cell in sector 265, so the compaction of
    // its next record write fails the erase
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    for (int slot = 0; slot < LOG_SLOTS; slot++) cbr_tb.preload_record(0, slot, slot + 1, entries);
    cbr_tb.u_flash.stick_cell(0, PSECT_INFO_BASE + 1, STUCK_LINE, STUCK_BIT, 200.0);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    check_irq(32'd0, 32'd0, "after reset");
    cells = cbr_tb.ref_model.read_cells(0, PSECT_INFO_BASE + 1, STUCK_LINE,
                                        cbr_tb.ref_model.ev_code(0));
    cbr_tb.check_eq(cells[STUCK_BIT], 1'b0, "model: stuck cell fails the erase verify");
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test key");

    // ECC corrected
    cbr_tb.host_read_check(host_addr(1, 3, 1, 0), "single error read", 1'b1, 3'd2, cycles);
    source_cycle(IRQ_RAW_ECC_CORR_MASK, "ecc_corr");

    // ECC uncorrectable
    cbr_tb.host_read_check(host_addr(1, 3, 2, 0), "double error read", 1'b1, 3'd2, cycles);
    source_cycle(IRQ_RAW_ECC_UNCORR_MASK, "ecc_uncorr");

    // P/E done with OK, then done with an error
    reg_write(PE_ADDR_OFFSET + PE_STRIDE, (32'd3 << PE_ADDR_SECT_LSB) | 32'd9, "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      reg_write(PE_DATA_OFFSET + PE_STRIDE + 12'(4 * word), data[32*word+:32], "PE_DATA");
    end
    reg_write(PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK, "program 1/3/9");
    wait_pe_done(1, status, "program 1/3/9");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_OK, "program 1/3/9 OK");
    source_cycle(IRQ_RAW_PE_DONE_MASK, "pe_done");
    reg_write(PE_ADDR_OFFSET + PE_STRIDE, (32'd3 << PE_ADDR_SECT_LSB) | 32'd0, "PE_ADDR");
    for (int word = 0; word < 4; word++) begin
      reg_write(PE_DATA_OFFSET + PE_STRIDE + 12'(4 * word), ~data[32*word+:32], "PE_DATA");
    end
    reg_write(PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK, "program 1/3/0 over data");
    wait_pe_done(1, status, "program 1/3/0");
    cbr_tb.check_eq(status[PE_STATUS_STATUS_LSB+:3], PE_NOT_BLANK, "program 1/3/0 NOT_BLANK");
    reg_write(IRQ_RAW_OFFSET, IRQ_RAW_PE_DONE_MASK, "clear PE_DONE");
    source_cycle(IRQ_RAW_PE_ERROR_MASK, "pe_error");

    // Record done on bank 1
    reg_write(REC_CTRL_OFFSET + REC_STRIDE, REC_CTRL_START_MASK, "record write bank 1");
    wait_record_done(1, status, "record write bank 1");
    cbr_tb.check_eq(status, REC_STATUS_DONE_MASK | REC_STATUS_COMMITTED_MASK, "bank 1 committed");
    source_cycle(IRQ_RAW_RECORD_DONE_MASK, "record_done");

    // Record error on bank 0, whose compaction fails
    reg_write(REC_CTRL_OFFSET, REC_CTRL_START_MASK, "record write bank 0");
    wait_record_done(0, status, "record write bank 0");
    cbr_tb.check_eq(status, REC_STATUS_DONE_MASK | REC_STATUS_ERROR_MASK, "bank 0 not committed");
    reg_write(IRQ_RAW_OFFSET, IRQ_RAW_RECORD_DONE_MASK, "clear RECORD_DONE");
    source_cycle(IRQ_RAW_RECORD_ERROR_MASK, "record_error");

    // Several sources at once, cleared in one write
    reg_write(IRQ_EN_OFFSET, SOURCES, "IRQ_EN");
    cbr_tb.host_read_check(host_addr(1, 3, 1, 1), "single error read", 1'b1, 3'd2, cycles);
    cbr_tb.wait_cycles(4);
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, "irq raised by a host read event");
    cbr_tb.host_read_check(host_addr(1, 3, 2, 1), "double error read", 1'b1, 3'd2, cycles);
    check_irq(IRQ_RAW_ECC_CORR_MASK | IRQ_RAW_ECC_UNCORR_MASK, SOURCES, "two sources");
    timed_write(IRQ_RAW_OFFSET, IRQ_RAW_ECC_UNCORR_MASK, 1'b0, "clear_one_of_two");
    check_irq(IRQ_RAW_ECC_CORR_MASK, SOURCES, "one source left");
    timed_write(IRQ_EN_OFFSET, 32'd0, 1'b1, "disable_all");
    check_irq(IRQ_RAW_ECC_CORR_MASK, 32'd0, "raw kept with enables off");
    reg_write(IRQ_RAW_OFFSET, 32'hFFFF_FFFF, "clear all");
    check_irq(32'd0, 32'd0, "all cleared");

    cbr_tb.check_eq(irq_off_edge, 0, "irq changed only at rising edges");
    cbr_tb.note($sformatf("irq changed %0d times", irq_changes));
    cbr_tb.finish();
  end

endmodule
