// =============================================================================
// patrol_skip.sv : uncorrectable sector made a candidate and skipped
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int FIRST = 100;
  localparam int BAD = 101;
  localparam int LAST = 102;
  localparam int BAD_LINE = 77;

  function automatic void flip_cell(input int bank, input int psect, input int line,
                                    input int bit_index);
    real threshold;
    threshold = cbr_tb.u_flash.peek_threshold(bank, psect, line, bit_index);
    cbr_tb.u_flash.force_threshold(bank, psect, line, bit_index,
                                   threshold < real'(cbr_tb.ref_model.nominal_ref) ? 170.0 : 90.0);
  endfunction

  initial begin
    patrol_scan_t   round_one[$];
    patrol_scan_t   round_two[$];
    patrol_scan_t   expected [$];
    logic    [31:0] value;

    patrol_bench_start("patrol_skip");
    for (int sector = FIRST; sector <= LAST; sector++) begin
      cbr_tb.preload_sector_random(0, sector, 32'h9600 + sector);
    end
    flip_cell(0, BAD, BAD_LINE, 3);
    flip_cell(0, BAD, BAD_LINE, 90);
    patrol_bench_ready();

    // Bank 1 has an empty range, so a round is bank 0 alone
    set_range(0, FIRST, LAST);
    set_range(1, 1, 0);
    patrol_on(1'b1);
    patrol.predict_round(round_one);
    patrol.predict_round(round_two);
    cbr_tb.check(round_one.size() == 3 && round_one[1].status == SCAN_UNCORRECTABLE,
                 "model: sector 101 uncorrectable in round 1");
    cbr_tb.check(round_two.size() == 2 && round_two[1].lsect == LAST,
                 "model: sector 101 skipped in round 2");
    expected = {round_one, round_two};

    wait_segments(expected.size() + 1, (expected.size() + 1) * SCAN_TIMEOUT, "two rounds");
    patrol_off();
    foreach (expected[index]) check_segment(index, expected[index], "two rounds");

    reg_read(pe_reg(PE_CAND_OFFSET, 0), value, "PE_CAND");
    cbr_tb.check_eq(value[PE_CAND_VALID_LSB], 1'b1, "candidate made by the patrol");
    cbr_tb.check_eq(field(value, PE_CAND_LSECT_MASK, PE_CAND_LSECT_LSB), BAD, "candidate sector");
    cbr_tb.check_eq(field(value, PE_CAND_KIND_MASK, PE_CAND_KIND_LSB),
                    PE_CAND_KIND_SCAN_UNCORRECTABLE, "candidate kind");
    check_patrol_registers("after two rounds");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
