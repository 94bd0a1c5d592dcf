// =============================================================================
// trim_toggle.sv : sensor toggling across a bound under host reads
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int SECTOR = 16;
  localparam int LOW_CODE = 45;
  localparam int HIGH_CODE = 56;
  localparam int TOGGLE_PERIOD = 40;
  localparam int TOGGLES = 240;
  localparam int DWELL = 256;

  // Settle span E of the host wait table: three more than the cycles until
  // settle-done is high again, 85 cycles with the macro's 200 ns settle.
  localparam int SETTLE_SPAN = 88;
  localparam int RD_WAIT = 11;

  // Longest data phase: the worst wait of a read in flight at a code change,
  // plus one settle span for the band change, plus the miss itself.
  localparam int READ_BOUND = (RD_WAIT + 2 + SETTLE_SPAN) + SETTLE_SPAN + RD_WAIT + 3;

  // ---------------------------------------------------------------------------
  // Nominal code changes of bank 0 at the pins
  // ---------------------------------------------------------------------------
  bit          watching;
  int          code_changes;
  int          close_changes;
  longint      last_change_cycle;
  logic [7:0]  last_code;

  always @(posedge cbr_tb.clk) begin
    if (watching && cbr_tb.fm_ref_code[0] !== last_code) begin
      code_changes++;
      if (code_changes > 1 && cbr_tb.cycle - last_change_cycle < DWELL - LATENCY) begin
        close_changes++;
        cbr_tb.note($sformatf("code changes %0d cycles apart", cbr_tb.cycle - last_change_cycle));
      end
      last_change_cycle = cbr_tb.cycle;
    end
    last_code = cbr_tb.fm_ref_code[0];
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [9:0] entries[SPARES];
    table_t     table_value;
    bit         toggling;
    int         worst;
    int         reads;
    int         model_changes;

    cbr_tb.begin_test("trim_toggle");

    // Weak tails off: the model predicts the data of a read at the code in
    // force when it is issued, and a tail cell near nominal would read
    // differently at the old and the new code.
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    table_value = uniform_table(20, 30, 0, 0, 0);
    table_value[2] = '{80, 6, 6, 6};
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    cbr_tb.preload_trim_area(0, INFO_SECTOR_0, 1, table_value);
    cbr_tb.preload_log_record(0, INFO_SECTOR_0, 0, 1, entries);
    cbr_tb.preload_sector_random(0, SECTOR, 32'h1600);
    cbr_tb.host_sector[0] = SECTOR;

    cbr_tb.trim_power_on(LOW_CODE);
    cbr_tb.sensor_stop();
    cbr_tb.trim_set_timing(2, DWELL, 65536);
    cbr_tb.check_eq(cbr_tb.trim_model.band[0], 1, "model: band 1 at the low code");
    cbr_tb.wait_trim_idle(0, 5000);

    model_changes = cbr_tb.band_changes[0];
    code_changes  = 0;
    close_changes = 0;
    last_code     = cbr_tb.fm_ref_code[0];
    watching      = 1'b1;
    toggling      = 1'b1;
    worst         = 0;
    reads         = 0;
    fork
      begin
        for (int toggle = 0; toggle < TOGGLES; toggle++) begin
          cbr_tb.sensor_sample(toggle % 2 == 0 ? HIGH_CODE : LOW_CODE);
          cbr_tb.wait_cycles(TOGGLE_PERIOD - 1);
        end
        toggling = 1'b0;
      end
      begin
        int cycles;
        while (toggling) begin
          cbr_tb.host_read_check({10'd0, 1'b0, 8'(SECTOR), 9'(reads % LINES), 4'd0}, $sformatf(
                                 "read %0d", reads), 1'b0, 3'd2, cycles);
          if (cycles > worst) worst = cycles;
          cbr_tb.check(cycles <= READ_BOUND, $sformatf("read %0d took %0d cycles, bound %0d", reads,
                                                       cycles, READ_BOUND));
          reads++;
        end
      end
    join
    cbr_tb.wait_cycles(DWELL);
    watching = 1'b0;
    model_changes = cbr_tb.band_changes[0] - model_changes;

    cbr_tb.measure("trim_toggle_worst_read", worst);
    cbr_tb.measure("trim_toggle_band_changes", model_changes);
    cbr_tb.check(!cbr_tb.trim_model.ambiguous, "model: no sample at a dwell limit");
    cbr_tb.check(model_changes >= TOGGLES * TOGGLE_PERIOD / (DWELL + 2 * TOGGLE_PERIOD), $sformatf(
                 "model: %0d band changes, one per dwell", model_changes));
    cbr_tb.check_eq(code_changes, model_changes, "nominal code changes at the pins");
    cbr_tb.check_eq(close_changes, 0, "no two code changes within one dwell");
    cbr_tb.check(reads > 100, "host reads during the toggling");
    cbr_tb.check_eq(cbr_tb.host_strobe_faults, 0, "host strobes at the effective nominal");
    cbr_tb.trim_check_status("after the toggling");
    cbr_tb.finish();
  end

endmodule
