// =============================================================================
// bch_mode_cut.sv : mode stores cut by reset, then noisy boots
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int STEADY = 100;
  localparam int TIMEOUT = 600_000;
  localparam real NOISE = 1.0;
  localparam int FIRST_SEQ = 20;
  localparam int LOG_RECORDS = 3;

  // Modes that the table of section 17.3 allows after a cut
  typedef enum int {
    ALLOW_OLD,
    ALLOW_NEW,
    ALLOW_EITHER
  } allow_e;

  // ---------------------------------------------------------------------------
  // Tables and checks
  // ---------------------------------------------------------------------------
  // Both tables raise the erase-verify code by a few steps, so that the
  // erase of the other sector at boot passes under read noise.
  function automatic table_t old_table();
    return uniform_table(20, 30, 4, 4, 4);
  endfunction

  function automatic table_t stored_table();
    return uniform_table(25, 28, 2, 1, 4);
  endfunction

  function automatic bit allowed(input allow_e allow, input bit old_mode, input bit mode);
    case (allow)
      ALLOW_OLD: return mode == old_mode;
      ALLOW_NEW: return mode != old_mode;
      default:   return 1'b1;
    endcase
  endfunction

  // A cell of the cut record line within six sigma of the blank-check or
  // the nominal code can read either way on the first noisy boot, whose
  // rewrite then settles it
  function automatic bit record_line_marginal(input int psect, input int line);
    real threshold;
    real margin;
    if (line >= AREA_LINE) return 1'b0;
    margin = 6.0 * NOISE;
    for (int index = 0; index < CODE_W; index++) begin
      threshold = cbr_tb.ref_model.read_threshold(BANK, psect, line, index);
      if ((threshold - real'(cbr_tb.ref_model.blank_code(
              BANK
          )) < margin && real'(cbr_tb.ref_model.blank_code(
              BANK
          )) - threshold < margin) || (threshold - real'(cbr_tb.ref_model.nominal_code(
              BANK
          )) < margin && real'(cbr_tb.ref_model.nominal_code(
              BANK
          )) - threshold < margin)) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Boots with read noise. Every boot must show the mode of the model's
  // record choice, one that the table allows, and the mode of the boot
  // before unless that boot became ready with the record error. The trim, log and
  // mapping checks follow the other record tests. While the cut record line
  // is marginal, the log state is not compared, because a torn slot may read
  // blank on one boot and not on the next, and the mode of the first boot is
  // held only to the table, because its rewrite may settle the other way
  // than the model's noise-free reads.
  task automatic noisy_boots(input int boots, input allow_e allow, input bit old_mode,
                             input int psect, input int line, input string tag);
    logic  [31:0] value;
    bit           other;
    bit           last_mode;
    bit           last_error;
    bit           model_mode;
    bit           use_bch;
    bit           store_bch;
    string        boot_tag;
    bit           marginal;
    cbr_tb.u_flash.set_noise(NOISE);
    cbr_tb.trim_model.noise_margin = 6.0 * NOISE;
    for (int boot = 0; boot < boots; boot++) begin
      boot_tag = $sformatf("%s boot %0d", tag, boot);
      cbr_tb.trim_power_on(STEADY);
      if (boot == 0 && cbr_tb.trim_model.alt_valid[BANK]) begin
        other = 1'b1;
        for (int index = 0; index < BAND_COUNT; index++) begin
          cbr_tb.trim_read(TRIM_TABLE_OFFSET + TRIM_TABLE_STRIDE * 12'(BANK) + 12'(4 * index),
                           value, boot_tag);
          if (value != cbr_tb.trim_model.alt_table_word(BANK, index)) other = 1'b0;
        end
        if (other) begin
          cbr_tb.trim_model.take_alternative(BANK);
          cbr_tb.trim_sync(0);
          cbr_tb.ref_model.apply_trim_sector(BANK, cbr_tb.trim_model.boot_sector[BANK]);
        end
      end
      marginal = record_line_marginal(psect, line);
      if (marginal) cbr_tb.note({boot_tag, ": cut record line within read noise"});
      cbr_tb.trim_check_table(BANK, boot_tag);
      model_mode = bch_model_mode(BANK);
      cbr_tb.check(allowed(allow, old_mode, model_mode), $sformatf(
                   "%s model mode %0d allowed by the table", boot_tag, model_mode));
      bch_read_mode(BANK, use_bch, store_bch, boot_tag);
      if (!marginal) begin
        cbr_tb.rec_check_boot_state(BANK, boot_tag);
        cbr_tb.refresh_check_table(BANK, cbr_tb.ref_model.spare_table[BANK], boot_tag);
      end
      if (!marginal || boot > 0) begin
        cbr_tb.check_eq(use_bch, model_mode, {boot_tag, " REC_MODE.USE as the model's record"});
      end
      cbr_tb.check_eq(store_bch, use_bch, {boot_tag, " REC_MODE.STORE set to USE"});
      cbr_tb.check(allowed(allow, old_mode, use_bch), $sformatf(
                   "%s mode %0d allowed by the table", boot_tag, use_bch));
      if (boot > 0 && !last_error) begin
        cbr_tb.check_eq(use_bch, last_mode, {boot_tag, " mode as on the boot before"});
      end
      cbr_tb.trim_read(cbr_tb.rec_register(cbr_regs_pkg::REC_STATE_OFFSET, BANK), value, boot_tag);
      last_mode  = use_bch;
      last_error = value[cbr_regs_pkg::REC_STATE_REC_ERROR_LSB];
      cbr_tb.note($sformatf(
                  "%s: mode %s%s",
                  boot_tag,
                  use_bch ? "BCH" : "SECDED",
                  last_error ? " with the record error" : ""
                  ));
    end
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.trim_model.noise_margin = 0.0;
  endtask

  // A log of records of one mode and a trim area in sector 264, the mode
  // store started and cut in one information line of the given sector
  task automatic cut_case(input bit old_mode, input bit store, input int psect, input int line,
                          input allow_e allow, input int boots, input string tag,
                          input int records = LOG_RECORDS);
    logic [9:0] entries [SPARES];
    bit         reached;
    bch_empty_table(entries);
    entries[2] = {2'd1, 8'd17};
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_1);
    for (int slot = 0; slot < records; slot++) begin
      bch_preload_record(BANK, INFO_SECTOR_0, slot, FIRST_SEQ + slot, entries, old_mode);
    end
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, FIRST_SEQ, old_table());
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.check_eq(bch_model_mode(BANK), old_mode, {tag, " model: old mode before the store"});
    bch_check_mode(BANK, old_mode, old_mode, {tag, " before the store"});
    cbr_tb.test_mode_on();
    reg_write(BCH_REC_MODE_OFFSET + 12'(BANK) * cbr_regs_pkg::REC_STRIDE, 32'(!old_mode), {
              tag, " REC_MODE.STORE"});
    bch_check_mode(BANK, old_mode, !old_mode, {tag, " after the REC_MODE write"});
    if (store) begin
      cbr_tb.trim_write_table(BANK, stored_table());
      cbr_tb.rec_store_start(BANK);
    end else begin
      cbr_tb.rec_write_start(BANK, entries);
    end
    cbr_tb.rec_wait_info_pulse(BANK, line, line, TIMEOUT, reached, 32);
    cbr_tb.note($sformatf("%s: reset in line %0d of sector %0d", tag, line, psect));
    noisy_boots(boots, allow, old_mode, psect, line, tag);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int boots;

    cbr_tb.begin_test("bch_mode_cut");
    boots = cbr_tb.tb_length(4, 8);

    // Record write appended in slot 3 of sector 264
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      cut_case(1'b0, 1'b0, INFO_SECTOR_0, LOG_SLOTS * copy + LOG_RECORDS,
               copy == 0 ? ALLOW_OLD : ALLOW_EITHER, boots, $sformatf(
               "to BCH, record write copy %0d", copy));
    end

    // Store into sector 265: each trim copy, then each record copy of slot 0
    for (int copy = 0; copy < 3; copy++) begin
      cut_case(1'b0, 1'b1, INFO_SECTOR_1, AREA_LINE + 2 * copy, ALLOW_OLD, boots, $sformatf(
               "to BCH, store trim copy %0d", copy));
      if (cbr_tb.tb_regress()) begin
        cut_case(1'b0, 1'b1, INFO_SECTOR_1, AREA_LINE + 2 * copy + 1, ALLOW_OLD, boots, $sformatf(
                 "to BCH, store trim copy %0d second line", copy));
      end
    end
    for (int copy = 0; copy < RECORD_COPIES; copy++) begin
      cut_case(1'b0, 1'b1, INFO_SECTOR_1, LOG_SLOTS * copy,
               copy == 0 ? ALLOW_OLD : copy == 1 ? ALLOW_EITHER : ALLOW_NEW, boots, $sformatf(
               "to BCH, store record copy %0d", copy));
    end

    // Record write appended in the last slot, cut in copy 1: the bank may
    // become ready with the record error, and only then may a later boot
    // take the other mode
    cut_case(1'b0, 1'b0, INFO_SECTOR_0, LOG_SLOTS + LOG_SLOTS - 1, ALLOW_EITHER, boots,
             "to BCH, record write copy 1 in the last slot", LOG_SLOTS - 1);

    // Back to SECDED
    cut_case(1'b1, 1'b0, INFO_SECTOR_0, LOG_SLOTS + LOG_RECORDS, ALLOW_EITHER, boots,
             "to SECDED, record write copy 1");
    cut_case(1'b1, 1'b1, INFO_SECTOR_1, AREA_LINE + 4, ALLOW_OLD, boots,
             "to SECDED, store trim copy 2");
    cut_case(1'b1, 1'b1, INFO_SECTOR_1, 2 * LOG_SLOTS, ALLOW_NEW, boots,
             "to SECDED, store record copy 2");

    cbr_tb.finish();
  end

endmodule
