// =============================================================================
// bch_pe_stuck.sv : pair program with a stuck cell, then its relocation
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"

  localparam int BANK = 0;
  localparam int SECTOR = 20;
  localparam int PAIR = 8;
  localparam int LINE = 2 * PAIR;
  localparam int TIMEOUT = 200_000;
  localparam int REPAIR_TIMEOUT = 4_000_000;
  localparam int SECOND_SECTOR = 21;
  localparam int SECOND_LINE = 6;

  // ECC_CORR_COUNT and ECC_CORR_ADDR
  task automatic read_corr(output int count, output logic [31:0] addr, input string tag);
    logic [31:0] value;
    reg_read(cbr_regs_pkg::ECC_CORR_COUNT_OFFSET, value, {tag, " ECC_CORR_COUNT"});
    count = int'(value);
    reg_read(cbr_regs_pkg::ECC_CORR_ADDR_OFFSET, addr, {tag, " ECC_CORR_ADDR"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic             [       9:0] entries         [SPARES];
    logic             [       9:0] expected        [SPARES];
    bch_data_t                     written         [int];
    bch_data_t                     data;
    ref_pair_t                     target;
    ref_bch_result_t               decoded;
    bch_pe_seen_t                  seen;
    bch_pe_seen_t                  predicted;
    bch_repair_seen_t              repair;
    repair_status_e                repair_expected;
    logic             [CODE_W-1:0] stuck;
    logic             [      31:0] value;
    logic             [      31:0] corr_addr;
    int                            stuck_bit;
    int                            limit;
    int                            corr_before;
    int                            corr_after;
    int                            spare;
    bit                            record_written;
    bch_data_t                     second;
    ref_pair_t                     second_pair;
    logic             [CODE_W-1:0] second_stuck;
    int                            second_bit;

    cbr_tb.begin_test("bch_pe_stuck");
    cbr_tb.u_flash.set_steps(BCH_PROG_STEP, 0.0, BCH_ERASE_STEP, 0.0);
    limit = int'(PROG_MAX_PULSES_RESET);
    data  = bch_random_data();

    // BCH bank, a few written pairs, and a target-0 cell of line 2k that no
    // pulse moves, at a threshold that reads 1 at nominal
    bch_empty_table(entries);
    bch_preload_record(BANK, int'(PSECT_INFO_BASE), 0, 1, entries, 1'b1);
    bch_preload_pairs(BANK, SECTOR, 0, 6, 32'h57C0, written);
    target    = ref_bch_encode(data);
    stuck_bit = 0;
    while (target[0][stuck_bit]) stuck_bit++;
    stuck            = '0;
    stuck[stuck_bit] = 1'b1;
    cbr_tb.u_flash.stick_cell(BANK, SECTOR, LINE, stuck_bit, 100.0);

    // a second pair whose stuck cell is in line 2k + 1
    second      = bch_random_data();
    second_pair = ref_bch_encode(second);
    second_bit  = 0;
    while (second_pair[1][second_bit]) second_bit++;
    second_stuck             = '0;
    second_stuck[second_bit] = 1'b1;
    cbr_tb.u_flash.stick_cell(BANK, SECOND_SECTOR, SECOND_LINE + 1, second_bit, 100.0);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(bch_model_mode(BANK), "model: bank 0 in BCH mode");
    cbr_tb.bch_require_mode(BANK, 1'b1, "boot");
    bch_check_mode(BANK, 1'b1, 1'b1, "boot");

    // Pair program: line 2k exhausts, line 2k + 1 still runs its loop
    predicted.status            = int'(PE_EXHAUSTED);
    predicted.pulses            = bch_predict_pulses(BANK, SECTOR, LINE, target[0], stuck, limit);
    predicted.pulses_second     = bch_predict_pulses(BANK, SECTOR, LINE + 1, target[1], '0, limit);
    predicted.unverified_first  = 1;
    predicted.unverified_second = 0;
    cbr_tb.check_eq(predicted.pulses, limit, "model: line 2k needs the pulse limit");
    cbr_tb.check(predicted.pulses_second > 0, "model: line 2k + 1 needs pulses");
    bch_clear_pulses();
    bch_program_start(BANK, SECTOR, LINE, data, "stuck pair");
    bch_pe_wait(BANK, TIMEOUT, seen, "stuck pair");
    bch_check_pe(seen, predicted, "stuck pair");
    cbr_tb.check_eq(bch_pulses_at(BANK, SECTOR, LINE), limit, "pulses on line 2k at the macro");
    cbr_tb.check_eq(bch_pulses_at(BANK, SECTOR, LINE + 1), predicted.pulses_second,
                    "pulses on line 2k + 1 at the macro");
    cbr_tb.check_eq(bch_unverified(BANK, SECTOR, LINE, target[0]), 1,
                    "cells: one unverified cell in line 2k");
    cbr_tb.check_eq(bch_unverified(BANK, SECTOR, LINE + 1, target[1]), 0,
                    "cells: line 2k + 1 verified");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, BANK), value, "PE_CAND");
    cbr_tb.check_eq(value,
                    cbr_regs_pkg::PE_CAND_VALID_MASK |
                        (32'(cbr_regs_pkg::PE_CAND_KIND_PROGRAM) << cbr_regs_pkg::PE_CAND_KIND_LSB) |
                        (32'(LINE) << cbr_regs_pkg::PE_CAND_LINE_LSB) | 32'(SECTOR),
                    "program candidate names line 2k");

    // Both lines read through the decoder with one corrected bit
    decoded = bch_model_pair(BANK, SECTOR, LINE);
    cbr_tb.check_eq(decoded.corrected, 1, "model: pair decodes with one correction");
    read_corr(corr_before, corr_addr, "before reads");
    bch_host_line(BANK, SECTOR, LINE, 1'b1, data, "stuck pair line 2k");
    bch_host_line(BANK, SECTOR, LINE + 1, 1'b1, data, "stuck pair line 2k + 1");
    read_corr(corr_after, corr_addr, "after reads");
    cbr_tb.check_eq(corr_after - corr_before, 2, "one corrected count per pair miss");
    cbr_tb.check_eq(corr_addr[BCH_CORR_BITS_LSB+:2], 2'd1, "ECC_CORR_ADDR.BITS");
    cbr_tb.check_eq(corr_addr[21:0], host_addr(BANK, SECTOR, LINE + 1, 0) & 32'h3F_FFFC,
                    "ECC_CORR_ADDR address of the last corrected miss");

    // Relocation of the candidate's sector by COPY
    written[PAIR] = data;
    repair_expected = cbr_tb.ref_model.repair_predict(BANK, SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                      spare, record_written);
    cbr_tb.check_eq(repair_expected, REPAIR_OK, "model: copy succeeds");
    bch_repair_start(BANK, SECTOR, REPAIR_COPY, 0, '0, 1'b0, "copy");
    bch_repair_wait(REPAIR_TIMEOUT, repair, "copy");
    cbr_tb.check_eq(repair.status, int'(REPAIR_OK), "copy status");
    cbr_tb.check_eq(repair.spare, spare, "copy spare");
    bch_model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), int'(PSECT_SPARE_BASE) + spare,
                    "model boots the new mapping");
    cbr_tb.check_eq(bch_slot_type(
                    BANK, cbr_tb.ref_model.active_sector[BANK], cbr_tb.ref_model.boot_slot[BANK]),
                    RECORD_TYPE_BCH, "relocation record carries type 0xB");
    decoded = bch_model_pair(BANK, int'(PSECT_SPARE_BASE) + spare, LINE);
    cbr_tb.check(!decoded.uncorrectable && decoded.corrected == 0 && ref_bch_data(decoded.code
                 ) == data, "spare holds the corrected pair");
    cbr_tb.check_eq(bch_pulses_at(BANK, int'(PSECT_SPARE_BASE) + spare, LINE + 1) > 0, 1'b1,
                    "line 2k + 1 programmed on the spare");
    bch_host_sector(BANK, SECTOR, written, "after the copy");

    // Reboot: mode and mapping kept
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(bch_model_mode(BANK), "model: BCH after the reboot");
    bch_check_mode(BANK, 1'b1, 1'b1, "reboot");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, SECTOR), int'(PSECT_SPARE_BASE) + spare,
                    "mapping after the reboot");
    bch_host_line(BANK, SECTOR, LINE, 1'b1, data, "reboot line 2k");
    bch_host_line(BANK, SECTOR, LINE + 1, 1'b1, data, "reboot line 2k + 1");

    // Stuck cell in line 2k + 1: line 2k verified, the command still EXHAUSTED
    predicted.status = int'(PE_EXHAUSTED);
    predicted.pulses =
        bch_predict_pulses(BANK, SECOND_SECTOR, SECOND_LINE, second_pair[0], '0, limit);
    predicted.pulses_second = bch_predict_pulses(BANK, SECOND_SECTOR, SECOND_LINE + 1,
                                                 second_pair[1], second_stuck, limit);
    predicted.unverified_first = 0;
    predicted.unverified_second = 1;
    cbr_tb.check(predicted.pulses > 0 && predicted.pulses < limit,
                 "model: line 2k of the second pair verifies");
    bch_clear_pulses();
    bch_program_start(BANK, SECOND_SECTOR, SECOND_LINE, second, "second stuck pair");
    bch_pe_wait(BANK, TIMEOUT, seen, "second stuck pair");
    bch_check_pe(seen, predicted, "second stuck pair");
    cbr_tb.check_eq(bch_pulses_at(BANK, SECOND_SECTOR, SECOND_LINE), predicted.pulses,
                    "second pair pulses on line 2k at the macro");
    cbr_tb.check_eq(bch_pulses_at(BANK, SECOND_SECTOR, SECOND_LINE + 1), limit,
                    "second pair pulses on line 2k + 1 at the macro");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, BANK), value, "PE_CAND");
    cbr_tb.check_eq(value,
                    cbr_regs_pkg::PE_CAND_VALID_MASK |
                        (32'(cbr_regs_pkg::PE_CAND_KIND_PROGRAM) << cbr_regs_pkg::PE_CAND_KIND_LSB) |
                        (32'(SECOND_LINE) << cbr_regs_pkg::PE_CAND_LINE_LSB) | 32'(SECOND_SECTOR),
                    "second candidate names line 2k");
    bch_host_line(BANK, SECOND_SECTOR, SECOND_LINE, 1'b1, second, "second pair line 2k");
    bch_host_line(BANK, SECOND_SECTOR, SECOND_LINE + 1, 1'b1, second, "second pair line 2k + 1");

    cbr_tb.finish();
  end

endmodule
