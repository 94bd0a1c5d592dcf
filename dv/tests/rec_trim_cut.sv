// =============================================================================
// rec_trim_cut.sv : store cut in each trim copy, noisy boots
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int BANK = 0;
  localparam int STEADY = 100;
  localparam int TIMEOUT = 600_000;
  localparam int BOOTS = 8;
  localparam real NOISE = 1.0;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  // Both tables raise the erase-verify code by a few steps. The boot erases
  // sector 265 under read noise, and at the untrimmed code of 112 the noisy
  // verify reads of cells at the macro model's erased cap of 111.5 fail often
  // enough to end that erase EXHAUSTED.
  function automatic table_t old_table();
    return uniform_table(20, 30, 4, 4, 4);
  endfunction

  function automatic table_t stored_table();
    return uniform_table(25, 28, 2, 1, 4);
  endfunction

  function automatic void erase_info();
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_0);
    cbr_tb.u_flash.preload_sector_erased(BANK, INFO_SECTOR_1);
  endfunction

  // The store takes the next sequence number, 23, and the table written
  function automatic void plant_marginal(input int line, input int half);
    logic [255:0]      word;
    logic [CODE_W-1:0] codeword;
    int                planted;
    word     = cbr_tb.trim_model.make_word(23, stored_table());
    codeword = cbr_tb.ref_model.encode(half == 0 ? word[255:128] : word[127:0]);
    cbr_tb.u_flash.preload_line(BANK, INFO_SECTOR_1, line, codeword);
    planted = 0;
    for (int index = 5; index < CODE_W && planted < 3; index += 7) begin
      if (!codeword[index]) begin
        cbr_tb.u_flash.force_threshold(BANK, INFO_SECTOR_1, line, index, real'(NOMINAL_REF_RESET));
        planted++;
      end
    end
  endfunction

  // Store of a new table cut by reset in one line of one copy of the trim
  // area of sector 265, then noisy boots. into is the number of cycles of
  // the cut pulse; half a pulse leaves cells near the nominal code.
  //
  // A marginal case then replaces the torn line by the whole line with
  // three of its programmed cells at the nominal code, which read either
  // way under noise. Two of them wrong make the copy uncorrectable, so the
  // vote of a whole, a marginal and a blank copy can change from boot to
  // boot.
  task automatic cut_case(input int copy, input int half, input int into, input bit marginal);
    logic [9:0] entries[SPARES];
    string      tag;
    int         line;
    bit         reached;
    tag  = $sformatf("copy %0d line %0d into %0d%s", copy + 1, half, into,
                     marginal ? " marginal" : "");
    line = AREA_LINE + 2 * copy + half;
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    entries[2] = {2'd1, 8'd17};
    erase_info();
    cbr_tb.preload_log(BANK, INFO_SECTOR_0, 0, 3, 20, entries);
    cbr_tb.preload_trim_area(BANK, INFO_SECTOR_0, 20, old_table());
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.test_mode_on();
    cbr_tb.trim_write_table(BANK, stored_table());
    cbr_tb.rec_store_start(BANK);
    cbr_tb.rec_wait_info_pulse(BANK, line, line, TIMEOUT, reached, into);
    cbr_tb.note($sformatf("%s: reset in trim line %0d of sector 265", tag, line));
    // The cells are changed with the macro off, so that no boot sees the
    // torn line before the noisy boots.
    if (marginal) begin
      cbr_tb.u_flash.power_loss();
      plant_marginal(line, half);
    end
    cbr_tb.rec_boots_with_noise(BANK, BOOTS, NOISE, STEADY, tag);
    cbr_tb.note($sformatf("%s: model takes the table of sector %0d", tag,
                          cbr_tb.trim_model.boot_sector[BANK]));
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int into[$];

    cbr_tb.begin_test("rec_trim_cut");
    into = {32};
    if ($test$plusargs("regress")) into = {12, 24, 32, 40, 52};
    foreach (into[index]) begin
      for (int copy = 0; copy < 3; copy++) begin
        for (int half = 0; half < 2; half++) cut_case(copy, half, into[index], 1'b0);
      end
    end
    for (int copy = 0; copy < 3; copy++) cut_case(copy, 1, 32, 1'b1);
    cbr_tb.finish();
  end

endmodule
