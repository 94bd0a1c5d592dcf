// =============================================================================
// disturb_thrash.sv : counter reads and head checks under sector thrash
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  localparam int BANK = 0;
  localparam int OTHER_BANK = 1;
  localparam int FIRST_SECTOR = 30;
  localparam int SECTOR_COUNT = 6;
  localparam int SCAN_SECTOR = 36;
  localparam int OTHER_SECTOR = 50;
  localparam int STREAM_BEATS = 48;
  localparam int CI_STREAMS = 120;
  localparam int REGRESS_STREAMS = 1200;
  localparam int CROSS_MARGIN = 12;
  localparam int RAISE_MARGIN = 1_000_000;
  localparam int DROP_WAIT = cbr_ref_disturb_pkg::QUEUE_DEPTH * cbr_ref_disturb_pkg::DROP_BOUND + 1;

  int              line_cursor   [SECTOR_COUNT];
  bit              thrash_running;
  int              streams_done;
  int              counter_reads;
  int              longest_answer;
  int              drop_checks;
  int              crossing_phases;
  int              scans_started;

  // Strobes of the bank while the thrash runs. A window of ten strobes
  // that reads five or more sectors at 2-cycle spacing is a thrash window.
  longint unsigned strobe_cycle  [$];
  int              strobe_sector [$];
  int              strobes;
  int              shortest_gap;
  int              thrash_windows;

  always @(negedge cbr_tb.clk) begin
    maddr_t address;
    int     seen[int];
    if (thrash_running && cbr_tb.rst_n === 1'b1 && cbr_tb.fm_rd_strobe[BANK] === 1'b1) begin
      address = maddr_t'(cbr_tb.fm_addr[BANK]);
      if (strobes > 0 && int'(cbr_tb.cycle - strobe_cycle[$]) < shortest_gap) begin
        shortest_gap = int'(cbr_tb.cycle - strobe_cycle[$]);
      end
      strobe_cycle.push_back(cbr_tb.cycle);
      strobe_sector.push_back(int'(address.psect));
      strobes++;
      if (strobe_cycle.size() > 10) begin
        void'(strobe_cycle.pop_front());
        void'(strobe_sector.pop_front());
      end
      if (strobe_cycle.size() == 10 && strobe_cycle[$] - strobe_cycle[0] == 18) begin
        foreach (strobe_sector[index]) seen[strobe_sector[index]] = 1;
        if (seen.num() >= 5) thrash_windows++;
      end
    end
  end

  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  task automatic reg_write(input logic [11:0] addr, input logic [31:0] data, input string tag);
    logic slverr;
    cbr_tb.u_apb.write(addr, data, 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " write accepted"});
  endtask

  function automatic int unsigned largest_count();
    int unsigned largest;
    largest = 0;
    for (int index = 0; index < SECTOR_COUNT; index++) begin
      if (cbr_tb.disturb_model.count[BANK][FIRST_SECTOR+index] > largest) begin
        largest = cbr_tb.disturb_model.count[BANK][FIRST_SECTOR+index];
      end
    end
    return largest;
  endfunction

  // ---------------------------------------------------------------------------
  // Host thrash
  // ---------------------------------------------------------------------------
  // Back-to-back misses of the sectors in turn, each on a fresh line, so that
  // neither line buffer ever hits. Every beat is checked against the model.
  task automatic thrash_stream(input int number);
    logic                      [31:0] addrs   [$];
    cbr_ref_pkg::host_result_t        expected[$];
    int                               sector;
    for (int beat = 0; beat < STREAM_BEATS; beat++) begin
      sector = beat % SECTOR_COUNT;
      addrs.push_back(line_addr(BANK, FIRST_SECTOR + sector, line_cursor[sector], beat % 4));
      line_cursor[sector] = (line_cursor[sector] + 1) % LINES;
    end
    foreach (addrs[index]) expected.push_back(cbr_tb.ref_model.host_read(addrs[index]));
    cbr_tb.u_ahb.read_stream(addrs);
    foreach (addrs[index]) begin
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_resp[index], expected[index].resp, $sformatf(
                      "stream %0d beat %0d resp", number, index));
      cbr_tb.check_eq(cbr_tb.u_ahb.rd_data[index], expected[index].data, $sformatf(
                      "stream %0d beat %0d data @%h", number, index, addrs[index]));
      cbr_tb.check_eq(expected[index].hit, 1'b0, $sformatf(
                      "model: stream %0d beat %0d misses", number, index));
    end
  endtask

  // ---------------------------------------------------------------------------
  // Counter reads, crossings and head drops
  // ---------------------------------------------------------------------------
  // Every counter read checks the 16-cycle bound of VALID and the count
  // against the model. The threshold alternates between a value just above
  // the counts, so sectors cross and fill the queue, and one far above them,
  // so every entry reaches the head below the threshold and is dropped.
  task automatic counter_traffic();
    logic        [31:0] word;
    logic        [31:0] value;
    logic               slverr;
    int unsigned        threshold;
    int                 psect;
    int                 turn;
    bit                 crossing;
    turn     = 0;
    crossing = 1'b0;
    while (thrash_running) begin
      // A register scan of a sector of the bank, restarted whenever the
      // engine is free, fills the cycles between the host strobes.
      cbr_tb.u_apb.read(BIST_STATUS_OFFSET, value, slverr);
      if (!value[BIST_STATUS_BUSY_LSB]) begin
        cbr_tb.rf_start_scan(BANK, SCAN_SECTOR, 1'b0, "thrash scan");
        scans_started++;
      end

      if (!crossing) begin
        threshold = largest_count() + CROSS_MARGIN;
        cbr_tb.disturb_set_threshold(threshold);
        crossing = 1'b1;
        crossing_phases++;
      end else if (cbr_tb.disturb_model.queue[BANK].size() == cbr_ref_disturb_pkg::QUEUE_DEPTH
                   && cbr_tb.disturb_model.crossings_refused[BANK] > 0) begin
        threshold = largest_count() + RAISE_MARGIN;
        cbr_tb.disturb_set_threshold(threshold);
        cbr_tb.wait_cycles(DROP_WAIT);
        cbr_tb.u_apb.read(DISTURB_QUEUE_OFFSET, value, slverr);
        cbr_tb.check_eq(slverr, 1'b0, "DISTURB_QUEUE read accepted");
        cbr_tb.check_eq(value & 32'hF, 32'd0, $sformatf(
                        "full queue of bank %0d dropped within %0d cycles of the raise to %0d",
                        BANK, DROP_WAIT, threshold));
        drop_checks++;
        crossing = 1'b0;
      end

      psect = turn % (SECTOR_COUNT + 1) == SECTOR_COUNT ? OTHER_SECTOR
                                                        : FIRST_SECTOR + turn % (SECTOR_COUNT + 1);
      cbr_tb.disturb_read_count(psect == OTHER_SECTOR ? OTHER_BANK : BANK, psect, word, $sformatf(
                                "thrash counter read %0d sector %0d", counter_reads, psect),
                                turn % 2 == 0);
      if (int'(cbr_tb.disturb_valid_cycles) > longest_answer) begin
        longest_answer = int'(cbr_tb.disturb_valid_cycles);
      end
      counter_reads++;
      turn++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int   streams;

    cbr_tb.begin_test("disturb_thrash");
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int index = 0; index < SECTOR_COUNT; index++) begin
      cbr_tb.preload_sector_random(BANK, FIRST_SECTOR + index, 32'h7A00 + 32'(index));
      line_cursor[index] = 0;
    end
    cbr_tb.preload_sector_random(BANK, SCAN_SECTOR, 32'h7A36);
    cbr_tb.preload_sector_random(OTHER_BANK, OTHER_SECTOR, 32'h7A50);
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();

    // Shortest read spacing, RD_WAIT 1. RD_WAIT 0 gives the same spacing.
    cbr_tb.disturb_fast_reads();
    cbr_tb.disturb_set_auto(1'b0);

    streams         = $test$plusargs("regress") ? REGRESS_STREAMS : CI_STREAMS;
    shortest_gap    = 1 << 30;
    thrash_running  = 1'b1;
    fork
      begin
        for (int number = 0; number < streams; number++) begin
          thrash_stream(number);
          streams_done++;
        end
        thrash_running = 1'b0;
      end
      counter_traffic();
    join

    // Quiet bank: every counter and the queues exactly as the model has them
    cbr_tb.wait_banks_idle();
    cbr_tb.trim_write(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, 1'b0, "scan abort");
    cbr_tb.wait_cycles(2000);
    cbr_tb.wait_banks_idle();
    cbr_tb.disturb_check_range(BANK, FIRST_SECTOR, FIRST_SECTOR + SECTOR_COUNT - 1, "after");
    cbr_tb.disturb_check_count(BANK, SCAN_SECTOR, "after");
    cbr_tb.disturb_check_count(OTHER_BANK, OTHER_SECTOR, "after");
    cbr_tb.disturb_check_queue("after");

    cbr_tb.measure("thrash strobes", real'(strobes));
    cbr_tb.measure("shortest strobe gap", real'(shortest_gap));
    cbr_tb.measure("counter reads", real'(counter_reads));
    cbr_tb.measure("longest counter answer", real'(longest_answer));
    cbr_tb.measure("crossing phases", real'(crossing_phases));
    cbr_tb.measure("drop checks", real'(drop_checks));
    cbr_tb.measure("thrash windows", real'(thrash_windows));
    cbr_tb.measure("scans started", real'(scans_started));
    cbr_tb.check_eq(streams_done, streams, "every stream ran");
    cbr_tb.check_eq(shortest_gap, 2, "strobes at the shortest spacing of 2 cycles");
    cbr_tb.check(thrash_windows >= streams, $sformatf(
                 "%0d windows of ten strobes at 2-cycle spacing over five or more sectors",
                 thrash_windows));
    cbr_tb.check(counter_reads >= streams, $sformatf("%0d counter reads under the thrash",
                                                     counter_reads));
    cbr_tb.check(drop_checks >= 2, $sformatf("%0d full queues dropped under the thrash",
                                            drop_checks));
    cbr_tb.check(cbr_tb.disturb_model.crossings_refused[BANK] > 0, "crossings refused by a full queue");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
