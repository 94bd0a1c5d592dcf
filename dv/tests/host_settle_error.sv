// =============================================================================
// host_settle_error.sv : host reads while the nominal code never settles
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int SETTLE_LIMIT = 200;

  // ---------------------------------------------------------------------------
  // Register access
  // ---------------------------------------------------------------------------
  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Strobes against the model's own settling state
  // ---------------------------------------------------------------------------
  int unsigned strobe_faults;

  always @(negedge cbr_tb.clk) begin
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      if (cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[bank] === 1'b1
          && cbr_tb.u_flash.settling[bank]) begin
        strobe_faults++;
        cbr_tb.note($sformatf("strobe bank %0d before its code settled", bank));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // A read that must end with ERROR
  // ---------------------------------------------------------------------------
  // The data phase may last SETTLE_TIMEOUT + RD_WAIT + 3 cycles at most. The
  // read runs beside a guard of twice that, so a hung bus fails here rather
  // than at the watchdog.
  int errors_seen;
  int longest_error;

  task automatic error_read(input logic [31:0] addr, input string tag);
    logic [31:0] data;
    logic        resp;
    int          cycles;
    int          bound;
    bit          ended;

    bound = SETTLE_LIMIT + cbr_tb.ref_model.rd_wait + 3;
    ended = 1'b0;
    fork
      begin
        cbr_tb.u_ahb.read(addr, 3'd2, data, resp, cycles);
        ended = 1'b1;
      end
      cbr_tb.wait_cycles(2 * bound);
    join_any
    disable fork;
    cbr_tb.check(ended, $sformatf("%s read ended within %0d cycles", tag, 2 * bound));
    if (!ended) cbr_tb.finish();
    cbr_tb.check_eq(resp, 1'b1, {tag, " ERROR response"});
    cbr_tb.check(cbr_tb.u_ahb.item_error_ok[0], {tag, " two-cycle ERROR"});
    cbr_tb.check(cycles <= bound, $sformatf("%s ended after %0d cycles, bound %0d", tag, cycles,
                                            bound));
    if (cycles > longest_error) longest_error = cycles;
    errors_seen++;
  endtask

  // ---------------------------------------------------------------------------
  // Steps
  // ---------------------------------------------------------------------------
  // Bank 0 is moved to a new nominal code whose settle-done never rises.
  // Every host read of it ends with ERROR and the next one tries again,
  // while bank 1 serves reads at the same code. Once settle-done works
  // again, the next read of bank 0 returns its data.
  initial begin
    int          cycles;
    int          nominal;
    logic [31:0] last_error;
    logic [31:0] value;
    logic        slverr;

    @(negedge cbr_tb.clk);
    cbr_tb.begin_test("host_settle_error");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_sector_random(bank, 40 + bank, 32'h8400 + bank);
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    reg_write(cbr_regs_pkg::TEST_CTRL_OFFSET, cbr_regs_pkg::TEST_KEY, "test mode");
    reg_write(cbr_regs_pkg::CFG_SETTLE_TIMEOUT_OFFSET, 32'(SETTLE_LIMIT), "settle time-out");
    cbr_tb.wait_banks_idle();

    nominal = cbr_tb.ref_model.nominal_ref;
    cbr_tb.u_flash.set_settle_stuck(0, 1'b1);
    cbr_tb.ref_model.nominal_ref = nominal + 1;
    reg_write(cbr_regs_pkg::CFG_NOMINAL_REF_OFFSET, 32'(nominal + 1), "new nominal");

    // errors on bank 0, served reads on bank 1
    for (int index = 0; index < 3; index++) begin
      last_error = line_addr(0, 40, 10 + index, index);
      error_read(last_error, $sformatf("bank 0 read %0d", index));
      cbr_tb.host_read_check(line_addr(1, 41, 10 + index, index), $sformatf("bank 1 read %0d",
                             index), 1'b0, 3'd2, cycles);
    end
    cbr_tb.wait_cycles(SETTLE_LIMIT / 3);
    last_error = line_addr(0, 40, 20, 3);
    error_read(last_error, "bank 0 read after a pause");

    // settle-done works again, so the next settle of bank 0 succeeds
    cbr_tb.u_flash.set_settle_stuck(0, 1'b0);
    cbr_tb.host_read_check(line_addr(0, 40, 30, 2), "bank 0 after the fault", 1'b0, 3'd2, cycles);
    cbr_tb.check(cycles <= 2 * SETTLE_LIMIT + 120, $sformatf(
                 "bank 0 read after the fault waited %0d cycles", cycles));
    cbr_tb.host_read_check(line_addr(0, 40, 30, 3), "bank 0 hit", 1'b1, 3'd2, cycles);

    // log registers, once the register block counts settle errors
    if ($test$plusargs("settle_regs")) begin
      cbr_tb.apb_check(cbr_regs_pkg::SETTLE_ERR_COUNT_OFFSET, 32'(errors_seen), "SETTLE_ERR_COUNT");
      cbr_tb.apb_check(cbr_regs_pkg::SETTLE_ERR_ADDR_OFFSET, last_error & 32'h003F_FFFF,
                       "SETTLE_ERR_ADDR");
      cbr_tb.u_apb.read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, slverr);
      cbr_tb.check_eq(slverr, 1'b0, "IRQ_RAW read accepted");
      cbr_tb.check_eq(value[cbr_regs_pkg::IRQ_RAW_HOST_SETTLE_LSB], 1'b1, "HOST_SETTLE raised");
    end else begin
      cbr_tb.note("settle log registers not checked, +settle_regs not given");
    end

    cbr_tb.ref_model.nominal_ref = nominal;
    reg_write(cbr_regs_pkg::CFG_NOMINAL_REF_OFFSET, 32'(nominal), "nominal restored");
    cbr_tb.wait_banks_idle();
    cbr_tb.host_read_check(line_addr(0, 40, 31, 0), "bank 0 at the old nominal", 1'b1, 3'd2, cycles);

    cbr_tb.measure("host_settle_error_longest", real'(longest_error));
    cbr_tb.check_eq(errors_seen, 4, "ERROR responses");
    cbr_tb.check_eq(strobe_faults, 0, "every strobe after the macro settled");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
