// =============================================================================
// trim_nominal_write.sv : host misses in the cycle of nominal code writes
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int SECTOR = 14;
  localparam int STEADY = 100;
  localparam int ROUNDS = 48;

  // A write that moves the effective nominal of bank 0 and a host miss
  // started offset cycles after it. Even rounds write NOMINAL_REF, odd
  // rounds the table entry of the current band.
  task automatic write_under_miss(input int round, input int offset);
    int          line;
    int          cycles;
    int          band;
    entry_t      entry;
    line = round % LINES;
    band = cbr_tb.trim_model.band[0];
    fork
      begin
        if (round % 2 == 0) begin
          cbr_tb.trim_set_nominal(round % 4 == 0 ? 125 : 131);
        end else begin
          entry      = cbr_tb.trim_model.tables[0][band];
          entry.read = round % 4 == 1 ? 3 : -2;
          cbr_tb.trim_write_entry(0, band, entry);
        end
      end
      begin
        cbr_tb.wait_cycles(offset);
        cbr_tb.host_read_check({10'd0, 1'b0, 8'(SECTOR), 9'(line), 4'd0}, $sformatf(
                               "round %0d offset %0d", round, offset), 1'b0, 3'd2, cycles);
      end
    join
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    int         strobes;

    cbr_tb.begin_test("trim_nominal_write");

    // Weak tails off: the model predicts the data of a read at the code in
    // force when it is issued, and a tail cell near nominal would read
    // differently at the old and the new code.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, 1, uniform_table(20, 30, 4, 4, 4));
      cbr_tb.preload_log_record(bank, INFO_SECTOR_0, 0, 1, entries);
      cbr_tb.preload_sector_random(bank, SECTOR, 32'h1400 + bank);
      cbr_tb.host_sector[bank] = SECTOR;
    end
    cbr_tb.trim_power_on(STEADY);
    cbr_tb.sensor_stop();
    cbr_tb.check_eq(cbr_tb.ref_model.nominal_code(0), 132, "model: trimmed nominal");
    cbr_tb.trim_check_eff("power-on");

    // Test mode and one table write first, so later writes reload at once
    cbr_tb.test_mode_on();
    cbr_tb.trim_write_entry(0, cbr_tb.trim_model.band[0],
                            cbr_tb.trim_model.tables[0][cbr_tb.trim_model.band[0]]);
    cbr_tb.sensor_sample(STEADY);
    cbr_tb.wait_cycles(LATENCY + 2);
    cbr_tb.check(cbr_tb.trim_model.applied(0), "model: trims applied after the write");

    strobes = cbr_tb.host_strobes[0];
    for (int round = 0; round < ROUNDS; round++) begin
      cbr_tb.wait_trim_idle(0, 5000);
      write_under_miss(round, (round / 2) % 4);
    end
    cbr_tb.wait_trim_idle(0, 5000);
    cbr_tb.trim_check_eff("after the writes");

    cbr_tb.check_eq(cbr_tb.host_strobes[0] - strobes, ROUNDS, "one strobe per round");
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal");
    cbr_tb.finish();
  end

endmodule
