// =============================================================================
// bch_host_erased.sv : erased pairs read as all ones in BCH mode
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BCH_BANK = 0;
  localparam int SECDED_BANK = 1;
  localparam int UNTOUCHED = 7;
  localparam int PRELOADED = 8;
  localparam int ERASED = 9;
  localparam int COMMAND_ERASED = 10;

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  // Misses of both lines of a few pairs, each word all ones with OKAY, and no
  // log entry or interrupt
  task automatic read_erased(input int bank, input int sector, input string tag);
    int          cycles;
    logic [31:0] data;
    logic        slverr;
    for (int step = 0; step < 24; step++) begin
      int line;
      line = step < 4 ? step : (step < 8 ? LINES - 12 + step : int'($urandom_range(LINES - 1, 0)));
      cbr_tb.wait_bank_idle(bank);
      cbr_tb.host_read_check(line_addr(bank, sector, line, step % 4), $sformatf(
                             "%s line %0d", tag, line), 1'b1, 3'd2, cycles);
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[0], 32'hFFFF_FFFF, $sformatf(
                      "%s line %0d all ones", tag, line));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[0], 1'b0, $sformatf("%s line %0d OKAY", tag, line));
    end
    cbr_tb.check_eq(cbr_tb.ref_model.corr_count + cbr_tb.ref_model.uncorr_count, 0, {
                    tag, " model log empty"});
    cbr_tb.check_ecc_log(tag, 1'b1);
    cbr_tb.u_apb.read(IRQ_RAW_OFFSET, data, slverr);
    cbr_tb.check_eq(data & 32'h3, 32'h0, {tag, " IRQ_RAW ECC bits"});
  endtask

  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] value;
    logic        slverr;
    int          polls;

    cbr_tb.begin_test("bch_host_erased");
    begin
      string problem;
      problem = cbr_ref_bch_pkg::ref_bch_self_check();
      cbr_tb.check(problem == "", {"pair code reference self check ", problem});
    end
    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 18.0);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    cbr_tb.bch_preload_mode(BCH_BANK, 1'b1, entries);

    // all-ones data through the encoder, and a sector of data erased again
    for (int pair = 0; pair < LINES / 2; pair++) begin
      cbr_tb.bch_preload_pair(BCH_BANK, PRELOADED, pair, '1);
    end
    cbr_tb.bch_preload_sector_random(BCH_BANK, ERASED, 32'hE7A5);
    cbr_tb.u_flash.preload_sector_erased(BCH_BANK, ERASED);
    cbr_tb.bch_preload_sector_random(BCH_BANK, COMMAND_ERASED, 32'hE7A7);
    cbr_tb.preload_sector_random(SECDED_BANK, ERASED, 32'hE7A6);
    cbr_tb.u_flash.preload_sector_erased(SECDED_BANK, ERASED);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BCH_BANK, 1'b1, "bch_host_erased");
    cbr_tb.bch_require_mode(SECDED_BANK, 1'b0, "bch_host_erased");

    read_erased(BCH_BANK, UNTOUCHED, "BCH untouched");
    read_erased(BCH_BANK, PRELOADED, "BCH encoded ones");
    read_erased(BCH_BANK, ERASED, "BCH erased");
    read_erased(SECDED_BANK, ERASED, "SECDED erased");

    // a sector of data erased by a command in BCH mode
    cbr_tb.u_apb.write(PE_ADDR_OFFSET, {7'd0, 9'(COMMAND_ERASED), 16'd0}, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "erase address accepted");
    polls = 0;
    cbr_tb.u_apb.write(PE_CTRL_OFFSET, 32'h101, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "erase accepted");
    do begin
      cbr_tb.u_apb.read(PE_STATUS_OFFSET, value, slverr);
      polls++;
    end while (value[1] !== 1'b1 && polls < 100_000);
    cbr_tb.check(value[1] === 1'b1, "erase done");
    cbr_tb.check_eq(value[6:4], 3'd0, "erase status OK");
    cbr_tb.wait_bank_idle(BCH_BANK);
    read_erased(BCH_BANK, COMMAND_ERASED, "BCH erased by command");

    cbr_tb.finish();
  end

endmodule
