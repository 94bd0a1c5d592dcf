// =============================================================================
// disturb_thrash_reads.sv : counter read and head drop bounds under host thrash
// =============================================================================

module cbr_test;
  import cbr_pkg::*;
  import cbr_regs_pkg::*;

  // ---------------------------------------------------------------------------
  // Sectors and lengths
  // ---------------------------------------------------------------------------
  localparam int ROTATION        = 7;
  localparam int FIRST_SECTOR    = 80;
  localparam int ROW_MATE        = FIRST_SECTOR + ROTATION;
  localparam int COLD_SECTOR     = 150;
  localparam int SPARE_SECTOR    = 256;
  localparam int UNCOUNTED       = 300;
  localparam int STREAM_BEATS    = 64;
  localparam int CI_STREAMS      = 1200;
  localparam int REGRESS_STREAMS = 12000;
  localparam int KIND_STREAMS    = 4;
  localparam int COLD_READS      = 40;
  localparam int GOLDEN_LIMIT    = 384;
  localparam int HOLD_READS      = 24;
  localparam int CROSS_MARGIN    = 16;
  localparam int RAISE_MARGIN    = 1_000_000;
  localparam int VALID_BOUND     = cbr_ref_disturb_pkg::VALID_BOUND;
  localparam int DROP_BOUND      = cbr_ref_disturb_pkg::DROP_BOUND;
  localparam int QUEUE_DEPTH     = cbr_ref_disturb_pkg::QUEUE_DEPTH;
  localparam int PHASES          = 4;
  localparam int ABORT_WAIT      = 20_000;

  localparam int FILLER_SECTOR[NUM_BANKS] = '{120, 121};

  typedef enum int {
    ONE_BANK0,
    ONE_BANK1,
    BOTH_BANKS
  } stream_kind_e;

  bit              running;
  int              line_cursor         [NUM_BANKS][ROTATION];
  int              next_rotation       [NUM_BANKS];
  int              streams_done;

  // Results
  int              apb_reads;
  int              jtag_reads;
  int              reads_in_thrash;
  int              longest_apb;
  int              longest_jtag_low;
  int              longest_jtag_high;
  int              phase_hits          [PHASES];
  int              drop_rounds;
  int              reads_in_drops;
  int              longest_drop;
  int              hold_reads_done;
  int              scans_started;
  int              scans_aborted;
  int              longest_stop;
  int              off_nominal_strobes;

  // ---------------------------------------------------------------------------
  // Strobe monitor
  // ---------------------------------------------------------------------------
  // A thrash window is ten strobes of a bank at 2-cycle spacing over five or
  // more main sectors.
  longint unsigned strobe_cycle        [NUM_BANKS][$];
  int              strobe_sector       [NUM_BANKS][$];
  longint unsigned last_rotation       [NUM_BANKS];
  longint unsigned last_window         [NUM_BANKS];
  int              strobes             [NUM_BANKS];
  int              shortest_gap        [NUM_BANKS];
  int              thrash_windows      [NUM_BANKS];
  int              filler_strobes      [NUM_BANKS];
  int              shortest_host       [NUM_BANKS];

  always @(negedge cbr_tb.clk) begin
    maddr_t address;
    int     psect;
    int     seen[int];
    if (running && cbr_tb.rst_n === 1'b1) begin
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        if (cbr_tb.fm_rd_strobe[bank] === 1'b1) begin
          address = maddr_t'(cbr_tb.fm_addr[bank]);
          psect   = int'(address.psect);
          if (strobe_cycle[bank].size() > 0
              && int'(cbr_tb.cycle - strobe_cycle[bank][$]) < shortest_gap[bank]) begin
            shortest_gap[bank] = int'(cbr_tb.cycle - strobe_cycle[bank][$]);
          end
          strobe_cycle[bank].push_back(cbr_tb.cycle);
          strobe_sector[bank].push_back(psect);
          strobes[bank]++;
          if (psect >= FIRST_SECTOR && psect < FIRST_SECTOR + ROTATION) begin
            if (last_rotation[bank] != 0
                && int'(cbr_tb.cycle - last_rotation[bank]) < shortest_host[bank]) begin
              shortest_host[bank] = int'(cbr_tb.cycle - last_rotation[bank]);
            end
            last_rotation[bank] = cbr_tb.cycle;
          end
          if (psect == FILLER_SECTOR[bank]) filler_strobes[bank]++;
          if (int'(cbr_tb.fm_ref_code[bank]) != cbr_tb.ref_model.nominal_code(bank)) begin
            off_nominal_strobes++;
          end
          if (strobe_cycle[bank].size() > 10) begin
            void'(strobe_cycle[bank].pop_front());
            void'(strobe_sector[bank].pop_front());
          end
          if (strobe_cycle[bank].size() == 10
              && strobe_cycle[bank][$] - strobe_cycle[bank][0] == 18) begin
            seen.delete();
            for (int index = 0; index < strobe_sector[bank].size(); index++) begin
              if (strobe_sector[bank][index] < int'(PSECT_SPARE_BASE))
                seen[strobe_sector[bank][index]] = 1;
            end
            if (seen.num() >= 5) begin
              thrash_windows[bank]++;
              last_window[bank] = cbr_tb.cycle;
            end
          end
        end
      end
    end
  end

  // Count words of one sector with the cycle of each, for the bridge reads
  bit                     history_on;
  int                     history_bank;
  int                     history_sect;
  longint unsigned        history_cycle[$];
  logic            [31:0] history_word [$];

  always @(negedge cbr_tb.clk) begin
    if (history_on) begin
      history_cycle.push_back(cbr_tb.cycle);
      history_word.push_back(cbr_tb.disturb_model.count_word(history_bank, history_sect));
    end
  end

  // ---------------------------------------------------------------------------
  // Helpers
  // ---------------------------------------------------------------------------
  function automatic logic [31:0] line_addr(input int bank, input int sector, input int line,
                                            input int word);
    return {10'd0, 1'(bank), 8'(sector), 9'(line), 2'(word), 2'b00};
  endfunction

  function automatic int unsigned largest_count();
    int unsigned largest;
    largest = 0;
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index < ROTATION; index++) begin
        if (cbr_tb.disturb_model.count[bank][FIRST_SECTOR+index] > largest) begin
          largest = cbr_tb.disturb_model.count[bank][FIRST_SECTOR+index];
        end
      end
    end
    return largest;
  endfunction

  function automatic bit in_thrash(input int bank);
    return cbr_tb.cycle - last_window[bank] < 20;
  endfunction

  // ---------------------------------------------------------------------------
  // Host thrash
  // ---------------------------------------------------------------------------
  // Misses back to back, each on a line not read since the last pass of the
  // sector, so neither line buffer of the bank hits.
  task automatic thrash_stream(input int number, input stream_kind_e kind);
    logic                      [31:0] addrs   [$];
    cbr_ref_pkg::host_result_t        expected[$];
    int                               bank;
    int                               slot;
    for (int beat = 0; beat < STREAM_BEATS; beat++) begin
      unique case (kind)
        ONE_BANK0:  bank = 0;
        ONE_BANK1:  bank = 1;
        BOTH_BANKS: bank = beat % 2;
      endcase
      slot = next_rotation[bank];
      next_rotation[bank] = (slot + 1) % ROTATION;
      addrs.push_back(line_addr(
                      bank, FIRST_SECTOR + slot, line_cursor[bank][slot], $urandom_range(0, 3)));
      line_cursor[bank][slot] = (line_cursor[bank][slot] + 1) % LINES;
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
  // Golden-pass filler
  // ---------------------------------------------------------------------------
  // A register scan fills the cycles between host strobes at the nominal
  // code. It is aborted before its golden pass ends, because the code changes
  // of the later passes would stretch every host miss to a settle.
  int scan_bank;
  int host_bank;

  task automatic tend_scan();
    logic [31:0] value;
    cbr_tb.trim_read(BIST_STATUS_OFFSET, value, "scan status");
    if (!value[BIST_STATUS_BUSY_LSB]) begin
      scan_bank = host_bank >= 0 ? host_bank : 1 - scan_bank;
      filler_strobes[scan_bank] = 0;
      cbr_tb.rf_start_scan(scan_bank, FILLER_SECTOR[scan_bank], 1'b0, "filler scan");
      scans_started++;
    end else if (filler_strobes[scan_bank] >= GOLDEN_LIMIT
                 || (host_bank >= 0 && host_bank != scan_bank)) begin
      cbr_tb.trim_write(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, 1'b0, "filler scan abort");
      filler_strobes[scan_bank] = 0;
      scans_aborted++;
    end
  endtask

  // The unit may compare a read strobed a few cycles before a threshold
  // write with the new value, and the model compares it with the old one.
  // The threshold is therefore lowered only while the filler, the one sector
  // above it, is not read.
  task automatic stop_scan();
    logic            [31:0] value;
    longint unsigned        start;
    start = cbr_tb.cycle;
    cbr_tb.trim_read(BIST_STATUS_OFFSET, value, "scan status");
    if (value[BIST_STATUS_BUSY_LSB]) begin
      cbr_tb.trim_write(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, 1'b0, "filler scan abort");
      scans_aborted++;
    end
    while (value[BIST_STATUS_BUSY_LSB] && cbr_tb.cycle - start < ABORT_WAIT) begin
      cbr_tb.wait_cycles(16);
      cbr_tb.trim_read(BIST_STATUS_OFFSET, value, "scan status");
    end
    cbr_tb.check(!value[BIST_STATUS_BUSY_LSB], $sformatf(
                 "filler scan ended within %0d cycles of its abort", ABORT_WAIT));
    if (cbr_tb.cycle - start > longest_stop) longest_stop = int'(cbr_tb.cycle - start);
    cbr_tb.wait_cycles(8);
  endtask

  // ---------------------------------------------------------------------------
  // Counter reads
  // ---------------------------------------------------------------------------
  int          target_turn;
  logic [31:0] selected;

  task automatic next_target(output int bank, output int psect);
    int choice;
    choice = target_turn % 12;
    target_turn++;
    bank = 0;
    unique case (choice)
      0, 2, 4: psect = FIRST_SECTOR + $urandom_range(0, ROTATION - 1);
      1:       psect = ROW_MATE;
      3:       psect = COLD_SECTOR;
      5:       psect = FILLER_SECTOR[0];
      6:       psect = SPARE_SECTOR;
      7:       psect = UNCOUNTED;
      8, 10: begin
        bank  = 1;
        psect = FIRST_SECTOR + $urandom_range(0, ROTATION - 1);
      end
      9: begin
        bank  = 1;
        psect = COLD_SECTOR;
      end
      default: psect = FIRST_SECTOR + $urandom_range(0, ROTATION - 1);
    endcase
  endtask

  // Over APB, started at a random phase of the host strobes. The bench task
  // checks the bound and the count.
  task automatic apb_counter_read(input int bank, input int psect, input bit any_phase = 1'b1);
    logic [31:0] word;
    int          phase;
    if (any_phase) cbr_tb.wait_cycles($urandom_range(0, PHASES - 1));
    selected = cbr_tb.disturb_sel_word(bank, psect);
    phase = int'(cbr_tb.cycle + 3 - last_rotation[bank]);
    if (in_thrash(bank)) begin
      reads_in_thrash++;
      if (phase < 2 * PHASES + 3) phase_hits[phase%PHASES]++;
    end
    cbr_tb.disturb_read_count(bank, psect, word, $sformatf(
                              "APB counter read %0d bank %0d sector %0d", apb_reads, bank, psect),
                              $urandom_range(0, 1));
    if (int'(cbr_tb.disturb_valid_cycles) > longest_apb)
      longest_apb = int'(cbr_tb.disturb_valid_cycles);
    apb_reads++;
  endtask

  // Over the bridge, timed by APB reads of DISTURB_SEL every third cycle.
  // A poll that shows the new selection with VALID clear proves the write
  // has landed, so VALID clear in a poll 16 or more cycles after the first
  // such poll breaks the bound whatever the write edge was.
  task automatic jtag_counter_read(input int bank, input int psect);
    bridge_status_e         status;
    logic            [31:0] selection;
    logic            [31:0] value;
    logic            [31:0] word;
    logic                   slverr;
    longint unsigned        setup;
    longint unsigned        last_old;
    longint unsigned        first_new;
    longint unsigned        last_low;
    longint unsigned        first_high;
    bit                     done;
    bit                     seen_new;
    bit                     seen_high;
    bit                     under_thrash;
    int                     polls_after;
    string                  tag;

    tag = $sformatf("bridge counter read %0d bank %0d sector %0d", jtag_reads, bank, psect);
    selection = cbr_tb.disturb_sel_word(bank, psect);
    selected = selection;
    done = 1'b0;
    seen_new = 1'b0;
    seen_high = 1'b0;
    under_thrash = 1'b0;
    last_old = 0;
    polls_after = 0;
    cbr_tb.to_low_phase();
    history_cycle.delete();
    history_word.delete();
    history_bank = bank;
    history_sect = psect;
    history_on   = 1'b1;
    fork
      begin
        cbr_tb.u_jtag.reg_write(DISTURB_SEL_OFFSET, selection, status);
        cbr_tb.check_eq(status, BRIDGE_DONE, {tag, " DISTURB_SEL write"});
        done = 1'b1;
      end
      begin
        while (!(done && seen_high)) begin
          setup = cbr_tb.cycle + 1;
          cbr_tb.u_apb.read(DISTURB_SEL_OFFSET, value, slverr);
          cbr_tb.check_eq(slverr, 1'b0, {tag, " DISTURB_SEL poll accepted"});
          if ((value & ~DISTURB_SEL_VALID_MASK) !== selection) begin
            cbr_tb.check(!seen_new, {tag, " selection kept"});
            last_old = setup;
          end else if (!value[DISTURB_SEL_VALID_LSB]) begin
            if (!seen_new) begin
              first_new    = setup;
              under_thrash = in_thrash(bank);
            end
            seen_new = 1'b1;
            last_low = setup;
          end else if (!seen_high) begin
            // VALID can rise between two polls, so a first poll may show it set
            if (!seen_new) first_new = setup;
            seen_new   = 1'b1;
            seen_high  = 1'b1;
            first_high = setup;
          end
          if (done || seen_new) polls_after++;
          if (polls_after > 2 * VALID_BOUND) break;
        end
      end
    join
    history_on = 1'b0;
    cbr_tb.check(seen_new && seen_high, {tag, " DISTURB_SEL shows the selection with VALID"});
    if (!(seen_new && seen_high)) return;

    // The poll after the bridge write saw VALID clear at least this long
    if (first_high > first_new && last_low >= first_new) begin
      if (int'(last_low - first_new) >= VALID_BOUND) begin
        cbr_tb.errors++;
        $display("[%0t] ERROR %s: DISTURB_SEL.VALID clear in polls %0d cycles apart", $time, tag,
                 last_low - first_new);
      end
      if (int'(last_low - first_new) + 1 > longest_jtag_low)
        longest_jtag_low = int'(last_low - first_new) + 1;
    end
    if (int'(first_high - last_old) - 1 > longest_jtag_high)
      longest_jtag_high = int'(first_high - last_old) - 1;
    if (under_thrash) reads_in_thrash++;

    // The count of some cycle between the last old poll and the first VALID poll
    cbr_tb.u_apb.read(DISTURB_COUNT_OFFSET, word, slverr);
    cbr_tb.check_eq(slverr, 1'b0, {tag, " DISTURB_COUNT read accepted"});
    cbr_tb.disturb_window.delete();
    foreach (history_cycle[index]) begin
      if (history_cycle[index] + 1 >= last_old && history_cycle[index] <= first_high + 3) begin
        cbr_tb.disturb_window.push_back(history_word[index]);
      end
    end
    cbr_tb.disturb_check_window(word, tag);
    jtag_reads++;
  endtask

  // A bridge read needs a selection other than the one in DISTURB_SEL
  task automatic counter_read();
    int bank;
    int psect;
    do next_target(bank, psect); while (cbr_tb.disturb_sel_word(bank, psect) == selected);
    if (target_turn % 4 == 3) jtag_counter_read(bank, psect);
    else apb_counter_read(bank, psect);
  endtask

  // ---------------------------------------------------------------------------
  // Head drops
  // ---------------------------------------------------------------------------
  // After the raise every entry is below the threshold, so each head must
  // leave within DROP_BOUND cycles of reaching the head. DISTURB_QUEUE is
  // polled every third cycle. An entry count seen over a span of more than
  // DROP_BOUND + 1 cycles breaks the bound. The count held before the raise
  // is timed from the write edge of the raise.
  task automatic raise_and_time_drops(input bit with_read);
    logic            [31:0] value;
    logic                   slverr;
    longint unsigned        raise_setup;
    longint unsigned        setup;
    longint unsigned        first_seen  [NUM_BANKS];
    int                     at_raise    [NUM_BANKS];
    int                     shown       [NUM_BANKS];
    bit                     reported    [NUM_BANKS];
    int                     entries;
    int                     span;
    bit                     empty;

    cbr_tb.u_apb.read(DISTURB_QUEUE_OFFSET, value, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "DISTURB_QUEUE read accepted");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      at_raise[bank] = int'((value >> (4 * bank)) & 32'h7);
      shown[bank] = -1;
    end
    raise_setup = cbr_tb.cycle + 1;
    cbr_tb.disturb_set_threshold(largest_count() + RAISE_MARGIN);

    // A counter read among the head checks, of a sector that was never queued
    if (with_read) begin
      apb_counter_read(0, COLD_SECTOR, 1'b0);
      reads_in_drops++;
    end
    do begin
      setup = cbr_tb.cycle + 1;
      cbr_tb.u_apb.read(DISTURB_QUEUE_OFFSET, value, slverr);
      cbr_tb.check_eq(slverr, 1'b0, "DISTURB_QUEUE poll accepted");
      empty = 1'b1;
      for (int bank = 0; bank < NUM_BANKS; bank++) begin
        entries = int'((value >> (4 * bank)) & 32'h7);
        if (entries != 0) empty = 1'b0;
        if (entries != shown[bank]) begin
          first_seen[bank] = shown[bank] < 0 && entries == at_raise[bank] ? raise_setup + 1 : setup;
          shown[bank] = entries;
          reported[bank] = 1'b0;
        end
        if (entries != 0) begin
          span = int'(setup - first_seen[bank]) + 1;
          if (span > longest_drop) longest_drop = span;
          if (span > DROP_BOUND + 1 && !reported[bank]) begin
            reported[bank] = 1'b1;
            cbr_tb.errors++;
            $display("[%0t] ERROR bank %0d: %0d queue entries shown for %0d cycles after the raise",
                     $time, bank, entries, span);
          end
        end
      end
    end while (!empty && setup - raise_setup < longint'((QUEUE_DEPTH + 1) * DROP_BOUND) + 8);
    cbr_tb.check(empty, $sformatf("queues empty %0d cycles after the raise", setup - raise_setup));
  endtask

  // ---------------------------------------------------------------------------
  // Register traffic
  // ---------------------------------------------------------------------------
  // Crossing phase with the threshold just above the counts, a hold with the
  // queue of bank 0 full and its head checked, then the raise.
  task automatic register_traffic();
    bit crossing;
    int held;
    crossing = 1'b0;
    held     = 0;
    while (running) begin
      if (!crossing) begin
        stop_scan();
        cbr_tb.disturb_set_threshold(largest_count() + CROSS_MARGIN);
        crossing = 1'b1;
        held     = 0;
      end else if (cbr_tb.disturb_model.queue[0].size() == QUEUE_DEPTH
                   && cbr_tb.disturb_model.crossings_refused[0] > 0) begin
        held++;
        hold_reads_done++;
        if (held > HOLD_READS) begin
          raise_and_time_drops(drop_rounds % 2 == 1);
          drop_rounds++;
          crossing = 1'b0;
        end
      end

      tend_scan();
      counter_read();
    end
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int                  streams;
    int                  rd_wait;
    stream_kind_e        kind;
    logic                slverr;
    logic         [31:0] word;

    cbr_tb.begin_test("disturb_thrash_reads");
    cbr_tb.u_flash.set_noise(0.0);
    cbr_tb.u_flash.set_cells(88.0, 6.0, 168.0, 6.0, 0.0, 12.0);
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int index = 0; index <= ROTATION; index++) begin
        cbr_tb.preload_sector_random(bank, FIRST_SECTOR + index, 32'h7B00 + 32'(16 * bank + index));
      end
      cbr_tb.preload_sector_random(bank, COLD_SECTOR, 32'h7B40 + 32'(bank));
      cbr_tb.preload_sector_random(bank, FILLER_SECTOR[bank], 32'h7B50 + 32'(bank));
      next_rotation[bank] = 0;
      shortest_gap[bank]  = 1 << 30;
      shortest_host[bank] = 1 << 30;
      last_window[bank]   = 0;
      for (int index = 0; index < ROTATION; index++) line_cursor[bank][index] = 0;
    end
    cbr_tb.reset_dut();
    cbr_tb.wait_bank_ready();
    cbr_tb.wait_banks_idle();
    cbr_tb.u_jtag.trst_pulse();

    // Shortest read spacing at either RD_WAIT that gives it
    rd_wait = cbr_tb.seed % 2;
    cbr_tb.u_flash.set_access_time(1ns);
    cbr_tb.u_apb.write(CFG_RD_WAIT_OFFSET, 32'(rd_wait), 4'hF, slverr);
    cbr_tb.check_eq(slverr, 1'b0, "RD_WAIT write accepted");
    cbr_tb.ref_model.rd_wait = rd_wait;
    cbr_tb.disturb_set_auto(1'b0);

    // Counts in the row mate and the cold sectors, which the thrash leaves alone
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      for (int line = 0; line < COLD_READS; line++) begin
        cbr_tb.u_ahb.read_word(line_addr(bank, COLD_SECTOR, line, 0), word);
        cbr_tb.u_ahb.read_word(line_addr(bank, ROW_MATE, line, 0), word);
      end
    end

    streams   = cbr_tb.tb_length(CI_STREAMS, REGRESS_STREAMS);
    scan_bank = 1;
    selected  = '0;
    host_bank = 0;
    running   = 1'b1;
    fork
      begin
        for (int number = 0; number < streams; number++) begin
          kind      = stream_kind_e'((number / KIND_STREAMS) % 3);
          host_bank = kind == BOTH_BANKS ? -1 : int'(kind);
          thrash_stream(number, kind);
          streams_done++;
        end
        running = 1'b0;
      end
      register_traffic();
    join

    // Quiet banks: every counter used and the queues as the model has them
    cbr_tb.trim_write(BIST_CTRL_OFFSET, BIST_CTRL_ABORT_MASK, 1'b0, "filler scan abort");
    cbr_tb.wait_cycles(2000);
    cbr_tb.wait_banks_idle();
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.disturb_check_range(bank, FIRST_SECTOR, ROW_MATE, "after");
      cbr_tb.disturb_check_count(bank, COLD_SECTOR, "after");
      cbr_tb.disturb_check_count(bank, FILLER_SECTOR[bank], "after");
    end
    cbr_tb.disturb_check_queue("after");

    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.measure($sformatf("bank %0d strobes", bank), real'(strobes[bank]));
      cbr_tb.measure($sformatf("bank %0d shortest strobe gap", bank), real'(shortest_gap[bank]));
      cbr_tb.measure($sformatf("bank %0d shortest host strobe gap", bank),
                     real'(shortest_host[bank]));
      cbr_tb.measure($sformatf("bank %0d thrash windows", bank), real'(thrash_windows[bank]));
    end
    cbr_tb.measure("APB counter reads", real'(apb_reads));
    cbr_tb.measure("bridge counter reads", real'(jtag_reads));
    cbr_tb.measure("counter reads in thrash", real'(reads_in_thrash));
    cbr_tb.measure("longest APB answer", real'(longest_apb));
    cbr_tb.measure("longest bridge answer, polls low", real'(longest_jtag_low));
    cbr_tb.measure("longest bridge answer, poll bracket", real'(longest_jtag_high));
    for (int phase = 0; phase < PHASES; phase++) begin
      cbr_tb.measure($sformatf("APB reads at phase %0d", phase), real'(phase_hits[phase]));
    end
    cbr_tb.measure("reads with the queue full", real'(hold_reads_done));
    cbr_tb.measure("drop rounds", real'(drop_rounds));
    cbr_tb.measure("counter reads among the drops", real'(reads_in_drops));
    cbr_tb.measure("longest entry shown after the raise", real'(longest_drop));
    cbr_tb.measure("scans started", real'(scans_started));
    cbr_tb.measure("scans aborted", real'(scans_aborted));
    cbr_tb.measure("longest scan stop", real'(longest_stop));
    cbr_tb.measure("off-nominal strobes", real'(off_nominal_strobes));

    cbr_tb.check_eq(streams_done, streams, "every stream ran");
    for (int bank = 0; bank < NUM_BANKS; bank++) begin
      cbr_tb.check_eq(shortest_gap[bank], 2, $sformatf("bank %0d strobes 2 cycles apart", bank));
      cbr_tb.check(thrash_windows[bank] >= streams, $sformatf(
                   "bank %0d: %0d thrash windows", bank, thrash_windows[bank]));
    end
    cbr_tb.check(reads_in_thrash >= streams / 4, $sformatf(
                 "%0d counter reads in thrash windows", reads_in_thrash));
    cbr_tb.check(jtag_reads >= streams / 8, $sformatf("%0d bridge counter reads", jtag_reads));
    for (int phase = 0; phase < PHASES; phase++) begin
      cbr_tb.check(phase_hits[phase] > 0, $sformatf("APB counter reads at phase %0d", phase));
    end
    cbr_tb.check(drop_rounds >= 2, $sformatf("%0d drop rounds", drop_rounds));
    cbr_tb.check(reads_in_drops >= 1, $sformatf("%0d counter reads among the drops", reads_in_drops
                 ));
    cbr_tb.check(cbr_tb.disturb_model.crossings_refused[0] > 0,
                 "crossings refused by a full queue");
    cbr_tb.check_eq(cbr_tb.u_flash.protocol_errors, 0, "macro protocol errors");
    cbr_tb.finish();
  end

endmodule
