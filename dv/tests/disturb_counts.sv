// =============================================================================
// disturb_counts.sv : read counts of every client against the model
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int MAPPED_SECTOR = 50;
  localparam int MAPPED_SPARE = 2;
  localparam int RELOCATED_SECTOR = 40;
  localparam int ERASED_SECTOR = 5;
  localparam int SCAN_SECTOR = 100;
  localparam int RAW_SECTOR = 9;
  localparam int TRAFFIC_READS = 400;

  localparam logic [2:0] BURST_WRAP4 = 3'b010;
  localparam logic [2:0] BURST_INCR4 = 3'b011;
  localparam logic [2:0] BURST_INCR8 = 3'b101;

  // Sectors that carry data, by bank
  int sectors[NUM_BANKS][$] = '{'{3, 4, ERASED_SECTOR, RAW_SECTOR, RELOCATED_SECTOR, SCAN_SECTOR},
                                '{7, 8, MAPPED_SECTOR, 201}};

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  task automatic reg_read(input logic [11:0] addr, output logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.read(addr, data, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " read accepted"});
  endtask

  function automatic logic [31:0] host_addr(input int bank, input int lsect, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(lsect), 9'(line), 2'(word), 2'b00};
  endfunction

  // ---------------------------------------------------------------------------
  // Host traffic
  // ---------------------------------------------------------------------------
  // Random single reads over the data sectors of both banks, lines far apart
  // so that most of them miss the line buffers
  task automatic host_traffic(input int reads, input int skip_bank, input int skip_lsect,
                              input string tag);
    int bank;
    int lsect;
    int cycles;
    for (int index = 0; index < reads; index++) begin
      bank  = $urandom_range(NUM_BANKS - 1);
      lsect = sectors[bank][$urandom_range(sectors[bank].size() - 1)];
      if (bank == skip_bank && lsect == skip_lsect) continue;
      cbr_tb.host_read_check(host_addr(bank, lsect, $urandom_range(LINES - 1), $urandom_range(3)),
                             tag, 1'b0, 3'd2, cycles);
    end
  endtask

  // Bursts checked beat by beat against the model, in order
  task automatic host_burst(input int bank, input int lsect, input int line, input logic [2:0] burst,
                            input string tag);
    cbr_ref_pkg::host_result_t expected;
    cbr_tb.u_ahb.burst_read(host_addr(bank, lsect, line, 1), burst);
    foreach (cbr_tb.u_ahb.rd_data[beat]) begin
      expected = cbr_tb.ref_model.host_read(cbr_tb.u_ahb.rd_addr[beat]);
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[beat], expected.resp, $sformatf("%s beat %0d resp", tag,
                                                                             beat));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[beat], expected.data, $sformatf("%s beat %0d data", tag,
                                                                             beat));
    end
  endtask

  // Counter reads of the given sectors while traffic runs, each checked
  // against the model's counts of its own window
  task automatic counter_reads(input int bank, input int psects[$], input int rounds,
                               input string tag);
    for (int round = 0; round < rounds; round++) begin
      foreach (psects[index]) cbr_tb.disturb_check_count(bank, psects[index], tag);
    end
  endtask

  // ---------------------------------------------------------------------------
  // Margin scan and raw reads
  // ---------------------------------------------------------------------------
  task automatic scan_start(input int bank, input int lsect, input int votes_code,
                            input string tag);
    reg_write(BIST_CTRL_OFFSET, BIST_CTRL_START_MASK | (32'(votes_code) << BIST_CTRL_VOTES_LSB)
              | (32'(bank) << BIST_CTRL_BANK_LSB) | 32'(lsect), {tag, " start"});
  endtask

  task automatic scan_wait(input string tag);
    logic [31:0] value;
    int          waited;
    waited = 0;
    do begin
      reg_read(BIST_STATUS_OFFSET, value, tag);
      if (value[BIST_STATUS_DONE_LSB] !== 1'b1) cbr_tb.wait_cycles(256);
      waited += 258;
    end while (value[BIST_STATUS_DONE_LSB] !== 1'b1 && waited < 3_000_000);
    cbr_tb.check_eq(value[BIST_STATUS_DONE_LSB], 1'b1, {tag, " ended"});
    cbr_tb.check_eq((value & BIST_STATUS_STATUS_MASK) >> BIST_STATUS_STATUS_LSB,
                    BIST_STATUS_STATUS_OK, {tag, " status"});
    reg_write(BIST_STATUS_OFFSET, BIST_STATUS_DONE_MASK, {tag, " release"});
  endtask

  task automatic raw_read(input int bank, input int psect, input int line, input int code,
                          input string tag);
    logic [31:0] value;
    int          polls;
    reg_write(RAW_ADDR_OFFSET, (32'(bank) << RAW_ADDR_BANK_LSB) | (32'(psect) << RAW_ADDR_SECT_LSB)
              | 32'(line), tag);
    reg_write(RAW_CTRL_OFFSET, RAW_CTRL_START_MASK | (32'(RAW_CTRL_VOTES_FIVE) << RAW_CTRL_VOTES_LSB)
              | 32'(code), {tag, " start"});
    polls = 0;
    do begin
      reg_read(RAW_STATUS_OFFSET, value, tag);
      polls++;
    end while (value[RAW_STATUS_DONE_LSB] !== 1'b1 && polls < 2000);
    cbr_tb.check_eq(value[RAW_STATUS_DONE_LSB], 1'b1, {tag, " ended"});
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] status;
    logic [31:0] word;
    logic        slverr;
    int          start_count;
    int          spare;
    int          watched[$];

    cbr_tb.begin_test("disturb_counts");
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    foreach (sectors[bank, index]) begin
      cbr_tb.preload_sector_random(bank, sectors[bank][index], 32'hC0 + 32'(16 * bank + index));
    end
    cbr_tb.preload_sector_random(1, spare_psect(MAPPED_SPARE), 32'hC0FF);
    foreach (entries[index]) entries[index] = '0;
    entries[MAPPED_SPARE] = {2'd1, 8'(MAPPED_SECTOR)};
    cbr_tb.preload_record(1, 0, 1, entries);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    // Nothing counted by the boot
    cbr_tb.disturb_check_range(0, 0, 8, "after boot");
    cbr_tb.disturb_check_range(1, spare_psect(0), cbr_ref_disturb_pkg::SECTORS - 1, "after boot");

    // Reset RD_WAIT
    cbr_tb.disturb_host_lines(0, 3, 0, 24, "reset RD_WAIT");
    cbr_tb.disturb_host_lines(1, 7, 100, 9, "reset RD_WAIT");
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.count[0][3], 24, "model count at the reset RD_WAIT");
    cbr_tb.disturb_check_count(0, 3, "reset RD_WAIT");
    cbr_tb.disturb_check_count(1, 7, "reset RD_WAIT");

    cbr_tb.disturb_fast_reads();
    cbr_tb.wait_banks_idle();

    // Misses over many sectors with counter reads in the same cycles
    watched = '{3, 4, RAW_SECTOR};
    fork
      host_traffic(TRAFFIC_READS, -1, -1, "traffic");
      counter_reads(0, watched, 6, "during traffic");
    join
    cbr_tb.wait_banks_idle();
    cbr_tb.disturb_check_range(0, 3, 4, "after traffic");
    cbr_tb.disturb_check_count(1, spare_psect(MAPPED_SPARE), "mapped spare after traffic");
    cbr_tb.disturb_check_count(1, MAPPED_SECTOR, "main sector of the mapped spare");
    cbr_tb.check_eq(cbr_tb.disturb_model.count[1][MAPPED_SECTOR], 0,
                    "model: the main sector of a mapped spare is never read");

    // A counter read whose write lands zero to five cycles after the address
    // phase of a miss of the same sector, so its strobe meets the write or
    // the read of the counter
    for (int offset = 0; offset <= 5; offset++) begin
      cbr_tb.wait_banks_idle();
      fork
        begin
          cbr_tb.wait_cycles(offset);
          cbr_tb.disturb_read_count(0, 4, word, $sformatf("strobe at offset %0d", offset));
        end
        cbr_tb.disturb_host_lines(0, 4, 300 + offset, 1, "miss beside a counter read");
      join
    end

    // Bursts, with counter reads of the burst sector running beside them
    watched = '{8};
    fork
      begin
        host_burst(1, 8, 20, BURST_INCR4, "INCR4");
        host_burst(1, 8, 30, BURST_INCR8, "INCR8");
        host_burst(1, 8, 44, BURST_WRAP4, "WRAP4");
        host_burst(1, MAPPED_SECTOR, 60, BURST_INCR8, "INCR8 on the spare");
      end
      counter_reads(1, watched, 4, "during bursts");
    join
    cbr_tb.wait_banks_idle();
    cbr_tb.disturb_check_count(1, 8, "after bursts");
    cbr_tb.disturb_check_count(1, spare_psect(MAPPED_SPARE), "spare after bursts");

    // Register margin scans with single and five-vote reads
    start_count = cbr_tb.disturb_model.count[0][SCAN_SECTOR];
    watched = '{SCAN_SECTOR};
    scan_start(0, SCAN_SECTOR, BIST_CTRL_VOTES_ONE, "scan with one vote");
    fork
      counter_reads(0, watched, 8, "during the scan");
      host_traffic(60, -1, -1, "traffic during the scan");
    join
    scan_wait("scan with one vote");
    cbr_tb.wait_banks_idle();
    cbr_tb.check(cbr_tb.disturb_model.count[0][SCAN_SECTOR] - start_count >= 2 * LINES,
                 "model: the scan read the sector at least twice over");
    cbr_tb.disturb_check_count(0, SCAN_SECTOR, "after the single-vote scan");
    start_count = cbr_tb.disturb_model.count[0][SCAN_SECTOR];
    scan_start(0, SCAN_SECTOR, BIST_CTRL_VOTES_FIVE, "scan with five votes");
    scan_wait("scan with five votes");
    cbr_tb.wait_banks_idle();
    cbr_tb.check((cbr_tb.disturb_model.count[0][SCAN_SECTOR] - start_count) % 5 == 0,
                 "model: five-vote scan reads come in fives");
    cbr_tb.disturb_check_count(0, SCAN_SECTOR, "after the five-vote scan");

    // Raw test reads with five votes, on a main sector, a spare and the
    // information block
    reg_write(TEST_CTRL_OFFSET, TEST_KEY, "test mode");
    start_count = cbr_tb.disturb_model.count[0][RAW_SECTOR];
    for (int line = 0; line < 6; line++) begin
      raw_read(0, RAW_SECTOR, 7 * line, 128 - 8 * line, $sformatf("raw read %0d", line));
    end
    raw_read(1, spare_psect(MAPPED_SPARE), 3, 128, "raw read of the spare");
    raw_read(1, PSECT_INFO_BASE, 5, 128, "raw read of the information block");
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.count[0][RAW_SECTOR] - start_count, 30,
                    "model: six raw reads with five votes");
    cbr_tb.disturb_check_count(0, RAW_SECTOR, "after raw reads");
    cbr_tb.disturb_check_count(1, spare_psect(MAPPED_SPARE), "spare after a raw read");
    cbr_tb.disturb_check_count(1, PSECT_INFO_BASE, "information block after a raw read");
    reg_write(TEST_CTRL_OFFSET, 32'd0, "test mode off");

    // Erase ending OK while other sectors of both banks keep counting
    watched = '{3, ERASED_SECTOR};
    cbr_tb.disturb_erase_start(0, ERASED_SECTOR, "erase");
    fork
      host_traffic(150, 0, ERASED_SECTOR, "traffic during the erase");
      counter_reads(0, watched, 10, "during the erase");
    join
    cbr_tb.disturb_pe_wait(0, status, "erase");
    cbr_tb.check_eq((status & PE_STATUS_STATUS_MASK) >> PE_STATUS_STATUS_LSB,
                    PE_STATUS_STATUS_OK, "erase status");
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.erases_ok[0], 1, "model saw the erase end OK");
    cbr_tb.disturb_check_count(0, ERASED_SECTOR, "erased sector");
    cbr_tb.disturb_check_range(0, 3, 4, "neighbours of the erase");
    cbr_tb.disturb_check_count(1, 7, "other bank after the erase");
    cbr_tb.disturb_host_lines(0, ERASED_SECTOR, 0, 5, "erased sector read again");
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.count[0][ERASED_SECTOR], 5,
                    "model: the erased sector restarts from 0");
    cbr_tb.disturb_check_count(0, ERASED_SECTOR, "erased sector read again");

    // Relocation copy: the source is read once per line, the spare erase
    // clears the spare and its programs count
    spare = 0;
    watched = '{RELOCATED_SECTOR, spare_psect(spare)};
    cbr_tb.disturb_repair_start(0, RELOCATED_SECTOR, REPAIR_CTRL_MODE_COPY, "relocation", 1'b0,
                                slverr);
    counter_reads(0, watched, 10, "during the relocation");
    cbr_tb.disturb_repair_wait(status, "relocation");
    cbr_tb.check_eq((status & REPAIR_STATUS_STATUS_MASK) >> REPAIR_STATUS_STATUS_LSB,
                    REPAIR_STATUS_STATUS_OK, "relocation status");
    cbr_tb.check_eq((status & REPAIR_STATUS_SPARE_MASK) >> REPAIR_STATUS_SPARE_LSB, spare,
                    "relocation spare");
    cbr_tb.ref_model.boot_load(0);
    cbr_tb.ref_model.buffer_invalidate(0);
    cbr_tb.disturb_release(0, RELOCATED_SECTOR);
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.erases_ok[0], 2, "model saw the spare erase end OK");
    cbr_tb.measure("disturb_counts_relocation_spare_reads",
                   cbr_tb.disturb_model.count[0][spare_psect(spare)]);
    cbr_tb.disturb_check_count(0, RELOCATED_SECTOR, "relocated source");
    cbr_tb.disturb_check_count(0, spare_psect(spare), "relocation spare");
    cbr_tb.disturb_host_lines(0, RELOCATED_SECTOR, 100, 4, "relocated sector");
    cbr_tb.wait_banks_idle();
    cbr_tb.disturb_check_count(0, RELOCATED_SECTOR, "source after reads of the spare");
    cbr_tb.disturb_check_count(0, spare_psect(spare), "spare after host reads");

    // Every counter of both banks, exact on quiet banks
    cbr_tb.disturb_check_range(0, 0, cbr_ref_disturb_pkg::SECTORS - 1, "final");
    cbr_tb.disturb_check_range(1, 0, cbr_ref_disturb_pkg::SECTORS - 1, "final");
    cbr_tb.disturb_check_queue("final");
    cbr_tb.measure("disturb_counts_reads_bank0", cbr_tb.disturb_model.reads_seen[0]);
    cbr_tb.measure("disturb_counts_reads_bank1", cbr_tb.disturb_model.reads_seen[1]);
    cbr_tb.finish();
  end

endmodule
