// =============================================================================
// jtag_access.sv : register access and snapshots over the TAP
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // JTAG driver, tck at 50 MHz
  // ---------------------------------------------------------------------------
  task automatic step(input logic mode, input logic data, output logic out);
    #10 cbr_tb.tck = 1'b0;
    #1 cbr_tb.tms = mode;
    cbr_tb.tdi = data;
    #9 cbr_tb.tck = 1'b1;
    out = cbr_tb.tdo;
  endtask

  task automatic steps(input logic mode, input int count);
    logic out;
    repeat (count) step(mode, 1'b0, out);
  endtask

  task automatic ir_scan(input logic [IR_W-1:0] code);
    logic out;
    steps(1'b1, 2);
    steps(1'b0, 2);
    for (int i = 0; i < IR_W; i++) step(i == IR_W - 1, code[i], out);
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  task automatic dr_scan(input int length, input logic [63:0] data, output logic [63:0] captured);
    logic out;
    captured = '0;
    steps(1'b1, 1);
    steps(1'b0, 2);
    for (int i = 0; i < length; i++) begin
      step(i == length - 1, data[i], out);
      captured[i] = out;
    end
    steps(1'b1, 1);
    steps(1'b0, 1);
  endtask

  // ---------------------------------------------------------------------------
  // Test
  // ---------------------------------------------------------------------------
  localparam logic [REG_ACCESS_W-1:0] POLL = {1'b0, 10'h3FF, 32'h0};

  initial begin
    logic [63:0] captured;
    logic [31:0] value;
    logic        slverr;

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("jtag_access");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.trst_n = 1'b1;
    steps(1'b1, 6);
    steps(1'b0, 1);

    // IDCODE after Test-Logic-Reset
    dr_scan(32, '0, captured);
    cbr_tb.check_eq(captured[31:0], IDCODE_DEFAULT, "IDCODE");

    // read of ID, then a poll for its result
    ir_scan(IR_REG_ACCESS);
    dr_scan(REG_ACCESS_W, 64'({1'b0, 10'(cbr_regs_pkg::ID_OFFSET >> 2), 32'h0}), captured);
    cbr_tb.check_eq(captured[REG_ACCESS_W-1:0], 0, "first capture DONE with 0");
    steps(1'b0, 4);
    dr_scan(REG_ACCESS_W, 64'(POLL), captured);
    cbr_tb.check_eq(captured[33:0], {BRIDGE_DONE, cbr_regs_pkg::ID_RESET}, "ID over JTAG");

    // write of IRQ_EN, seen over APB
    dr_scan(REG_ACCESS_W, 64'({1'b1, 10'(cbr_regs_pkg::IRQ_EN_OFFSET >> 2), 32'h1}), captured);
    steps(1'b0, 4);
    dr_scan(REG_ACCESS_W, 64'(POLL), captured);
    cbr_tb.check_eq(captured[33:0], {BRIDGE_DONE, 32'h0}, "IRQ_EN write DONE");
    cbr_tb.u_apb.read(cbr_regs_pkg::IRQ_EN_OFFSET, value, slverr);
    cbr_tb.check_eq(value, 32'h1, "IRQ_EN written over JTAG");

    // STATUS snapshot against the STATUS register
    ir_scan(IR_STATUS);
    steps(1'b0, 8);
    dr_scan(JTAG_STATUS_W, '0, captured);
    cbr_tb.u_apb.read(cbr_regs_pkg::STATUS_OFFSET, value, slverr);
    cbr_tb.check_eq(captured[31:0], {19'd0, 1'b0, value[11:0]}, "STATUS snapshot");
    cbr_tb.finish();
  end

endmodule
