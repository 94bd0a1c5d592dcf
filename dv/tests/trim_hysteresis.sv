// =============================================================================
// trim_hysteresis.sv : hysteresis and dwell at each bound, stale sensor
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int HYST = 3;
  localparam int DWELL = 300;
  localparam int STALE = 400;
  localparam int FIRST_BOUND = 20;
  localparam int BOUND_STEP = 30;

  function automatic table_t stepped_table();
    table_t table_value;
    table_value = uniform_table(FIRST_BOUND, BOUND_STEP, 0, 0, 0);
    for (int index = 0; index < BAND_COUNT; index++) begin
      table_value[index].read = index - 3;
      table_value[index].pv   = index - 3;
      table_value[index].ev   = index - 3;
    end
    return table_value;
  endfunction

  // One sample, then the band of bank 0 against the test's own expectation
  // and the registers against the model
  task automatic step(input int code, input int band, input string tag);
    cbr_tb.sensor_sample(code);
    cbr_tb.wait_cycles(LATENCY + 2);
    cbr_tb.check_eq(cbr_tb.trim_model.band[0], band, $sformatf("%s: model band after code %0d", tag,
                                                              code));
    cbr_tb.trim_check_status(tag);
    cbr_tb.trim_check_eff(tag);
    cbr_tb.trim_check_sample(tag);
  endtask

  // No sample: the band of bank 0 after a change made at the end of a dwell
  task automatic settled(input int band, input string tag);
    cbr_tb.check_eq(cbr_tb.trim_model.band[0], band, $sformatf("%s: model band", tag));
    cbr_tb.trim_check_status(tag);
    cbr_tb.trim_check_eff(tag);
  endtask

  task automatic past_dwell();
    cbr_tb.wait_cycles(DWELL + 40);
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    logic [31:0] value;
    int          bound;
    int          waited;

    cbr_tb.begin_test("trim_hysteresis");
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 1, stepped_table());
      cbr_tb.preload_log_record(bank, INFO_SECTOR_0, 0, 1, entries);
    end
    cbr_tb.trim_power_on(5);
    cbr_tb.sensor_stop();
    cbr_tb.check_eq(cbr_tb.trim_model.band[0], 0, "model: band 0 at code 5");
    cbr_tb.trim_set_timing(HYST, 100, 100);
    cbr_tb.trim_set_timing(HYST, DWELL, STALE);

    // Each bound: inside the window, across it, a change held by the dwell
    for (int index = 0; index < 7; index++) begin
      bound = FIRST_BOUND + BOUND_STEP * index;
      past_dwell();
      step(bound + HYST, index, $sformatf("bound %0d up inside", index));
      step(bound + HYST + 1, index + 1, $sformatf("bound %0d up across", index));
      step(bound - HYST, index + 1, $sformatf("bound %0d down held by the dwell", index));
      past_dwell();
      settled(index, $sformatf("bound %0d down at the end of the dwell", index));
      past_dwell();
      step(bound + HYST + 1, index + 1, $sformatf("bound %0d up after the held change", index));
      past_dwell();
      step(bound - HYST + 1, index + 1, $sformatf("bound %0d down inside", index));
      step(bound - HYST, index, $sformatf("bound %0d down across", index));
      past_dwell();
      step(bound + HYST + 1, index + 1, $sformatf("bound %0d up again", index));
    end

    // Stale sensor: the band is held, and the next sample is taken with
    // hysteresis, not set directly
    cbr_tb.trim_clear_flags(2'b00);
    cbr_tb.wait_cycles(STALE + 40);
    cbr_tb.check(cbr_tb.trim_model.stale && cbr_tb.trim_model.irq_stale, "model: stale");
    cbr_tb.trim_check_status("stale");
    cbr_tb.trim_check_flags("stale");
    cbr_tb.trim_check_eff("stale");
    bound = FIRST_BOUND + BOUND_STEP * 6;
    step(bound - 1, 7, "sample after stale");
    cbr_tb.check(!cbr_tb.trim_model.stale, "model: stale cleared");
    cbr_tb.check(!cbr_tb.trim_model.ambiguous, "model: no sample at a dwell or stale limit");

    // Absent sensor at boot with a table: the boot waits TRIM_STALE and
    // runs untrimmed, and the first sample then sets the band directly
    cbr_tb.sensor_stop();
    cbr_tb.reset_dut();
    waited = 0;
    while (cbr_tb.bank_ready !== 2'b11 && waited < RESET_STALE + 40_000) begin
      cbr_tb.wait_cycles(64);
      waited += 64;
    end
    cbr_tb.measure("trim_absent_sensor_ready", waited);
    cbr_tb.check(waited >= RESET_STALE - LATENCY && waited < RESET_STALE + 40_000, $sformatf(
                 "banks ready after %0d cycles, after TRIM_STALE %0d", waited, RESET_STALE));
    cbr_tb.check(cbr_tb.trim_model.stale && !cbr_tb.trim_model.applied(0), "model: stale, untrimmed");
    cbr_tb.trim_check_status("absent sensor");
    cbr_tb.trim_check_eff("absent sensor");
    cbr_tb.trim_check_flags("absent sensor");
    step(115, 4, "first sample after an absent sensor");
    cbr_tb.check(cbr_tb.trim_model.applied(0), "model: trimmed after the first sample");

    cbr_tb.finish();
  end

endmodule
