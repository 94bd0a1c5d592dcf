// =============================================================================
// corner_suspend_patrol.sv : erase suspend in a patrol scan with command collisions
// =============================================================================

module cbr_test;
  `include "patrol_steps.svh"

  localparam int BANK = 0;
  localparam int SCANNED = 150;
  localparam int NEXT = 151;
  localparam int ERASED = 152;
  localparam int READ_SECTOR = 153;
  localparam int APB_TARGET = 154;
  localparam int BRIDGE_TARGET = 155;
  localparam int LATE_TARGET = 156;
  localparam int INTO_SCAN = 5000;
  localparam int INTO_ERASE = 3000;
  localparam int PE_TIMEOUT = 1_500_000;
  localparam int RESULT_POLLS = 8;

  // The bridge request reaches the register file a few clk cycles after its
  // Update-DR, and the ports do not show which cycle. The APB write follows
  // the Update-DR edge, as the JTAG master records it, by an offset that the
  // seed picks, so the seeds together sweep the arrival cycle.
  localparam int OFFSETS = 12;

  bit stop_reader;

  task automatic reader();
    while (!stop_reader) begin
      host_read_bounded(host_addr(BANK, READ_SECTOR, $urandom_range(LINES - 1), $urandom_range(3)),
                        "host read");
      cbr_tb.wait_cycles($urandom_range(400));
    end
  endtask

  task automatic start_erase(input string tag);
    reg_write(pe_reg(PE_ADDR_OFFSET, BANK), 32'(ERASED) << PE_ADDR_SECT_LSB, {tag, " PE_ADDR"});
    reg_write(pe_reg(PE_CTRL_OFFSET, BANK), PE_CTRL_START_MASK | PE_CTRL_OP_MASK, {tag, " start"});
  endtask

  task automatic wait_erase(input string tag);
    logic [31:0] status;
    longint unsigned start;
    start = cbr_tb.cycle;
    do begin
      reg_read(pe_reg(PE_STATUS_OFFSET, BANK), status, tag);
      if (status[PE_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(64);
    end while (status[PE_STATUS_DONE_LSB] !== 1'b1 && cbr_tb.cycle - start < PE_TIMEOUT);
    cbr_tb.check_eq(status[PE_STATUS_DONE_LSB], 1'b1, {tag, " ended"});
    cbr_tb.check_eq(field(status, PE_STATUS_STATUS_MASK, PE_STATUS_STATUS_LSB), PE_STATUS_STATUS_OK,
                    {tag, " status OK"});
  endtask

  // Bridge request and an APB write offset cycles after its Update-DR
  task automatic collide(input logic [11:0] bridge_addr, input logic [31:0] bridge_data,
                         input logic [11:0] apb_addr, input logic [31:0] apb_data,
                         input int offset, output logic slverr);
    longint unsigned updates;
    updates = cbr_tb.u_jtag.update_clk;
    fork
      cbr_tb.u_jtag.reg_request(1'b1, bridge_addr, bridge_data);
      begin
        wait (cbr_tb.u_jtag.update_clk != updates);
        cbr_tb.to_low_phase();
        if (offset > 0) cbr_tb.wait_cycles(offset);
        cbr_tb.u_apb.write(apb_addr, apb_data, 4'hF, slverr);
      end
    join
  endtask

  // Result of the last bridge request, captured until it is not BUSY
  task automatic bridge_result(output logic [31:0] data, output bridge_status_e status);
    int polls;
    polls = 0;
    do begin
      cbr_tb.wait_cycles(16);
      cbr_tb.u_jtag.reg_result(data, status);
      polls++;
    end while (status == BRIDGE_BUSY && polls < RESULT_POLLS);
    cbr_tb.check(status != BRIDGE_BUSY, "bridge request ended");
  endtask

  // Number of reads of a whole register scan of a bank 1 sector
  function automatic int scan_reads(input int sector);
    cbr_scan_ref expected;
    expected = new(cbr_tb.ref_model);
    expected.predict(1, sector, cbr_tb.ref_model.nominal_ref);
    return LINES * expected.log_count();
  endfunction

  function automatic int segment_reads(input int bank, input int psect, input int from);
    int total;
    total = 0;
    for (int index = from; index < segments.size(); index++) begin
      if (segments[index].bank == bank && segments[index].psect == psect) begin
        total += segments[index].strobes;
      end
    end
    return total;
  endfunction

  // Waits for the first segment of a sector at or after from, and returns
  // its index, or -1.
  task automatic wait_psect(input int bank, input int psect, input int from, input string tag,
                            output int found);
    longint unsigned start;
    start = cbr_tb.cycle;
    found = -1;
    while (found < 0 && cbr_tb.cycle - start < 3 * SCAN_TIMEOUT) begin
      for (int index = from; index < segments.size() && found < 0; index++) begin
        if (segments[index].bank == bank && segments[index].psect == psect) found = index;
      end
      if (found < 0) cbr_tb.wait_cycles(64);
    end
    cbr_tb.check(found >= 0, {tag, " began"});
  endtask

  initial begin
    patrol_scan_t    retry;
    patrol_status_t  status;
    scan_seen_t      seen;
    cbr_scan_ref     late_scan;
    bridge_status_e  bridge;
    logic     [31:0] data;
    logic     [31:0] value;
    logic            slverr;
    int              offset;
    int              winner;
    int              first_new;
    int              found;
    int              cycles;
    longint unsigned start;

    patrol_bench_start("corner_suspend_patrol");
    for (int sector = SCANNED; sector <= LATE_TARGET; sector++) begin
      cbr_tb.preload_sector_random(sector >= APB_TARGET ? 1 : 0, sector, 32'hC100 + sector);
    end
    host_psect[BANK][READ_SECTOR] = 1'b1;
    ignored_psect[BANK][ERASED] = 1'b1;
    patrol_bench_ready();
    cbr_tb.u_jtag.set_period(20ns);
    cbr_tb.u_jtag.trst_pulse();
    cbr_tb.u_jtag.reset_tap();
    offset = int'(cbr_tb.seed % OFFSETS);
    cbr_tb.note($sformatf("APB write %0d clk cycles after the Update-DR", offset));

    // Patrol scan of bank 0, then an erase in the same bank under host reads
    set_range(BANK, SCANNED, NEXT);
    set_range(1 - BANK, 1, 0);
    reg_write(IRQ_EN_OFFSET, IRQ_EN_SCAN_DONE_MASK, "IRQ_EN");
    patrol_on(1'b1);
    wait_segments(1, SCAN_TIMEOUT, "patrol scan");
    stop_reader = 1'b0;
    fork
      reader();
    join_none
    cbr_tb.wait_cycles(INTO_SCAN);
    start_erase("erase under the scan");
    cbr_tb.wait_cycles(INTO_ERASE);

    // Both masters start a scan, APB at the chosen offset
    collide(BIST_CTRL_OFFSET, scan_word(1, BRIDGE_TARGET), BIST_CTRL_OFFSET,
            scan_word(1, APB_TARGET), offset, slverr);
    bridge_result(data, bridge);
    cbr_tb.check_eq(data, 32'd0, "bridge write returns data 0");
    cbr_tb.check(slverr === 1'b0 && bridge == BRIDGE_REFUSED || slverr === 1'b1 && bridge == BRIDGE_DONE,
                 $sformatf("one start taken, one refused (PSLVERR %b, bridge %0d)", slverr, bridge));
    winner = slverr === 1'b0 ? APB_TARGET : BRIDGE_TARGET;
    cbr_tb.note($sformatf("the %s start won", slverr === 1'b0 ? "APB" : "bridge"));
    cbr_tb.measure("corner_apb_won", slverr === 1'b0 ? 1.0 : 0.0);

    // The register scan runs whole and holds its results, so the patrol
    // scans its sector again only after the release through BIST_STATUS.DONE.
    retry = patrol.predict(BANK);
    start = cbr_tb.cycle;
    while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < 2 * SCAN_TIMEOUT) cbr_tb.wait_cycles(16);
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, "register scan ended");
    read_patrol(status, "while held");
    cbr_tb.check(status.held && !status.scanning, "patrol held by the register scan");
    reg_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, "release through BIST_STATUS.DONE");
    wait_psect(BANK, NEXT, 1, "next patrol sector", found);
    cbr_tb.check(segments.size() >= 4 && found == 3, $sformatf(
                 "patrol scan, register scan, patrol scan again, next sector (%0d segments)",
                 segments.size()));
    if (segments.size() >= 4) begin
      cbr_tb.check(segments[0].bank == BANK && segments[0].psect == retry.psect, "patrol scan first");
      cbr_tb.check(segments[1].bank == 1 && segments[1].psect == winner, "winning register scan");
      cbr_tb.check_eq(segments[1].strobes, scan_reads(winner), "register scan reads");
      check_segment(2, retry, "patrol scan again");
    end
    cbr_tb.check_eq(segment_reads(1, APB_TARGET + BRIDGE_TARGET - winner, 0), 0,
                    "the refused start scanned nothing");
    check_irq_bit(IRQ_RAW_SCAN_DONE_LSB, 1'b1, "IRQ_RAW.SCAN_DONE of the register scan");
    read_patrol(status, "after the retry");
    cbr_tb.check_eq(status.retry, 0, "preemption not counted as a retry");
    wait_erase("erase under the scan");
    reg_write(IRQ_RAW_OFFSET, '1, "IRQ_RAW clear");

    // APB clears ENABLE while the bridge starts a scan
    start_erase("second erase");
    late_scan = new(cbr_tb.ref_model);
    late_scan.predict(1, LATE_TARGET, cbr_tb.ref_model.nominal_ref);
    first_new = segments.size();
    collide(BIST_CTRL_OFFSET, scan_word(1, LATE_TARGET), PATROL_CTRL_OFFSET,
            patrol_word(1'b0, 1'b0), (offset + OFFSETS / 2) % OFFSETS, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "patrol off beside the bridge accepted");
    patrol.disable_patrol();
    bridge_result(data, bridge);
    cbr_tb.check_eq(bridge, BRIDGE_DONE, "bridge scan start taken beside the disable");
    wait_psect(1, LATE_TARGET, first_new, "late register scan", found);
    start = cbr_tb.cycle;
    while (cbr_tb.irq !== 1'b1 && cbr_tb.cycle - start < SCAN_TIMEOUT) cbr_tb.wait_cycles(16);
    cbr_tb.check_eq(cbr_tb.irq, 1'b1, "late register scan ended");
    read_scan(seen, "late register scan");
    cbr_tb.check_eq(seen.status, SCAN_OK, "late register scan status");
    cbr_tb.check_eq(seen.from_patrol, 1'b0, "late register scan not a patrol scan");
    cbr_tb.check_eq(seen.psect, LATE_TARGET, "late register scan sector");
    check_scan_log(late_scan, seen.log_count, "late register scan");
    wait_erase("second erase");
    stop_reader = 1'b1;
    wait_scan_quiet(4000, 100_000, "end");
    read_patrol(status, "end");
    cbr_tb.check(!status.active && !status.scanning, "patrol off and its sector not retried");
    cbr_tb.check_eq(segments.size(), first_new + 1, "no patrol scan after the disable");
    cbr_tb.check_eq(segment_reads(1, LATE_TARGET, first_new), LINES * late_scan.log_count(),
                    "late register scan reads");

    // Erased sector, host reads and the registers of the patrol
    cbr_tb.wait_banks_idle();
    host_psect[BANK][ERASED] = 1'b1;
    for (int line = 0; line < LINES; line += 64) begin
      cbr_tb.u_ahb.read(host_addr(BANK, ERASED, line, line % 4), 3'd2, data, slverr, cycles);
      cbr_tb.check(slverr === 1'b0 && data === '1, $sformatf("erased line %0d reads ones", line));
    end
    reg_read(PATROL_SKIP_OFFSET, value, "PATROL_SKIP");
    cbr_tb.check_eq(value, 32'd0, "no sector skipped");
    check_host_reads("corner_suspend_patrol");
    cbr_tb.check(host_reads > 50, "host reads were served throughout");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
