// =============================================================================
// jtag_status.sv : STATUS data register against the register STATUS
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;
  import cbr_ref_jtag_pkg::STATUS_REGISTER_MASK;

  localparam int unsigned LONG_RESET = 6000;
  localparam int unsigned ERASE_SECTOR = 12;
  localparam int unsigned BUSY_READS = 6;
  localparam logic [31:0] UPPER_MASK = 32'hFFFF_E000;
  localparam int unsigned SNAPSHOT_TCK = 8;

  int unsigned compared;

  // ---------------------------------------------------------------------------
  // Checks
  // ---------------------------------------------------------------------------
  task automatic apb_status(output logic [31:0] value);
    logic slverr;
    cbr_tb.u_apb.read(STATUS_OFFSET, value, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "STATUS read accepted");
  endtask

  // The snapshot lies between the two APB reads when the age bound of the
  // snapshot is idled first, so it is compared only when both reads agree.
  task automatic check_running(input string tag);
    logic [31:0] first;
    logic [31:0] second;
    logic [31:0] value;
    apb_status(first);
    cbr_tb.u_jtag.idle(SNAPSHOT_TCK);
    cbr_tb.u_jtag.read_status(value);
    apb_status(second);
    cbr_tb.check_eq(value & UPPER_MASK, 32'd0, {tag, " bits 31:13"});
    if (first == second) begin
      cbr_tb.check_eq(value, cbr_tb.jtag_model.status_word(second, 1'b0), tag);
      compared++;
    end else begin
      cbr_tb.note($sformatf("%s: STATUS moved from %h to %h, not compared", tag, first, second));
    end
  endtask

  // While rst_n is low the fields with a reset value read it and no bank is
  // ready. The busy flags of the engines have no reset value in the map, so
  // they are not compared. The age bound of the snapshot is idled first.
  task automatic check_in_reset(input string tag);
    logic [31:0] value;
    logic [31:0] compared_bits;
    compared_bits = REG_RESET_MASK[cbr_tb.jtag_model.index_of(STATUS_OFFSET)] |
        STATUS_BANK_READY_MASK | ~STATUS_REGISTER_MASK;
    cbr_tb.u_jtag.idle(SNAPSHOT_TCK);
    cbr_tb.u_jtag.read_status(value);
    cbr_tb.check_eq(cbr_tb.rst_n, 1'b0, {tag, " still in reset at the capture"});
    cbr_tb.check_eq(value & compared_bits, cbr_tb.jtag_model.status_word(STATUS_RESET, 1'b1
                    ) & compared_bits, tag);
  endtask

  // Read while the banks load. bank_ready is still low after the scan, so
  // the snapshot fell in the load.
  task automatic check_loading(input string tag);
    logic [31:0] value;
    cbr_tb.u_jtag.read_status(value);
    if (cbr_tb.bank_ready !== {NUM_BANKS{1'b1}}) begin
      cbr_tb.check_eq(value[cbr_ref_jtag_pkg::STATUS_BOOT_BIT], 1'b1, {tag, " bit 12 in the load"});
      cbr_tb.check_eq(value[STATUS_BANK_READY_LSB+:NUM_BANKS] & ~cbr_tb.bank_ready, 2'b00, {
                      tag, " no bank ready before its pin"});
      compared++;
    end else begin
      cbr_tb.note({tag, ": banks ready before the scan ended, not compared"});
    end
  endtask

  task automatic run(input string tag);
    logic [31:0] value;
    logic        slverr;

    // system reset with the TAP running
    fork
      cbr_tb.reset_dut(LONG_RESET);
      check_in_reset({tag, " in reset"});
    join
    check_loading({tag, " loading"});
    cbr_tb.wait_bank_ready();
    check_running({tag, " ready"});

    // test mode and lock
    cbr_tb.u_apb.write(TEST_CTRL_OFFSET, TEST_KEY, 4'hF, slverr);
    check_running({tag, " test mode"});
    cbr_tb.u_apb.write(TEST_LOCK_OFFSET, TEST_LOCK_LOCK_MASK, 4'hF, slverr);
    check_running({tag, " test lock"});

    // engine busy during an erase of bank 1
    cbr_tb.u_apb.write(PE_ADDR_OFFSET + PE_STRIDE, 32'(ERASE_SECTOR) << PE_ADDR_SECT_LSB, 4'hF,
                       slverr);
    cbr_tb.u_apb.write(PE_CTRL_OFFSET + PE_STRIDE, PE_CTRL_START_MASK | PE_CTRL_OP_MASK, 4'hF,
                       slverr);
    for (int read = 0; read < BUSY_READS; read++) begin
      check_running($sformatf("%s erase read %0d", tag, read));
    end
    do begin
      cbr_tb.wait_cycles(200);
      cbr_tb.u_apb.read(PE_STATUS_OFFSET + PE_STRIDE, value, slverr);
    end while (value[PE_STATUS_DONE_LSB] !== 1'b1);
    check_running({tag, " after the erase"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    cbr_tb.begin_test("jtag_status");
    cbr_tb.u_jtag.trst_pulse();
    check_in_reset("power-up");
    compared = 0;

    cbr_tb.u_jtag.set_period(20ns);
    run("50 MHz");
    cbr_tb.u_jtag.set_period(23ns);
    cbr_tb.u_jtag.set_drift(1ns);
    run("50 MHz drifting");
    cbr_tb.u_jtag.set_period(130ns);
    cbr_tb.u_jtag.set_drift(20ns);
    run("slow");

    cbr_tb.check(compared >= 12, $sformatf("%0d snapshots compared", compared));
    cbr_tb.finish();
  end

endmodule
