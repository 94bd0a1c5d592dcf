// =============================================================================
// disturb_reset.sv : counters and queues across system resets
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int THRESHOLD = 8;
  localparam int MAPPED_SECTOR = 90;
  localparam int MAPPED_SPARE = 4;

  int sectors[NUM_BANKS][$] = '{'{1, 2, 3, MAPPED_SECTOR}, '{17, 18}};

  function automatic logic [31:0] host_addr(input int bank, input int lsect, input int line);
    return {10'd0, 1'(bank), 8'(lsect), 9'(line), 4'd0};
  endfunction

  // Misses over every data sector, so that every one crosses the threshold
  task automatic load_counts(input int reads, input string tag);
    foreach (sectors[bank, index]) begin
      cbr_tb.disturb_host_lines(bank, sectors[bank][index], 16 * index, reads, tag);
    end
    cbr_tb.wait_banks_idle();
  endtask

  // Every counter that the test touched, and a stretch of others, read 0
  task automatic check_cleared(input string tag);
    cbr_tb.disturb_check_queue(tag);
    foreach (sectors[bank, index]) begin
      cbr_tb.disturb_check_count(bank, cbr_tb.ref_model.phys_sector(bank, sectors[bank][index]), tag);
    end
    cbr_tb.disturb_check_range(0, 0, 8, tag);
    cbr_tb.disturb_check_range(1, spare_psect(0), cbr_ref_disturb_pkg::SECTORS - 1, tag);
    cbr_tb.apb_check(DISTURB_THRESHOLD_OFFSET, cbr_regs_pkg::DISTURB_THRESHOLD_RESET,
                     {tag, " DISTURB_THRESHOLD"});
    cbr_tb.apb_check(DISTURB_CTRL_OFFSET, 32'd0, {tag, " DISTURB_CTRL"});
  endtask

  // bank_ready of bank 0 at the first strobe of a main sector after each
  // reset release
  bit bank_ready_at_strobe = 1'b1;
  bit strobe_seen;
  bit traffic_stop;

  always @(negedge cbr_tb.clk) begin
    if (cbr_tb.rst_n !== 1'b1) begin
      strobe_seen = 1'b0;
    end else if (!strobe_seen && cbr_tb.fm_rd_strobe[0] === 1'b1
                 && cbr_tb.fm_addr[0][MADDR_W-1-:PSECT_W] < PSECT_INFO_BASE) begin
      strobe_seen = 1'b1;
      if (cbr_tb.bank_ready[0] !== 1'b1) bank_ready_at_strobe = 1'b0;
    end
  end

  // Random host misses without checks until traffic_stop, which the reset
  // may cut
  task automatic blind_traffic();
    logic [31:0] data;
    logic        resp;
    int          cycles;
    int          bank;
    while (!traffic_stop) begin
      bank = $urandom_range(NUM_BANKS - 1);
      cbr_tb.u_ahb.read(host_addr(bank, sectors[bank][$urandom_range(sectors[bank].size() - 1)],
                                  $urandom_range(LINES - 1)), 3'd2, data, resp, cycles);
    end
  endtask

  // Counter reads of the first sector of bank 0 while the traffic runs.
  // The read that the reset cuts is not checked.
  task automatic counter_reads_until_stop();
    logic [31:0] word;
    while (!traffic_stop) begin
      cbr_tb.disturb_read_count(0, sectors[0][0], word, "during traffic");
    end
  endtask

  initial begin
    logic [ 9:0] entries[SPARES];
    logic [31:0] word;
    logic [31:0] data;
    logic        resp;
    logic        slverr;
    int          cycles;
    int          first_psect;

    cbr_tb.begin_test("disturb_reset");
    cbr_tb.u_flash.set_noise(0.0);
    foreach (sectors[bank, index]) begin
      cbr_tb.preload_sector_random(bank, sectors[bank][index], 32'hA0 + 32'(8 * bank + index));
    end
    foreach (entries[index]) entries[index] = '0;
    entries[MAPPED_SPARE] = {2'd1, 8'(MAPPED_SECTOR)};
    cbr_tb.preload_record(0, 0, 1, entries);
    cbr_tb.preload_sector_random(0, spare_psect(MAPPED_SPARE), 32'hA4A4);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.disturb_fast_reads();

    // Counts and queues on both banks, a spare among them
    cbr_tb.disturb_set_threshold(THRESHOLD);
    cbr_tb.disturb_set_auto(1'b0);
    load_counts(THRESHOLD + 3, "before the first reset");
    cbr_tb.check_eq(cbr_tb.disturb_model.queue[0].size(), 4, "model queue of bank 0 full");
    cbr_tb.check_eq(cbr_tb.disturb_model.queue[1].size(), 2, "model queue of bank 1");
    cbr_tb.disturb_check_queue("before the first reset");
    cbr_tb.disturb_check_count(0, spare_psect(MAPPED_SPARE), "spare before the first reset");
    cbr_tb.disturb_check_count(0, 1, "queued sector before the first reset");

    // A quiet reset clears every count, the queues and the settings
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.disturb_fast_reads();
    check_cleared("after a quiet reset");

    // Reset in the middle of traffic, with counter reads running beside it
    cbr_tb.disturb_set_threshold(THRESHOLD);
    load_counts(THRESHOLD, "before the traffic reset");
    traffic_stop = 1'b0;
    fork
      blind_traffic();
      counter_reads_until_stop();
      begin
        cbr_tb.wait_cycles(300 + $urandom_range(200));
        traffic_stop = 1'b1;
        cbr_tb.reset_dut();
      end
    join
    cbr_tb.wait_bank_ready();
    cbr_tb.disturb_fast_reads();
    check_cleared("after a reset in traffic");

    // Counts restart from 0 after a reset
    cbr_tb.disturb_set_threshold(THRESHOLD);
    load_counts(3, "after the traffic reset");
    foreach (sectors[bank, index]) begin
      cbr_tb.check_eq(cbr_tb.disturb_model.count[bank][cbr_tb.ref_model.phys_sector(bank,
                      sectors[bank][index])], 3, "model count restarts");
      cbr_tb.disturb_check_count(bank, cbr_tb.ref_model.phys_sector(bank, sectors[bank][index]),
                                 "after the traffic reset");
    end

    // A counter read and a host read in the first cycle after the reset:
    // the counter reads 0 before the boot ends, and the host read, held
    // until bank_ready, counts from 0 after the clear
    load_counts(THRESHOLD, "before the last reset");
    first_psect = sectors[0][0];
    cbr_tb.check(cbr_tb.disturb_model.count[0][first_psect] > 0, "model count before the reset");
    cbr_tb.reset_dut();
    fork
      cbr_tb.disturb_read_count(0, first_psect, word, "first cycle after the reset", 1'b0);
      cbr_tb.u_ahb.read(host_addr(0, first_psect, 5), 3'd2, data, resp, cycles);
    join
    cbr_tb.check_eq(word, 32'd0, "counter read in the first cycle after the reset");
    cbr_tb.check_eq(resp, 1'b0, "host read in the first cycle after the reset");
    cbr_tb.check_eq(data, cbr_tb.ref_model.host_word(host_addr(0, first_psect, 5)),
                    "host read data");
    cbr_tb.check_eq(bank_ready_at_strobe, 1'b1, "the strobe came with bank_ready high");
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.check_eq(cbr_tb.disturb_model.count[0][first_psect], 1, "model: one read after the reset");
    cbr_tb.disturb_check_count(0, first_psect, "held host read after the reset");
    cbr_tb.disturb_check_queue("after the last reset");

    cbr_tb.finish();
  end

endmodule
