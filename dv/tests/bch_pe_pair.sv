// =============================================================================
// bch_pe_pair.sv : pair programs, odd lines and blank checks in BCH mode
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"

  localparam int BANK = 0;
  localparam int OTHER = 1;
  localparam int TIMEOUT = 200_000;

  // ---------------------------------------------------------------------------
  // One pair program checked against the model and the pins
  // ---------------------------------------------------------------------------
  task automatic program_pair(input int sector, input int line, input bch_data_t data,
                              input string tag);
    ref_pair_t    target;
    bch_pe_seen_t expected;
    bch_pe_seen_t seen;
    int           psect;
    psect  = cbr_tb.ref_model.phys_sector(BANK, sector);
    target = ref_bch_encode(data);
    cbr_tb.check(bch_blank_ok(BANK, psect, line, target[0]) && bch_blank_ok(
                 BANK, psect, line + 1, target[1]), {tag, " pair blank in the model"});
    expected.status            = int'(PE_OK);
    expected.pulses            = bch_predict_pulses(BANK, psect, line, target[0], '0, 255);
    expected.pulses_second     = bch_predict_pulses(BANK, psect, line + 1, target[1], '0, 255);
    expected.unverified_first  = 0;
    expected.unverified_second = 0;
    cbr_tb.note($sformatf(
                "%s expects %0d and %0d pulses", tag, expected.pulses, expected.pulses_second));
    bch_clear_pulses();
    bch_program_start(BANK, sector, line, data, tag);
    bch_pe_wait(BANK, TIMEOUT, seen, tag);
    bch_check_pe(seen, expected, tag);
    cbr_tb.check_eq(bch_pulses_at(BANK, psect, line), expected.pulses, {tag, " pulses on line 2k"});
    cbr_tb.check_eq(bch_pulses_at(BANK, psect, line + 1), expected.pulses_second, {
                    tag, " pulses on line 2k + 1"});
    cbr_tb.check_eq(bch_unverified(BANK, psect, line, target[0]) + bch_unverified(
                    BANK, psect, line + 1, target[1]), 0, {tag, " cells pass program verify"});
    bch_host_line(BANK, sector, line, 1'b1, data, tag);
    bch_host_line(BANK, sector, line + 1, 1'b1, data, tag);
  endtask

  // A command that must end with the given status, no pulse, no HV request
  // and, for an odd line, no read either
  task automatic program_refused(input int sector, input int line, input bch_data_t data,
                                 input pe_status_e status, input string tag);
    bch_pe_seen_t expected;
    bch_pe_seen_t seen;
    int           strobes;
    int           rises;
    int           psect;
    psect                      = cbr_tb.ref_model.phys_sector(BANK, sector);
    expected.status            = int'(status);
    expected.pulses            = 0;
    expected.pulses_second     = 0;
    expected.unverified_first  = 0;
    expected.unverified_second = 0;
    cbr_tb.wait_bank_idle(BANK);
    bch_clear_pulses();
    strobes = bch_strobes[BANK];
    rises   = bch_hv_rises[BANK];
    bch_program_start(BANK, sector, line, data, tag);
    bch_pe_wait(BANK, TIMEOUT, seen, tag);
    bch_check_pe(seen, expected, tag);
    cbr_tb.check_eq(bch_line_pulses[BANK].num(), 0, {tag, " no program pulse at the macro"});
    cbr_tb.check_eq(bch_hv_rises[BANK], rises, {tag, " no HV request"});
    if (status == PE_ODD_LINE) begin
      cbr_tb.check_eq(bch_strobes[BANK], strobes, {tag, " no read strobe"});
    end
    cbr_tb.check_eq(psect, sector, {tag, " sector unmapped"});
  endtask

  task automatic check_no_candidate(input int bank, input string tag);
    logic [31:0] value;
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, bank), value, {tag, " PE_CAND"});
    cbr_tb.check_eq(value[31], 1'b0, {tag, " no repair candidate"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic         [ 9:0] entries         [SPARES];
    bch_data_t           data            [     4];
    bch_data_t           written;
    ref_pair_t           target;
    bch_pe_seen_t        seen;
    logic         [31:0] value;
    int                  bit_index;
    int                  expected_secded;

    cbr_tb.begin_test("bch_pe_pair");
    cbr_tb.u_flash.set_steps(BCH_PROG_STEP, 0.0, BCH_ERASE_STEP, 0.0);
    foreach (data[index]) data[index] = bch_random_data();

    // bank 0 in BCH mode by its record, bank 1 without a record
    bch_empty_table(entries);
    bch_preload_record(BANK, int'(PSECT_INFO_BASE), 0, 1, entries, 1'b1);

    // sector 13: a written pair at lines 40 and 41, one programmed cell in
    // line 43 where the next data must stay 1
    written = bch_random_data();
    bch_preload_pair(BANK, 13, 40, written);
    target    = ref_bch_encode(data[3]);
    bit_index = 0;
    while (!target[1][bit_index]) bit_index++;
    cbr_tb.u_flash.force_threshold(BANK, 13, 43, bit_index, 200.0);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(bch_model_mode(BANK) && !bch_model_mode(OTHER),
                 "model: bank 0 BCH, bank 1 SECDED");
    cbr_tb.bch_require_mode(BANK, 1'b1, "boot");
    bch_check_mode(BANK, 1'b1, 1'b1, "boot");
    cbr_tb.bch_require_mode(OTHER, 1'b0, "boot");
    bch_check_mode(OTHER, 1'b0, 1'b0, "boot");

    // PE_DATA_HI holds its words
    for (int word = 0; word < 4; word++) begin
      reg_write(pe_reg(BCH_PE_DATA_HI_OFFSET, BANK) + 12'(4 * word), 32'hA5C3_0000 + 32'(word),
                "PE_DATA_HI");
      reg_read(pe_reg(BCH_PE_DATA_HI_OFFSET, BANK) + 12'(4 * word), value, "PE_DATA_HI");
      cbr_tb.check_eq(value, 32'hA5C3_0000 + 32'(word), $sformatf("PE_DATA_HI%0d read back", word));
    end

    // Pair programs: inside, first and last pair of a sector
    program_pair(10, 20, data[0], "pair 10/20");
    program_pair(11, 0, data[1], "pair 11/0");
    program_pair(12, LINES - 2, data[2], "pair 12/510");
    bch_host_line(BANK, 10, 20, 1'b1, data[0], "pair 10/20 again");
    check_no_candidate(BANK, "after pair programs");

    // Odd line: refused at once
    program_refused(14, 23, data[3], PE_ODD_LINE, "odd line 14/23");
    program_refused(14, LINES - 1, data[3], PE_ODD_LINE, "odd line 14/511");
    check_no_candidate(BANK, "after odd lines");
    reg_read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, "IRQ_RAW");
    cbr_tb.check(value[cbr_regs_pkg::IRQ_RAW_PE_ERROR_LSB] === 1'b1, "PE_ERROR raised by ODD_LINE");
    bch_host_line(BANK, 14, 22, 1'b1, {256{1'b1}}, "odd line pair still erased");

    // Not blank in line 2k: the written pair 13/40
    target = ref_bch_encode(~written);
    cbr_tb.check(!bch_blank_ok(BANK, 13, 40, target[0]), "model: line 13/40 not blank");
    program_refused(13, 40, ~written, PE_NOT_BLANK, "not blank 13/40");
    bch_host_line(BANK, 13, 40, 1'b1, written, "not blank 13/40 unchanged");
    bch_host_line(BANK, 13, 41, 1'b1, written, "not blank 13/40 unchanged");

    // Not blank in line 2k + 1 only: line 42 must stay erased
    target = ref_bch_encode(data[3]);
    cbr_tb.check(bch_blank_ok(BANK, 13, 42, target[0]) && !bch_blank_ok(BANK, 13, 43, target[1]),
                 "model: line 13/42 blank, line 13/43 not blank");
    program_refused(13, 42, data[3], PE_NOT_BLANK, "not blank 13/43");
    cbr_tb.check_eq(cbr_tb.u_flash.read_ideal(BANK, 13, 42, cbr_tb.ref_model.blank_code(BANK)),
                    {CODE_W{1'b1}}, "line 13/42 still erased");
    check_no_candidate(BANK, "after not blank");

    // The SECDED bank programs an odd line as one line
    target[0]       = cbr_tb.ref_model.encode(data[0][127:0]);
    expected_secded = bch_predict_pulses(OTHER, 14, 23, target[0], '0, 255);
    bch_clear_pulses();
    bch_program_start(OTHER, 14, 23, data[0], "SECDED bank odd line");
    bch_pe_wait(OTHER, TIMEOUT, seen, "SECDED bank odd line");
    cbr_tb.check_eq(seen.status, int'(PE_OK), "SECDED bank odd line status");
    cbr_tb.check_eq(seen.pulses, expected_secded, "SECDED bank odd line PULSES");
    cbr_tb.check_eq(seen.pulses_second, 0, "SECDED bank PE_RESULT.PULSES_SECOND");
    cbr_tb.check_eq(bch_pulses_at(OTHER, 14, 22), 0, "SECDED bank line 22 untouched");
    cbr_tb.check_eq(bch_pulses_at(OTHER, 14, 24), 0, "SECDED bank line 24 untouched");
    begin
      int cycles;
      for (int word = 0; word < 4; word++) begin
        cbr_tb.host_read_check(host_addr(OTHER, 14, 23, word), "SECDED bank read", 1'b0, 3'd2,
                               cycles);
      end
    end

    cbr_tb.finish();
  end

endmodule
