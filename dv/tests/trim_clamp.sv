// =============================================================================
// trim_clamp.sv : clamps at each code limit and refused stores
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int STEADY = 100;

  // Sets a case, checks the effective codes, the flags and the interrupt,
  // then clears the flags with and without the clamp acting.
  task automatic clamp_case(input int bank, input int nominal_ref, input entry_t entry,
                            input int nominal, input int pv, input int ev, input string tag);
    codes_t codes;
    if (cbr_tb.trim_model.nominal_ref != nominal_ref) cbr_tb.trim_set_nominal(nominal_ref);
    for (int index = 0; index < BAND_COUNT; index++) begin
      cbr_tb.trim_write_entry(bank, index, '{20 + 30 * index, entry.read, entry.pv, entry.ev});
    end
    cbr_tb.sensor_sample(STEADY);
    cbr_tb.wait_cycles(LATENCY + 2);

    codes = cbr_tb.trim_model.effective(bank);
    cbr_tb.check(cbr_tb.trim_model.applied(bank) && codes.clamped, {tag, " model: clamped"});
    cbr_tb.check_eq(codes.nominal, nominal, {tag, " model: nominal"});
    cbr_tb.check_eq(codes.pv, pv, {tag, " model: pv"});
    cbr_tb.check_eq(codes.ev, ev, {tag, " model: ev"});
    cbr_tb.check(cbr_tb.trim_model.clamp[bank] && cbr_tb.trim_model.irq_clamp, {
                 tag, " model: flag and interrupt"});
    cbr_tb.trim_check_eff(tag);
    cbr_tb.trim_check_flags(tag);
    cbr_tb.trim_check_status(tag);
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, {tag, " irq"});

    // A clamp that still acts keeps its flag through a clear
    cbr_tb.trim_clear_flags(2'b11);
    cbr_tb.wait_cycles(4);
    cbr_tb.check(cbr_tb.trim_model.clamp[bank], {tag, " model: flag kept by the clamp"});
    cbr_tb.trim_check_flags({tag, " clear while clamped"});

    // No clamp left acting, so the next case sees a rise
    for (int index = 0; index < BAND_COUNT; index++) begin
      cbr_tb.trim_write_entry(bank, index, '{20 + 30 * index, 0, 0, 0});
    end
    cbr_tb.trim_clear_flags(2'b11);
    cbr_tb.wait_cycles(4);
    cbr_tb.check(!cbr_tb.trim_model.clamp[bank], {tag, " model: flag cleared"});
    cbr_tb.trim_check_flags({tag, " clear without a clamp"});
  endtask

  task automatic refused_store(input int bank, input string tag);
    int prog_pulses;
    int erase_pulses;
    prog_pulses  = cbr_tb.u_flash.prog_pulses[bank];
    erase_pulses = cbr_tb.u_flash.erase_pulses[bank];
    cbr_tb.rec_store_start(bank, 1'b1);
    cbr_tb.wait_cycles(2000);
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[bank], prog_pulses, {tag, " no program pulse"});
    cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[bank], erase_pulses, {tag, " no erase pulse"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    table_t table_value;

    cbr_tb.begin_test("trim_clamp");
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.trim_write_entry(0, 0, '{20, 1, 1, 1}, 1'b1);
    cbr_tb.trim_check_table(0, "write outside test mode");
    cbr_tb.test_mode_on();
    cbr_tb.trim_write(cbr_regs_pkg::IRQ_EN_OFFSET, 32'd1 << IRQ_TRIM_CLAMP_LSB, 1'b0, "IRQ_EN");

    // Store with no table in use
    refused_store(0, "store without a table");

    // Each limit of the clamps
    clamp_case(0, 250, '{0, 15, 0, 0}, 254, 255, 234, "nominal 254");
    clamp_case(0, 10, '{0, -16, 0, 0}, 2, 26, 0, "nominal 2");
    clamp_case(1, 128, '{0, 15, -16, 0}, 143, 144, 112, "pv raised");
    clamp_case(1, 128, '{0, -16, 0, 15}, 112, 144, 110, "ev lowered");

    // Tables that break the rules are refused at a store
    table_value = uniform_table(20, 30, 0, 0, 0);
    table_value[3].bound = 10;
    cbr_tb.check(!cbr_tb.trim_model.table_ok(table_value), "model: bounds out of order");
    cbr_tb.trim_write_table(0, table_value);
    refused_store(0, "store of a table with bounds out of order");

    table_value = uniform_table(20, 30, 0, 0, 0);
    table_value[5] = '{170, 15, -16, 0};
    cbr_tb.check(!cbr_tb.trim_model.table_ok(table_value), "model: code order broken");
    cbr_tb.trim_write_table(1, table_value);
    refused_store(1, "store of a table that breaks the code order");

    cbr_tb.finish();
  end

endmodule
