// =============================================================================
// host_suspend.sv : host reads served by suspending an erase pulse
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int ERASED_SECTOR = 90;
  localparam int READ_SECTOR = 91;

  // Wait bound of a read that meets an erase pulse: the suspend wait, the
  // rest of a resumed pulse's minimum, one settle at nominal and the miss.
  localparam int SETTLE_CYCLES = 100;

  function automatic logic [31:0] line_addr(input int sector, input int line, input int word);
    return {10'd0, 1'(BANK), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  initial begin
    logic [31:0] value;
    logic        slverr;
    int          cycles;
    int          bound;
    int          reads_in_pulse;
    int          polls;

    cbr_tb.begin_test("host_suspend");
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    cbr_tb.preload_sector_random(BANK, ERASED_SECTOR, 32'hE001);
    cbr_tb.preload_sector_random(BANK, READ_SECTOR, 32'hE002);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    bound = int'(SUSPEND_CYCLES_RESET) + int'(RESUME_MIN_RESET) + SETTLE_CYCLES
          + cbr_tb.ref_model.rd_wait + 3;

    // erase through the registers
    cbr_tb.u_apb.write(PE_ADDR_OFFSET, {7'd0, 9'(ERASED_SECTOR), 16'd0}, 4'hF, slverr);
    cbr_tb.u_apb.write(PE_CTRL_OFFSET, 32'h101, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "erase accepted");

    // reads of another sector while the pulses run, each a new line
    reads_in_pulse = 0;
    for (int read = 0; read < 12; read++) begin
      while (cbr_tb.fm_erase_en[BANK] !== 1'b1 && cbr_tb.fm_hv_req[BANK] === 1'b1) begin
        @(posedge cbr_tb.clk);
      end
      cbr_tb.wait_cycles($urandom_range(300, 20));
      if (cbr_tb.fm_erase_en[BANK] === 1'b1) reads_in_pulse++;
      cbr_tb.host_read_check(line_addr(READ_SECTOR, 3 * read, read % 4), $sformatf(
                             "read %0d during erase", read), 1'b0, 3'd2, cycles);
      cbr_tb.check(cycles <= bound, $sformatf(
                   "read %0d within the suspend bound (%0d <= %0d)", read, cycles, bound));
      if (cbr_tb.fm_hv_req[BANK] !== 1'b1) break;
    end
    cbr_tb.check(reads_in_pulse > 0, "at least one read met an erase pulse");
    cbr_tb.note($sformatf("%0d reads issued during an erase pulse", reads_in_pulse));

    // the erase still ends and verifies
    polls = 0;
    do begin
      cbr_tb.u_apb.read(PE_STATUS_OFFSET, value, slverr);
      polls++;
    end while (value[1] !== 1'b1 && polls < 100_000);
    cbr_tb.check(value[1] === 1'b1, "erase done");
    cbr_tb.check_eq(value[6:4], 3'd0, "erase status OK");
    cbr_tb.check(cbr_tb.ref_model.erase_verified(BANK, ERASED_SECTOR),
                 "sector below the erase-verify code");
    cbr_tb.wait_bank_idle(BANK);
    cbr_tb.host_read_check(line_addr(ERASED_SECTOR, 77, 0), "erased sector", 1'b1, 3'd2, cycles);
    cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], 32'hFFFF_FFFF, "erased word");

    cbr_tb.finish();
  end

endmodule
