// =============================================================================
// bch_pe_cut.sv : pair programs cut by reset, boots, erase and reprogram
// =============================================================================

module cbr_test;
  `include "bch_steps.svh"

  localparam int BANK = 0;
  localparam int SECTOR = 40;
  localparam int PAIR = 10;
  localparam int LINE = 2 * PAIR;
  localparam int WRITTEN_PAIRS = 4;
  localparam int TIMEOUT = 200_000;
  localparam int ERASE_TIMEOUT = 3_000_000;
  localparam real NOISE = 0.5;

  // Where a program is cut
  typedef enum int {
    CUT_FIRST_LINE,
    CUT_BETWEEN,
    CUT_SECOND_LINE
  } cut_e;

  // ---------------------------------------------------------------------------
  // Cut detection
  // ---------------------------------------------------------------------------
  // Waits for the point of the cut, then for into cycles, and resets. The
  // point between the lines is the first read strobe of line 2k + 1 after a
  // pulse of line 2k, which is the first verify read of its own loop.
  task automatic cut_program(input cut_e cut, input int into, input bch_data_t data,
                             input string tag);
    int waited;
    bit reached;
    int key_second;
    key_second = (SECTOR << 9) | (LINE + 1);
    bch_clear_pulses();
    bch_program_start(BANK, SECTOR, LINE, data, tag);
    waited  = 0;
    reached = 1'b0;
    while (!reached && waited < TIMEOUT) begin
      @(posedge cbr_tb.clk);
      waited++;
      case (cut)
        CUT_FIRST_LINE:  reached = bch_pulses_at(BANK, SECTOR, LINE) > 0;
        CUT_SECOND_LINE: reached = bch_pulses_at(BANK, SECTOR, LINE + 1) > 0;
        default: begin
          reached = bch_pulses_at(BANK, SECTOR, LINE) > 0 && cbr_tb.fm_rd_strobe[BANK] === 1'b1 &&
              int'(cbr_tb.fm_addr[BANK]) == key_second;
        end
      endcase
    end
    cbr_tb.check(reached, $sformatf("%s: point of the cut reached within %0d cycles", tag, TIMEOUT
                 ));
    cbr_tb.wait_cycles(into);
    cbr_tb.note($sformatf(
                "%s: reset after %0d pulses of line 2k and %0d of line 2k + 1",
                tag,
                bch_pulses_at(
                    BANK, SECTOR, LINE
                ),
                bch_pulses_at(
                    BANK, SECTOR, LINE + 1
                )
                ));
  endtask

  // Boots with read noise: ready, BCH mode, record state as the model says
  task automatic noisy_boots(input int boots, input string tag);
    string boot_tag;
    cbr_tb.u_flash.set_noise(NOISE);
    for (int boot = 0; boot < boots; boot++) begin
      boot_tag = $sformatf("%s boot %0d", tag, boot);
      cbr_tb.reset_dut();
      cbr_tb.wait_bank_ready();
      cbr_tb.rec_check_boot_state(BANK, boot_tag);
      bch_check_mode(BANK, 1'b1, 1'b1, boot_tag);
    end
    cbr_tb.u_flash.set_noise(0.0);
  endtask

  // The written pairs read their data, the cut pair reads as the model
  // decodes its cells, whatever that is
  task automatic check_sector(input bch_data_t written[int], input string tag);
    ref_bch_result_t cut_pair;
    cut_pair = bch_model_pair(BANK, SECTOR, LINE);
    cbr_tb.note($sformatf(
                "%s: cut pair %s, %0d bits corrected",
                tag,
                cut_pair.uncorrectable ? "uncorrectable" : "correctable",
                cut_pair.corrected
                ));
    foreach (written[pair]) begin
      bch_host_line(BANK, SECTOR, 2 * pair, 1'b1, written[pair], tag);
      bch_host_line(BANK, SECTOR, 2 * pair + 1, 1'b1, written[pair], tag);
    end
    bch_host_line(BANK, SECTOR, LINE, 1'b0, '0, {tag, " cut pair"});
    bch_host_line(BANK, SECTOR, LINE + 1, 1'b0, '0, {tag, " cut pair"});
    bch_host_line(BANK, SECTOR, LINE + 2, 1'b1, {256{1'b1}}, {tag, " next pair"});
  endtask

  // Erase of the sector, every line blank, then the pair programmed again
  task automatic erase_and_reprogram(input bch_data_t data, input string tag);
    bch_pe_seen_t seen;
    bch_data_t    erased[int];
    bch_erase_start(BANK, SECTOR, {tag, " erase"});
    bch_pe_wait(BANK, ERASE_TIMEOUT, seen, {tag, " erase"});
    cbr_tb.check_eq(seen.status, int'(PE_OK), {tag, " erase status"});
    cbr_tb.check(cbr_tb.ref_model.erase_verified(BANK, SECTOR), {tag, " cells erased"});
    for (int pair = 0; pair < WRITTEN_PAIRS; pair++) erased[pair] = {256{1'b1}};
    erased[PAIR] = {256{1'b1}};
    foreach (erased[pair]) begin
      bch_host_line(BANK, SECTOR, 2 * pair + (pair & 1), 1'b1, erased[pair], {tag, " erased"});
    end
    bch_program_start(BANK, SECTOR, LINE, data, {tag, " reprogram"});
    bch_pe_wait(BANK, TIMEOUT, seen, {tag, " reprogram"});
    cbr_tb.check_eq(seen.status, int'(PE_OK), {tag, " reprogram status"});
    bch_host_line(BANK, SECTOR, LINE, 1'b1, data, {tag, " reprogrammed"});
    bch_host_line(BANK, SECTOR, LINE + 1, 1'b1, data, {tag, " reprogrammed"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic      [9:0] entries[SPARES];
    bch_data_t       written[int];
    bch_data_t       data;
    int              boots;
    int              into   [     $];
    string           tag;

    cbr_tb.begin_test("bch_pe_cut");
    cbr_tb.u_flash.set_steps(BCH_PROG_STEP, 0.0, BCH_ERASE_STEP, 0.0);
    boots = cbr_tb.tb_length(3, 6);
    into  = {20};
    if (cbr_tb.tb_regress()) into = {2, 20, 40};

    bch_empty_table(entries);
    bch_preload_record(BANK, int'(PSECT_INFO_BASE), 0, 1, entries, 1'b1);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.bch_require_mode(BANK, 1'b1, "boot");
    bch_check_mode(BANK, 1'b1, 1'b1, "boot");

    foreach (into[index]) begin
      for (int cut = CUT_FIRST_LINE; cut <= CUT_SECOND_LINE; cut++) begin
        tag = $sformatf(
            "%s into %0d",
            cut_e'(cut) == CUT_FIRST_LINE ? "line 2k" :
                        cut_e'(cut) == CUT_BETWEEN ? "between lines" : "line 2k + 1",
            into[index]
        );
        written.delete();
        data = bch_random_data();

        // The sector erased, a few pairs written, the pair cut
        cbr_tb.u_flash.preload_sector_erased(BANK, SECTOR);
        bch_preload_pairs(BANK, SECTOR, 0, WRITTEN_PAIRS, 32'hC07 + 32'(cut), written);
        cbr_tb.reset_dut();
        cbr_tb.wait_bank_ready();
        cut_program(cut_e'(cut), into[index], data, tag);
        noisy_boots(boots, tag);
        check_sector(written, tag);
        erase_and_reprogram(data, tag);
      end
    end

    cbr_tb.finish();
  end

endmodule
