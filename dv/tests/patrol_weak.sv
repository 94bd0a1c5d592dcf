// =============================================================================
// patrol_weak.sv : weak sector found by the patrol and relocated
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int BANK = 1;
  localparam int WEAK = 110;
  localparam int LAST = 111;
  localparam int WEAK_LINE = 50;
  localparam real WEAK_THRESHOLD = 133.0;

  initial begin
    patrol_scan_t          first;
    repair_seen_t          repair;
    repair_status_e        predicted;
    logic           [ 9:0] table_after[SPARES];
    logic           [31:0] value;
    int                    spare;

    patrol_bench_start("patrol_weak");
    for (int sector = WEAK; sector <= LAST; sector++) begin
      cbr_tb.preload_sector_random(BANK, sector, 32'h9900 + sector);
    end
    weaken(BANK, WEAK, WEAK_LINE, WEAK_THRESHOLD);
    patrol_bench_ready();

    set_range(0, 1, 0);
    set_range(BANK, WEAK, LAST);
    reg_write(REPAIR_CFG_OFFSET, REPAIR_CFG_AUTO_REPAIR_MASK, "AUTO_REPAIR on");
    patrol.auto_repair = 1'b1;
    reg_write(IRQ_EN_OFFSET, IRQ_EN_WEAK_SECTOR_MASK, "IRQ_EN");
    patrol_on(1'b1);
    first = patrol.predict(BANK);
    cbr_tb.note({"expected ", patrol.describe(first)});
    cbr_tb.check(first.weak_sector, "model: shaped sector is weak");

    // Weak result and its registers
    begin
      longint unsigned start;
      start = cbr_tb.cycle;
      while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT) cbr_tb.wait_cycles(4);
    end
    ignored_psect[BANK][WEAK] = 1'b1;
    for (int index = 0; index < SPARES; index++) ignored_psect[BANK][spare_psect(index)] = 1'b1;
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, "WEAK_SECTOR raised irq");
    patrol.scan_ended(BANK, first, 1'b0);
    cbr_tb.check(patrol.repair_pending && patrol.repair_sector == WEAK,
                 "model: weak sector goes to the repair engine");
    predicted = patrol.predict_repair(table_after, spare);
    check_patrol_registers("weak scan");
    check_segment(0, first, "weak scan");

    // Relocation issued from the candidate
    wait_repair(REPAIR_TIMEOUT, repair, "automatic relocation");
    cbr_tb.check_eq(repair.status, predicted, "relocation status");
    cbr_tb.check_eq(repair.spare, spare, "relocation spare");
    reg_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
    cbr_tb.check_eq(value[REPAIR_CMD_AUTO_LSB], 1'b1, "issued from the candidate");
    cbr_tb.check_eq(field(value, REPAIR_CMD_MODE_MASK, REPAIR_CMD_MODE_LSB), REPAIR_COPY, "mode COPY");
    cbr_tb.check_eq(field(value, REPAIR_CMD_SECT_MASK, REPAIR_CMD_SECT_LSB), WEAK, "relocated sector");
    check_irq_bit(IRQ_RAW_REPAIR_DONE_LSB, 1'b1, "IRQ_RAW.REPAIR_DONE");
    patrol_off();
    wait_scan_quiet(2000, 100_000, "after disable");
    model_commit(BANK);
    check_table(BANK, table_after, "after the relocation");
    cbr_tb.wait_banks_idle();
    check_lines(BANK, WEAK, "relocated sector");
    check_host_reads("patrol_weak");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
