// =============================================================================
// bch_relocate.sv : copies, refreshes and patches of BCH sectors
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"

  localparam int BANK = 0;
  localparam int COPY_SECTOR = 30;
  localparam int REFRESH_SECTOR = 31;
  localparam int BAD_SECTOR = 32;
  localparam int BAD_REFRESH_SECTOR = 33;
  localparam int BAD_PAIR = 4;
  localparam int PAIRS = 12;
  localparam int REPAIR_TIMEOUT = 4_000_000;

  // ---------------------------------------------------------------------------
  // Pairs in the model
  // ---------------------------------------------------------------------------
  function automatic void check_errors(input int psect, input int pair, input int corrected,
                                       input bit uncorrectable, input string tag);
    ref_bch_result_t result;
    result = bch_model_pair(BANK, psect, 2 * pair);
    cbr_tb.check(
        result.uncorrectable == uncorrectable && (uncorrectable || result.corrected == corrected),
        $sformatf(
        "model: %s pair %0d of sector %0d decodes with %0d bits (uncorrectable %0d)",
        tag,
        pair,
        psect,
        result.corrected,
        result.uncorrectable
        ));
  endfunction

  // Every written pair of a physical sector decodes with no correction
  function automatic void check_clean(input int psect, input bch_data_t written[int],
                                      input string tag);
    ref_bch_result_t result;
    int              unclean;
    unclean = 0;
    foreach (written[pair]) begin
      result = bch_model_pair(BANK, psect, 2 * pair);
      if (result.uncorrectable || result.corrected != 0 || ref_bch_data(
              result.code
          ) != written[pair])
        unclean++;
    end
    cbr_tb.check_eq(unclean, 0, $sformatf("%s pairs of sector %0d not clean", tag, psect));
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic                          [ 9:0] entries        [SPARES];
    logic                          [ 9:0] expected       [SPARES];
    bch_data_t                            copy_data      [int];
    bch_data_t                            refresh_data   [int];
    bch_data_t                            bad_data       [int];
    bch_data_t                            bad_refresh    [int];
    bch_data_t                            patch;
    bch_repair_seen_t                     repair;
    cbr_ref_pkg::refresh_predict_t        refresh;
    cbr_ref_pkg::refresh_faults_t         faults;
    repair_status_e                       predicted;
    logic                          [31:0] status;
    int                                   spare;
    bit                                   record_written;

    cbr_tb.begin_test("bch_relocate");
    patch = bch_random_data();

    // BCH bank with four sectors of written pairs
    bch_empty_table(entries);
    bch_preload_record(BANK, int'(PSECT_INFO_BASE), 0, 1, entries, 1'b1);
    bch_preload_pairs(BANK, COPY_SECTOR, 0, PAIRS, 32'hC0B1, copy_data);
    bch_preload_pairs(BANK, REFRESH_SECTOR, 0, PAIRS, 32'hC0B2, refresh_data);
    bch_preload_pairs(BANK, BAD_SECTOR, 0, PAIRS, 32'hC0B3, bad_data);
    bch_preload_pairs(BANK, BAD_REFRESH_SECTOR, 0, PAIRS, 32'hC0B4, bad_refresh);

    // two errors in some pairs: one per line, both in line 2k + 1 with a
    // check cell, both in line 2k; one error in another
    bch_flip_cells(BANK, COPY_SECTOR, 2, '{5, CODE_W + 77});
    bch_flip_cells(BANK, COPY_SECTOR, 5, '{CODE_W + 12, CODE_W + 130});
    bch_flip_cells(BANK, COPY_SECTOR, 9, '{0, 136});
    bch_flip_cells(BANK, COPY_SECTOR, 11, '{64});
    bch_flip_cells(BANK, REFRESH_SECTOR, 3, '{100, CODE_W + 3});
    bch_flip_cells(BANK, REFRESH_SECTOR, 7, '{CODE_W + 128, CODE_W + 136});
    bch_flip_cells(BANK, BAD_SECTOR, 1, '{20, 21});
    bch_flip_uncorrectable(BANK, BAD_SECTOR, BAD_PAIR);
    bch_flip_uncorrectable(BANK, BAD_REFRESH_SECTOR, BAD_PAIR);

    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.check(bch_model_mode(BANK), "model: bank 0 in BCH mode");
    cbr_tb.bch_require_mode(BANK, 1'b1, "boot");
    bch_check_mode(BANK, 1'b1, 1'b1, "boot");
    check_errors(COPY_SECTOR, 2, 2, 1'b0, "copy");
    check_errors(COPY_SECTOR, 5, 2, 1'b0, "copy");
    check_errors(COPY_SECTOR, 9, 2, 1'b0, "copy");
    check_errors(COPY_SECTOR, 11, 1, 1'b0, "copy");
    check_errors(REFRESH_SECTOR, 3, 2, 1'b0, "refresh");
    check_errors(REFRESH_SECTOR, 7, 2, 1'b0, "refresh");
    check_errors(BAD_SECTOR, BAD_PAIR, 0, 1'b1, "bad");
    check_errors(BAD_REFRESH_SECTOR, BAD_PAIR, 0, 1'b1, "bad refresh");
    bch_host_sector(BANK, COPY_SECTOR, copy_data, "before the copy");

    // COPY corrects two errors per pair on the way
    predicted = cbr_tb.ref_model.repair_predict(BANK, COPY_SECTOR, REPAIR_COPY, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_OK, "model: copy succeeds");
    bch_repair_start(BANK, COPY_SECTOR, REPAIR_COPY, 0, '0, 1'b0, "copy");
    bch_repair_wait(REPAIR_TIMEOUT, repair, "copy");
    cbr_tb.check_eq(repair.status, int'(REPAIR_OK), "copy status");
    cbr_tb.check_eq(repair.spare, spare, "copy spare");
    bch_model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, COPY_SECTOR), int'(PSECT_SPARE_BASE) + spare,
                    "copy mapped");
    cbr_tb.check_eq(bch_slot_type(
                    BANK, cbr_tb.ref_model.active_sector[BANK], cbr_tb.ref_model.boot_slot[BANK]),
                    RECORD_TYPE_BCH, "copy record carries type 0xB");
    check_clean(int'(PSECT_SPARE_BASE) + spare, copy_data, "copy");
    bch_host_sector(BANK, COPY_SECTOR, copy_data, "after the copy");

    // Refresh of a sector on its main sector, with two errors in pairs
    cbr_tb.refresh_setup(0, 1'b0);
    refresh =
        cbr_tb.ref_model.refresh_predict(BANK, REFRESH_SECTOR, 1'b0, cbr_tb.ref_model.no_faults());
    cbr_tb.check_eq(refresh.status, cbr_ref_pkg::REFRESH_OK, "model: refresh succeeds");
    cbr_tb.refresh_start(BANK, REFRESH_SECTOR);
    cbr_tb.refresh_wait(status, "refresh");
    cbr_tb.refresh_check_status(refresh, "refresh");
    cbr_tb.refresh_model_commit(BANK, refresh);
    cbr_tb.refresh_check_table(BANK, refresh.final_table, "refresh");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, REFRESH_SECTOR), REFRESH_SECTOR,
                    "refresh ends home");
    cbr_tb.check_eq(bch_slot_type(
                    BANK, cbr_tb.ref_model.active_sector[BANK], cbr_tb.ref_model.boot_slot[BANK]),
                    RECORD_TYPE_BCH, "refresh record carries type 0xB");
    check_clean(REFRESH_SECTOR, refresh_data, "refresh");
    bch_host_sector(BANK, REFRESH_SECTOR, refresh_data, "after the refresh");

    // COPY meets an uncorrectable pair: FAIL_LINE is line 2k, nothing mapped
    predicted = cbr_tb.ref_model.repair_predict(BANK, BAD_SECTOR, REPAIR_COPY, '0, 1'b1, expected,
                                                spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_UNCORRECTABLE, "model: copy uncorrectable");
    bch_repair_start(BANK, BAD_SECTOR, REPAIR_COPY, 0, '0, 1'b0, "uncorrectable copy");
    bch_repair_wait(REPAIR_TIMEOUT, repair, "uncorrectable copy");
    cbr_tb.check_eq(repair.status, int'(REPAIR_UNCORRECTABLE), "uncorrectable copy status");
    cbr_tb.check_eq(repair.fail_line, 2 * BAD_PAIR, "uncorrectable copy FAIL_LINE");
    bch_model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, BAD_SECTOR), BAD_SECTOR,
                    "uncorrectable copy leaves the mapping");
    bch_host_line(BANK, BAD_SECTOR, 2 * BAD_PAIR, 1'b0, '0, "uncorrectable pair line 2k");
    bch_host_line(BANK, BAD_SECTOR, 2 * BAD_PAIR + 1, 1'b0, '0, "uncorrectable pair line 2k + 1");

    // PATCH with an odd line is refused, with an even line takes the pair
    bch_repair_start(BANK, BAD_SECTOR, REPAIR_PATCH, 2 * BAD_PAIR + 1, patch, 1'b1, "odd PATCH");
    reg_read(cbr_regs_pkg::REPAIR_STATUS_OFFSET, status, "REPAIR_STATUS after the odd PATCH");
    cbr_tb.check_eq(status[cbr_regs_pkg::REPAIR_STATUS_BUSY_LSB], 1'b0, "odd PATCH not running");
    cbr_tb.check_eq(
        field(
        status, cbr_regs_pkg::REPAIR_STATUS_STATUS_MASK, cbr_regs_pkg::REPAIR_STATUS_STATUS_LSB),
        int'(REPAIR_UNCORRECTABLE), "odd PATCH leaves the last status");
    predicted = cbr_tb.ref_model.repair_predict(BANK, BAD_SECTOR, REPAIR_PATCH, '0, 1'b0, expected,
                                                spare, record_written);
    cbr_tb.check_eq(predicted, REPAIR_OK, "model: patch succeeds");
    bch_repair_start(BANK, BAD_SECTOR, REPAIR_PATCH, 2 * BAD_PAIR, patch, 1'b0, "PATCH");
    bch_repair_wait(REPAIR_TIMEOUT, repair, "PATCH");
    cbr_tb.check_eq(repair.status, int'(REPAIR_OK), "PATCH status");
    cbr_tb.check_eq(repair.spare, spare, "PATCH spare");
    bch_model_commit(BANK);
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, BAD_SECTOR), int'(PSECT_SPARE_BASE) + spare,
                    "PATCH mapped");
    bad_data[BAD_PAIR] = patch;
    check_clean(int'(PSECT_SPARE_BASE) + spare, bad_data, "PATCH");
    bch_host_sector(BANK, BAD_SECTOR, bad_data, "after the PATCH");

    // Refresh meets an uncorrectable source pair
    faults = cbr_tb.ref_model.no_faults();
    faults.source_double = 2 * BAD_PAIR;
    refresh = cbr_tb.ref_model.refresh_predict(BANK, BAD_REFRESH_SECTOR, 1'b0, faults);
    cbr_tb.check_eq(refresh.status, cbr_ref_pkg::REFRESH_UNCORRECTABLE,
                    "model: refresh uncorrectable");
    cbr_tb.refresh_start(BANK, BAD_REFRESH_SECTOR);
    cbr_tb.refresh_wait(status, "uncorrectable refresh");
    cbr_tb.refresh_check_status(refresh, "uncorrectable refresh");
    cbr_tb.refresh_model_commit(BANK, refresh);
    cbr_tb.refresh_check_table(BANK, refresh.final_table, "uncorrectable refresh");
    cbr_tb.check_eq(cbr_tb.ref_model.phys_sector(BANK, BAD_REFRESH_SECTOR), BAD_REFRESH_SECTOR,
                    "uncorrectable refresh leaves the sector home");
    reg_read(pe_reg(cbr_regs_pkg::PE_CAND_OFFSET, BANK), status, "PE_CAND");
    cbr_tb.check_eq(status,
                    cbr_regs_pkg::PE_CAND_VALID_MASK |
                        (32'(cbr_regs_pkg::PE_CAND_KIND_SCAN_UNCORRECTABLE)
                         << cbr_regs_pkg::PE_CAND_KIND_LSB) | 32'(BAD_REFRESH_SECTOR),
                    "uncorrectable refresh makes a candidate");

    cbr_tb.finish();
  end

endmodule
