// =============================================================================
// disturb_queue.sv : refresh queue entries, full-queue retries and removals
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int THRESHOLD = 8;
  localparam int BANK = 0;
  localparam int OTHER_BANK = 1;
  localparam int OTHER_SECTOR = 20;
  localparam int FIRST_SPARE = 0;

  // Crossing order of bank 0; the fifth finds the queue full
  localparam int SECTOR_A = 10;
  localparam int SECTOR_B = 11;
  localparam int SECTOR_C = 12;
  localparam int SECTOR_D = 13;
  localparam int SECTOR_E = 14;

  int line_cursor[NUM_BANKS][256];

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  // Host misses on fresh lines of a logical sector, then the queue and the
  // counters of every sector the step touches
  task automatic hammer(input int bank, input int lsect, input int reads, input string tag);
    cbr_tb.disturb_host_lines(bank, lsect, line_cursor[bank][lsect], reads, tag);
    line_cursor[bank][lsect] += reads;
    cbr_tb.wait_banks_idle();
  endtask

  task automatic check_all(input int bank, input int psects[$], input string tag);
    cbr_tb.disturb_check_queue(tag);
    foreach (psects[index]) cbr_tb.disturb_check_count(bank, psects[index], tag);
  endtask

  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] status;
    logic [31:0] value;
    int          main_sectors[$];
    int          refresh_spare;
    int          polls;
    logic [31:0] last_queue;
    string       text;

    cbr_tb.begin_test("disturb_queue");
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    main_sectors = '{SECTOR_A, SECTOR_B, SECTOR_C, SECTOR_D, SECTOR_E};
    foreach (main_sectors[index]) begin
      cbr_tb.preload_sector_random(BANK, main_sectors[index], 32'hE0 + 32'(index));
      cbr_tb.ci_erase_tail(BANK, main_sectors[index], 64);
    end
    cbr_tb.preload_sector_random(OTHER_BANK, OTHER_SECTOR, 32'hE1E1);
    cbr_tb.ci_erase_tail(OTHER_BANK, OTHER_SECTOR, 64);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.disturb_fast_reads();
    cbr_tb.disturb_set_threshold(THRESHOLD);
    cbr_tb.wait_banks_idle();
    check_all(BANK, main_sectors, "start");

    // Four crossings fill the queue of bank 0 in crossing order, one step
    // below the threshold first
    for (int index = 0; index < 4; index++) begin
      hammer(BANK, main_sectors[index], THRESHOLD - 1, $sformatf("below the threshold %0d", index));
      cbr_tb.check_eq(cbr_tb.disturb_model.queue[BANK].size(), index, "model queue before");
      check_all(BANK, '{main_sectors[index]}, $sformatf("one read short, sector %0d",
                                                        main_sectors[index]));
      hammer(BANK, main_sectors[index], 1, "crossing");
      cbr_tb.check_eq(cbr_tb.disturb_model.queue[BANK].size(), index + 1, "model queue after");
      check_all(BANK, '{main_sectors[index]}, $sformatf("crossing of sector %0d",
                                                        main_sectors[index]));
    end

    // Bank 1 keeps a queue of its own
    hammer(OTHER_BANK, OTHER_SECTOR, THRESHOLD + 2, "bank 1 crossing");
    check_all(OTHER_BANK, '{OTHER_SECTOR}, "bank 1 crossing");

    // Reads of a queued sector add nothing to the queue
    hammer(BANK, SECTOR_B, 5, "queued sector read again");
    check_all(BANK, main_sectors, "queued sector read again");

    // The fifth crossing finds the queue full, and so does every retry
    hammer(BANK, SECTOR_E, THRESHOLD, "fifth crossing");
    cbr_tb.check(cbr_tb.disturb_model.crossings_refused[BANK] == 1, "model refused the fifth");
    check_all(BANK, '{SECTOR_E}, "fifth crossing");
    hammer(BANK, SECTOR_E, 2, "fifth sector retried");
    check_all(BANK, '{SECTOR_E}, "fifth sector retried");

    // An erase of B removes its entry and clears its count, and the next
    // read of E queues it
    cbr_tb.disturb_erase(BANK, SECTOR_B, status, "erase of B");
    cbr_tb.check_eq((status & PE_STATUS_STATUS_MASK) >> PE_STATUS_STATUS_LSB, PE_STATUS_STATUS_OK,
                    "erase of B status");
    cbr_tb.wait_banks_idle();
    cbr_tb.check(!cbr_tb.disturb_model.pending(BANK, SECTOR_B), "model: B left");
    check_all(BANK, '{SECTOR_B, SECTOR_E}, "after the erase of B");
    hammer(BANK, SECTOR_E, 1, "fifth sector after a removal");
    cbr_tb.check(cbr_tb.disturb_model.pending(BANK, SECTOR_E), "model: E queued");
    check_all(BANK, main_sectors, "E queued after the removal");

    // A relocation of C moves the logical sector off its main sector, so
    // the entry of C leaves when the record commits. The spare's own reads
    // find the queue full until then.
    cbr_tb.disturb_repair(BANK, SECTOR_C, REPAIR_CTRL_MODE_COPY, status, "relocation of C");
    cbr_tb.check_eq((status & REPAIR_STATUS_STATUS_MASK) >> REPAIR_STATUS_STATUS_LSB,
                    REPAIR_STATUS_STATUS_OK, "relocation status");
    cbr_tb.check_eq((status & REPAIR_STATUS_SPARE_MASK) >> REPAIR_STATUS_SPARE_LSB, FIRST_SPARE,
                    "relocation takes the lowest free spare");
    cbr_tb.ref_model.boot_load(BANK);
    cbr_tb.ref_model.buffer_invalidate(BANK);
    cbr_tb.disturb_release(BANK, SECTOR_C);
    cbr_tb.wait_banks_idle();
    check_all(BANK, '{SECTOR_C, spare_psect(FIRST_SPARE)}, "after the relocation of C");

    // Host reads of C now reach the spare, whose count is past the threshold
    hammer(BANK, SECTOR_C, 1, "relocated sector");
    cbr_tb.check(cbr_tb.disturb_model.pending(BANK, spare_psect(FIRST_SPARE)), "model: spare queued");
    check_all(BANK, '{SECTOR_C, spare_psect(FIRST_SPARE)}, "spare queued");

    // A manual refresh of A, on its main sector, borrows the first free
    // spare after spare 7, which is spare 1. Its end clears the counter of
    // A and the freed spare leaves the queue.
    refresh_spare = 1;
    cbr_tb.disturb_repair(BANK, SECTOR_A, REPAIR_CTRL_MODE_REFRESH, status, "refresh of A");
    cbr_tb.check_eq((status & REPAIR_STATUS_STATUS_MASK) >> REPAIR_STATUS_STATUS_LSB,
                    REPAIR_STATUS_STATUS_OK, "refresh status");
    reg_read(REFRESH_STATUS_OFFSET, value, "REFRESH_STATUS");
    cbr_tb.check_eq((value & REFRESH_STATUS_STATUS_MASK) >> REFRESH_STATUS_STATUS_LSB,
                    REFRESH_STATUS_STATUS_OK, "REFRESH_STATUS status");
    cbr_tb.check_eq((value & REFRESH_STATUS_SPARE_MASK) >> REFRESH_STATUS_SPARE_LSB, refresh_spare,
                    "REFRESH_STATUS spare");
    reg_read(REFRESH_LAST_OFFSET, value, "REFRESH_LAST");
    cbr_tb.check_eq(value, (32'(BANK) << 28) | (32'(SECTOR_A) << 16) | 32'(SECTOR_A),
                    "REFRESH_LAST of a manual refresh");
    reg_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
    cbr_tb.check_eq(value, 32'd1, "REFRESH_COUNT");
    cbr_tb.ref_model.boot_load(BANK);
    cbr_tb.ref_model.buffer_invalidate(BANK);
    cbr_tb.disturb_refresh_end(BANK, SECTOR_A);
    cbr_tb.disturb_release(BANK, spare_psect(refresh_spare));
    cbr_tb.wait_banks_idle();
    cbr_tb.check(!cbr_tb.disturb_model.pending(BANK, SECTOR_A), "model: A left");
    check_all(BANK, '{SECTOR_A, spare_psect(refresh_spare), spare_psect(FIRST_SPARE)},
              "after the refresh of A");
    hammer(BANK, SECTOR_A, 3, "refreshed sector");
    check_all(BANK, '{SECTOR_A, spare_psect(refresh_spare)}, "refreshed sector read");

    // Erases empty the queue of bank 0, C through its spare
    for (int index = 0; index < 3; index++) begin
      int lsect;
      lsect = index == 0 ? SECTOR_C : (index == 1 ? SECTOR_D : SECTOR_E);
      cbr_tb.disturb_erase(BANK, lsect, status, $sformatf("erase of logical %0d", lsect));
      cbr_tb.check_eq((status & PE_STATUS_STATUS_MASK) >> PE_STATUS_STATUS_LSB,
                      PE_STATUS_STATUS_OK, "erase status");
    end
    cbr_tb.ref_model.buffer_invalidate(BANK);
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.queue[BANK].size(), 0, "model: bank 0 queue empty");
    check_all(BANK, '{SECTOR_C, SECTOR_D, SECTOR_E, spare_psect(FIRST_SPARE)}, "after the erases");

    // AUTO_REFRESH hands the head of bank 1 to the engine, which refreshes
    // it through spare 0 of bank 1, the first free spare after spare 7
    // The wait ends when REFRESH_COUNT counts the queued refresh. Changes of
    // the queue view are noted on the way, as the record of the run.
    cbr_tb.disturb_set_auto(1'b1);
    polls      = 0;
    last_queue = '1;
    do begin
      reg_read(DISTURB_QUEUE_OFFSET, value, "DISTURB_QUEUE");
      if (value != last_queue) begin
        last_queue = value;
        text = "";
        for (int index = 0; index < 4; index++) begin
          reg_read(cbr_tb.disturb_entry_addr(OTHER_BANK, index), value, "DISTURB_QUEUE_ENTRY");
          if (value[31]) text = {text, $sformatf(" %0d", value[8:0])};
        end
        reg_read(REFRESH_STATUS_OFFSET, value, "REFRESH_STATUS");
        cbr_tb.note($sformatf("bank 1 queue [%s ], REFRESH_STATUS %h", text, value));
      end
      reg_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
      if (value < 2) cbr_tb.wait_cycles(64);
      polls++;
    end while (value < 2 && polls < 40_000);
    cbr_tb.check_eq(value, 32'd2, "queued refresh counted in REFRESH_COUNT");
    reg_read(REFRESH_STATUS_OFFSET, value, "REFRESH_STATUS");
    cbr_tb.check_eq((value & REFRESH_STATUS_SPARE_MASK) >> REFRESH_STATUS_SPARE_LSB, 0,
                    "queued refresh spare");

    // Nothing is left to refresh: the sector was cleared and the spare freed
    cbr_tb.wait_cycles(2000);
    reg_read(REFRESH_STATUS_OFFSET, value, "REFRESH_STATUS");
    cbr_tb.check_eq(value & (REFRESH_STATUS_STATUS_MASK | REFRESH_STATUS_DONE_MASK
                    | REFRESH_STATUS_BUSY_MASK), REFRESH_STATUS_DONE_MASK,
                    "no refresh after the queued one, REFRESH_STATUS");
    cbr_tb.disturb_set_auto(1'b0);
    reg_read(REFRESH_LAST_OFFSET, value, "REFRESH_LAST");
    cbr_tb.check_eq(value, 32'h8000_0000 | (32'(OTHER_BANK) << 28) | (32'(OTHER_SECTOR) << 16)
                    | 32'(OTHER_SECTOR), "REFRESH_LAST of a queued refresh");
    reg_read(REPAIR_CMD_OFFSET, value, "REPAIR_CMD");
    cbr_tb.check_eq(value & 32'hD1FF_3000, 32'hC000_0000 | (32'(OTHER_BANK) << 28)
                    | (32'(OTHER_SECTOR) << 16) | (32'(REPAIR_CTRL_MODE_REFRESH) << 12),
                    "REPAIR_CMD of a queued refresh");
    reg_read(REFRESH_COUNT_OFFSET, value, "REFRESH_COUNT");
    cbr_tb.check_eq(value, 32'd2, "REFRESH_COUNT after the queued refresh");
    // The take itself is not reported: the erase of the main sector and the
    // end of the refresh remove the entry of the sector in the model, which
    // leaves the same queue as the take followed by its re-queue.
    cbr_tb.disturb_refresh_end(OTHER_BANK, OTHER_SECTOR);
    cbr_tb.disturb_release(OTHER_BANK, spare_psect(0));
    cbr_tb.ref_model.boot_load(OTHER_BANK);
    cbr_tb.ref_model.buffer_invalidate(OTHER_BANK);
    cbr_tb.wait_banks_idle();
    check_all(OTHER_BANK, '{OTHER_SECTOR, spare_psect(0)}, "after the queued refresh");
    hammer(OTHER_BANK, OTHER_SECTOR, 2, "queued refresh sector read");
    check_all(OTHER_BANK, '{OTHER_SECTOR}, "queued refresh sector read");

    // Final view of both banks
    cbr_tb.disturb_check_range(BANK, 0, cbr_ref_disturb_pkg::SECTORS - 1, "final");
    cbr_tb.disturb_check_range(OTHER_BANK, 0, cbr_ref_disturb_pkg::SECTORS - 1, "final");
    cbr_tb.disturb_check_queue("final");
    cbr_tb.finish();
  end

endmodule
