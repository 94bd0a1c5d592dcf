// =============================================================================
// trim_store_refused.sv : stores refused while loading or busy
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_ref_trim_pkg::*;

  localparam int STEADY = 100;
  localparam int FIRST_SEQ = 5;
  localparam int FIRST_SLOTS = 3;
  localparam int TIMEOUT = 600_000;
  localparam int LOAD_TIMEOUT = 20_000;
  localparam int QUIET = 2000;

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic void spare_entries(input int lsect, output logic [9:0] entries[SPARES]);
    for (int spare = 0; spare < SPARES; spare++) entries[spare] = '0;
    if (lsect >= 0) entries[lsect%SPARES] = {2'd1, 8'(lsect)};
  endfunction

  // The erase-verify trim stays at or above zero, so that every erase of an
  // information sector passes at the trimmed codes.
  function automatic table_t table_of(input int bank);
    return uniform_table(20 + bank, 30, 2 - bank, 3, 1);
  endfunction

  function automatic int other_sector(input int psect);
    return psect == INFO_SECTOR_0 ? INFO_SECTOR_1 : INFO_SECTOR_0;
  endfunction

  task automatic read_rec(input logic [11:0] offset, input int bank, output logic [31:0] value,
                          input string tag);
    cbr_tb.trim_read(cbr_tb.rec_register(offset, bank), value, tag);
  endtask

  // A refused start leaves REC_STATUS as it was and makes no pulse
  task automatic refused_start(input int bank, input logic [31:0] command, input string tag);
    logic [31:0] kept;
    logic [31:0] seen;
    int          prog_pulses;
    int          erase_pulses;
    prog_pulses  = cbr_tb.u_flash.prog_pulses[bank];
    erase_pulses = cbr_tb.u_flash.erase_pulses[bank];
    read_rec(cbr_regs_pkg::REC_STATUS_OFFSET, bank, kept, {tag, " REC_STATUS before"});
    cbr_tb.trim_write(cbr_tb.rec_register(cbr_regs_pkg::REC_CTRL_OFFSET, bank), command, 1'b1, tag);
    read_rec(cbr_regs_pkg::REC_STATUS_OFFSET, bank, seen, {tag, " REC_STATUS after"});
    cbr_tb.check_eq(seen & 32'hF, kept & 32'hF, {tag, ": REC_STATUS kept"});
    if (!cbr_tb.bank_ready[bank]) begin
      cbr_tb.wait_cycles(QUIET);
      cbr_tb.check_eq(cbr_tb.u_flash.prog_pulses[bank], prog_pulses, {tag, ": no program pulse"});
      cbr_tb.check_eq(cbr_tb.u_flash.erase_pulses[bank], erase_pulses, {tag, ": no erase pulse"});
    end
  endtask

  // Log state after a boot as the reference model reads the cells
  function automatic void boot_state(input int bank, output int seq_number, output int next_slot,
                                     output bit rewrite);
    rewrite    = cbr_tb.ref_model.boot_rewrite[bank];
    seq_number = cbr_tb.ref_model.boot_seq[bank] + (rewrite ? 1 : 0);
    next_slot  = cbr_tb.ref_model.highest_nonblank[bank] + 1 + (rewrite ? 1 : 0);
  endfunction

  task automatic wait_committed(input int bank, input string tag);
    logic [31:0] status;
    cbr_tb.rec_wait_done(bank, status, TIMEOUT);
    cbr_tb.check_eq(status & 32'hF, cbr_regs_pkg::REC_STATUS_DONE_MASK
                    | cbr_regs_pkg::REC_STATUS_COMMITTED_MASK, {tag, " committed"});
  endtask

  // The trim area and slot 0 of the sector a store compacted into, the log
  // state in the registers, and the reference model's reading of the cells
  task automatic check_store(input int bank, input int psect, input int seq_number,
                             input bit rewrite, input logic [9:0] entries[SPARES],
                             input string tag);
    area_t area;
    area = cbr_tb.trim_model.read_area(cbr_tb.ref_model, bank, psect);
    cbr_tb.check(area.accepted, {tag, " trim area accepted"});
    cbr_tb.check_eq(area.word, cbr_tb.trim_model.make_word(seq_number, table_of(bank)), {
                    tag, " trim area word"});
    cbr_tb.check_eq(cbr_tb.ref_model.read_slot(bank, 0, psect).voted,
                    cbr_tb.ref_model.make_record(seq_number, entries), {tag, " record in slot 0"});
    cbr_tb.check_log_state(bank, psect, seq_number, 1, rewrite, entries, tag);
    check_model(bank, psect, seq_number, entries, tag);
  endtask

  function automatic void check_model(input int bank, input int psect, input int seq_number,
                                      input logic [9:0] entries[SPARES], input string tag);
    cbr_tb.ref_model.boot_load(bank);
    cbr_tb.ref_model.buffer_invalidate(bank);
    cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], psect, {tag, " model: active sector"});
    cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], seq_number, {tag, " model: sequence number"});
    for (int spare = 0; spare < SPARES; spare++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.spare_table[bank][spare], entries[spare], $sformatf(
                      "%s model: spare %0d", tag, spare));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [ 9:0] entries      [NUM_BANKS][SPARES];
    logic [ 9:0] next_entries [SPARES];
    logic [31:0] value;
    int          waited;
    int          seq_number   [NUM_BANKS];
    int          next_slot;
    bit          rewrite      [NUM_BANKS];

    cbr_tb.begin_test("trim_store_refused");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      spare_entries(3 + bank, entries[bank]);
      cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_0);
      cbr_tb.u_flash.preload_sector_erased(bank, INFO_SECTOR_1);
      cbr_tb.preload_trim_area(bank, INFO_SECTOR_0, FIRST_SEQ, table_of(bank));
      cbr_tb.preload_log(bank, INFO_SECTOR_0, 0, FIRST_SLOTS, FIRST_SEQ, entries[bank]);
      seq_number[bank] = FIRST_SEQ + FIRST_SLOTS - 1;
    end

    // Boot held for a sample, with both tables in use and neither bank ready
    cbr_tb.sensor_stop();
    cbr_tb.sensor_set(STEADY);
    cbr_tb.reset_dut();
    cbr_tb.test_mode_on();
    waited = 0;
    do begin
      cbr_tb.trim_read(TRIM_STATUS_OFFSET, value, "TRIM_STATUS during the boot");
      if (value[9:8] !== 2'b11) cbr_tb.wait_cycles(64);
      waited += 67;
    end while (value[9:8] !== 2'b11 && waited < LOAD_TIMEOUT);
    cbr_tb.check_eq(value[9:8], 2'b11, "both tables in use before the first sample");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      string tag;
      tag = $sformatf("bank %0d loading", bank);
      cbr_tb.check_eq(cbr_tb.bank_ready[bank], 1'b0, {tag, ": bank_ready low"});
      read_rec(cbr_regs_pkg::REC_STATE_OFFSET, bank, value, {tag, " REC_STATE"});
      cbr_tb.check_eq(value & (cbr_regs_pkg::REC_STATE_READY_MASK
                               | cbr_regs_pkg::REC_STATE_BUSY_MASK),
                      cbr_regs_pkg::REC_STATE_BUSY_MASK, {tag, ": REC_STATE busy and not ready"});
      refused_start(bank, REC_CTRL_STORE_MASK, {tag, ": REC_CTRL.STORE"});
      refused_start(bank, cbr_regs_pkg::REC_CTRL_START_MASK, {tag, ": REC_CTRL.START"});
      cbr_tb.check_eq(cbr_tb.bank_ready[bank], 1'b0, {tag, ": still loading after the starts"});
    end

    // The sample lets the boot finish
    cbr_tb.sensor_sample(STEADY);
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_cycles(LATENCY + 2);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], INFO_SECTOR_0, $sformatf(
                      "bank %0d model: sector 264 active", bank));
      boot_state(bank, seq_number[bank], next_slot, rewrite[bank]);
      if (rewrite[bank] || next_slot != FIRST_SLOTS) begin
        cbr_tb.note($sformatf("bank %0d: the model reads slot %0d as the highest that is not blank",
                              bank, cbr_tb.ref_model.highest_nonblank[bank]));
      end
      cbr_tb.check_log_state(bank, INFO_SECTOR_0, seq_number[bank], next_slot, rewrite[bank],
                             entries[bank], $sformatf("bank %0d after the boot", bank));
    end
    cbr_tb.trim_check_status("after the boot");
    cbr_tb.trim_check_table(0, "after the boot");
    cbr_tb.trim_check_table(1, "after the boot");

    // Stores in both banks, with a second store and a record write of bank 0
    // meeting its busy record store
    cbr_tb.rec_store_start(0);
    read_rec(cbr_regs_pkg::REC_STATUS_OFFSET, 0, value, "store of bank 0 REC_STATUS");
    cbr_tb.check_eq(value & 32'hF, cbr_regs_pkg::REC_STATUS_BUSY_MASK, "store of bank 0 running");
    refused_start(0, REC_CTRL_STORE_MASK, "store during a store");
    refused_start(0, cbr_regs_pkg::REC_CTRL_START_MASK, "record write during a store");
    cbr_tb.rec_store_start(1);
    refused_start(1, REC_CTRL_STORE_MASK, "bank 1 store during its store");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      wait_committed(bank, $sformatf("store of bank %0d", bank));
      seq_number[bank]++;
      check_store(bank, INFO_SECTOR_1, seq_number[bank], rewrite[bank], entries[bank], $sformatf(
                  "store of bank %0d", bank));
    end
    cbr_tb.trim_read(cbr_regs_pkg::IRQ_RAW_OFFSET, value, "IRQ_RAW");
    cbr_tb.check_eq(value[cbr_regs_pkg::IRQ_RAW_RECORD_DONE_LSB], 1'b1, "RECORD_DONE raised");
    cbr_tb.check_eq(value[cbr_regs_pkg::IRQ_RAW_RECORD_ERROR_LSB], 1'b0, "no RECORD_ERROR");

    // A store during a record write
    spare_entries(12, next_entries);
    cbr_tb.rec_write_start(0, next_entries);
    refused_start(0, REC_CTRL_STORE_MASK, "store during a record write");
    wait_committed(0, "record write");
    seq_number[0]++;
    cbr_tb.check_log_state(0, INFO_SECTOR_1, seq_number[0], 2, rewrite[0], next_entries,
                           "record write");
    check_model(0, INFO_SECTOR_1, seq_number[0], next_entries, "record write");

    // A store that is then accepted compacts back into sector 264
    cbr_tb.rec_store_start(0);
    wait_committed(0, "second store");
    seq_number[0]++;
    check_store(0, INFO_SECTOR_0, seq_number[0], rewrite[0], next_entries, "second store");

    // Boot with the stored tables
    cbr_tb.trim_power_on(STEADY);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      string tag;
      tag = $sformatf("bank %0d boot after the stores", bank);
      cbr_tb.check_eq(cbr_tb.trim_model.boot_sequence[bank], seq_number[bank], {
                      tag, " model: trim word sequence number"});
      cbr_tb.check_eq(cbr_tb.ref_model.active_sector[bank], bank == 0 ? INFO_SECTOR_0 :
                      INFO_SECTOR_1, {tag, " model: active sector"});
      cbr_tb.check_eq(cbr_tb.ref_model.boot_seq[bank], seq_number[bank], {
                      tag, " model: sequence number"});
      boot_state(bank, seq_number[bank], next_slot, rewrite[bank]);
      if (bank == 0) begin
        cbr_tb.check_log_state(bank, INFO_SECTOR_0, seq_number[bank], next_slot, rewrite[bank],
                               next_entries, tag);
      end else begin
        cbr_tb.check_log_state(bank, INFO_SECTOR_1, seq_number[bank], next_slot, rewrite[bank],
                               entries[bank], tag);
      end
      cbr_tb.trim_check_table(bank, tag);
    end
    cbr_tb.trim_check_status("boot after the stores");
    cbr_tb.trim_check_eff("boot after the stores");

    cbr_tb.finish();
  end

endmodule
