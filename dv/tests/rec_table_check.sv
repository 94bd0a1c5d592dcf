// =============================================================================
// rec_table_check.sv : test-mode record writes of invalid spare tables
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int SECTOR = 9;
  localparam int OTHER = 33;
  localparam int REC_TIMEOUT = 400_000;

  localparam logic [1:0] FREE = 2'd0;
  localparam logic [1:0] MAPPED = 2'd1;
  localparam logic [1:0] RETIRED = 2'd2;
  localparam logic [1:0] HOME = 2'd3;

  task automatic write_table(input int bank, input logic [9:0] entries[SPARES], input string tag);
    for (int spare = 0; spare < SPARES; spare++) begin
      reg_write(rec_reg(REC_TABLE_OFFSET, bank) + 12'(REC_TABLE_STEP * spare), 32'(entries[spare]),
                {tag, " REC_TABLE"});
    end
  endtask

  // The start is refused and the log, table, CAM and pulse count stay.
  task automatic refused_table(input int bank, input logic [9:0] entries[SPARES],
                               input logic [9:0] current[SPARES], input string tag);
    logic [31:0] state_before;
    logic [31:0] status_before;
    logic [31:0] value;
    int          pulses_before;
    int          slot_before;
    reg_read(rec_reg(REC_STATE_OFFSET, bank), state_before, tag);
    reg_read(rec_reg(REC_STATUS_OFFSET, bank), status_before, tag);
    pulses_before = cbr_tb.u_flash.prog_pulses[bank];
    slot_before   = cbr_tb.ref_model.next_record_slot(bank);
    write_table(bank, entries, tag);
    reg_refused(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_START_MASK, {tag, " record write"});
    cbr_tb.wait_cycles(2000);
    reg_read(rec_reg(REC_STATUS_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value, status_before, {tag, " REC_STATUS unchanged"});
    reg_read(rec_reg(REC_STATE_OFFSET, bank), value, tag);
    cbr_tb.check_eq(value, state_before, {tag, " REC_STATE unchanged"});
    cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[bank], pulses_before, {tag, " no program pulse"});
    cbr_tb.check_eq(cbr_tb.ref_model.next_record_slot(bank), slot_before, {tag, " no slot written"});
    check_table(bank, current, tag);
  endtask

  task automatic committed_table(input int bank, input logic [9:0] entries[SPARES],
                                 input string tag);
    logic [31:0] value;
    longint unsigned start;
    write_table(bank, entries, tag);
    reg_write(rec_reg(REC_CTRL_OFFSET, bank), REC_CTRL_START_MASK, {tag, " record write"});
    start = cbr_tb.cycle;
    do begin
      reg_read(rec_reg(REC_STATUS_OFFSET, bank), value, tag);
      if (value[REC_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
    end while (value[REC_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < REC_TIMEOUT);
    cbr_tb.check_eq(value[REC_STATUS_COMMITTED_LSB], 1'b1, {tag, " committed"});
    model_commit(bank);
    check_table(bank, entries, tag);
  endtask

  function automatic logic [9:0] entry(input logic [1:0] state, input int sector);
    return {state, 8'(sector)};
  endfunction

  initial begin
    logic [9:0] empty      [SPARES];
    logic [9:0] home_mapped[SPARES];
    logic [9:0] twice      [SPARES];
    logic [9:0] home_twice [SPARES];
    logic [9:0] good       [SPARES];

    patrol_bench_start("rec_table_check");
    cbr_tb.preload_sector_random(0, SECTOR, 32'hB101);
    cbr_tb.preload_sector_random(0, spare_psect(0), 32'hB102);
    cbr_tb.preload_sector_random(0, OTHER, 32'hB103);
    patrol_bench_ready();
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test mode");

    foreach (empty[spare]) empty[spare] = entry(FREE, 0);
    home_mapped    = empty;
    home_mapped[2] = entry(HOME, OTHER);
    home_mapped[5] = entry(MAPPED, OTHER);
    twice          = empty;
    twice[0]       = entry(MAPPED, SECTOR);
    twice[3]       = entry(MAPPED, SECTOR);
    home_twice     = empty;
    home_twice[0]  = entry(HOME, SECTOR);
    home_twice[7]  = entry(HOME, SECTOR);

    // Refused tables on a fresh log
    refused_table(0, home_mapped, empty, "one sector from spares in state 3 and 1");
    refused_table(0, twice, empty, "one sector from two spares");
    refused_table(0, home_twice, empty, "one sector from two spares in state 3");
    refused_table(1, twice, empty, "bank 1, one sector from two spares");

    // A retired spare may name the mapped sector
    good    = empty;
    good[0] = entry(MAPPED, SECTOR);
    good[1] = entry(RETIRED, SECTOR);
    cbr_tb.check(cbr_tb.ref_model.record_accepted(cbr_tb.ref_model.make_record(1, good)),
                 "model: good table is accepted at boot");
    committed_table(0, good, "good table");
    cbr_tb.wait_banks_idle();
    check_lines(0, SECTOR, "remapped sector");
    check_lines(0, OTHER, "unmapped sector");

    // Refusals after a commit leave it in force
    refused_table(0, twice, good, "after the commit");
    cbr_tb.wait_banks_idle();
    check_lines(0, SECTOR, "remapped sector after the refusal");

    // The committed table survives a reset
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    check_table(0, good, "after reset");
    check_host_reads("rec_table_check");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
