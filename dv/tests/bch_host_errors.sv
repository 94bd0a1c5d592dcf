// =============================================================================
// bch_host_errors.sv : host pair reads with 0 to 3 errors
// =============================================================================

module cbr_test;
  import cbr_pkg::*;

  localparam int BANK = 1;
  localparam int SECTOR = 40;
  localparam int PAIRS = 192;

  // Where the errors of a pair go: lines allowed, cell kinds allowed
  localparam int PLACES = 6;
  localparam bit [1:0] PLACE_LINES[PLACES] = '{2'b11, 2'b01, 2'b10, 2'b11, 2'b01, 2'b10};
  localparam bit [1:0] PLACE_KINDS[PLACES] = '{2'b11, 2'b01, 2'b01, 2'b10, 2'b10, 2'b10};

  // outcomes of the reference decode, by errors planted and bits corrected
  int outcome[4][4];
  int uncorrectable[4];

  function automatic logic [31:0] line_addr(input int line, input int word);
    return {10'd0, 1'(BANK), 8'(SECTOR), 9'(line), 2'(word), 2'b00};
  endfunction

  task automatic check_irq(input bit corr, input bit uncorr, input string tag);
    logic [31:0] data;
    logic        slverr;
    cbr_tb.u_apb.read(cbr_regs_pkg::IRQ_RAW_OFFSET, data, slverr);
    cbr_tb.check_eq(data & 32'h3, {30'd0, uncorr, corr}, {tag, " IRQ_RAW ECC bits"});
    cbr_tb.u_apb.write(cbr_regs_pkg::IRQ_RAW_OFFSET, 32'h3, 4'hF, slverr);
  endtask

  // The requested line is read twice, then the other line of the pair
  // twice. Only a line read through a correctable pair is filled, so its
  // second read hits, and the first read of the other line always misses.
  task automatic read_pair(input int pair, input int errors, input string cells);
    cbr_ref_bch_pkg::ref_bch_result_t decoded;
    int                               first;
    int                               word;
    int                               cycles;
    int                               corr_before;
    int                               uncorr_before;
    string                            tag;

    decoded = cbr_tb.ref_model.pair_decode(BANK, SECTOR, 2 * pair,
                                           cbr_tb.ref_model.nominal_code(BANK),
                                           cbr_tb.ref_model.nominal_code(BANK));
    if (decoded.uncorrectable) uncorrectable[errors]++;
    else outcome[errors][decoded.corrected]++;
    tag = $sformatf("pair %0d with %0d errors at%s (%s)", pair, errors, cells,
                    decoded.uncorrectable ? "uncorrectable" :
                    $sformatf("%0d corrected", decoded.corrected));

    first         = 2 * pair + (pair / 2) % 2;
    word          = int'($urandom_range(3, 0));
    corr_before   = cbr_tb.ref_model.corr_count;
    uncorr_before = cbr_tb.ref_model.uncorr_count;
    for (int read = 0; read < 4; read++) begin
      cbr_tb.wait_bank_idle(BANK);
      cbr_tb.host_read_check(line_addr(read < 2 ? first : first ^ 1, (word + read) % 4),
                             $sformatf("%s read %0d", tag, read), 1'b1, 3'd2, cycles);
    end
    cbr_tb.check_ecc_log(tag, 1'b1);
    check_irq(cbr_tb.ref_model.corr_count != corr_before,
              cbr_tb.ref_model.uncorr_count != uncorr_before, tag);
  endtask

  initial begin
    string cells[PAIRS];

    cbr_tb.begin_test("bch_host_errors");
    cbr_tb.u_flash.set_cells(88.0, 4.0, 168.0, 4.0, 0.0, 18.0);
    begin
      logic [9:0] entries[SPARES];
      for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
      cbr_tb.bch_preload_mode(BANK, 1'b1, entries);
    end
    cbr_tb.bch_preload_sector_random(BANK, SECTOR, 32'hB0E1);
    for (int pair = 0; pair < PAIRS; pair++) begin
      cells[pair] = cbr_tb.bch_inject(BANK, SECTOR, pair, pair % 4, PLACE_LINES[(pair/4)%PLACES],
                                      PLACE_KINDS[(pair/4)%PLACES]);
    end

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BANK, 1'b1, "bch_host_errors");
    cbr_tb.bch_require_mode(1 - BANK, 1'b0, "bch_host_errors");

    for (int pair = 0; pair < PAIRS; pair++) read_pair(pair, pair % 4, cells[pair]);

    // the counters clear on any write, and the log goes on
    begin
      logic slverr;
      cbr_tb.u_apb.write(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, 32'd0, 4'hF, slverr);
      cbr_tb.u_apb.write(cbr_regs_pkg::ECC_UNCORR_COUNT_OFFSET, 32'd0, 4'hF, slverr);
      cbr_tb.ref_model.corr_count   = 0;
      cbr_tb.ref_model.uncorr_count = 0;
    end
    cbr_tb.wait_bank_idle(BANK);
    begin
      int cycles;
      // two misses of other sectors empty both buffers of the bank
      cbr_tb.host_read_check({10'd0, 1'(BANK), 8'(SECTOR + 1), 9'd0, 4'd0}, "flush 0", 1'b0, 3'd2,
                             cycles);
      cbr_tb.host_read_check({10'd0, 1'(BANK), 8'(SECTOR + 2), 9'd0, 4'd0}, "flush 1", 1'b0, 3'd2,
                             cycles);
    end
    for (int pair = 1; pair < 8; pair++) read_pair(pair, pair % 4, cells[pair]);

    // each class of the planted patterns was met
    for (int errors = 0; errors < 3; errors++) begin
      cbr_tb.check(outcome[errors][errors] > 0, $sformatf(
                   "pairs with %0d errors corrected %0d bits", errors, errors));
      cbr_tb.check(uncorrectable[errors] == 0, $sformatf(
                   "no pair with %0d errors uncorrectable", errors));
    end
    cbr_tb.check(uncorrectable[3] > 0, "pairs with 3 errors found uncorrectable");
    cbr_tb.note($sformatf(
                "pairs by errors planted: 0 -> %0d clean; 1 -> %0d; 2 -> %0d; 3 -> %0d uncorrectable, %0d miscorrected",
                outcome[0][0], outcome[1][1], outcome[2][2], uncorrectable[3],
                outcome[3][1] + outcome[3][2]));

    cbr_tb.finish();
  end

endmodule
