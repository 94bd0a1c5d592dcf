// =============================================================================
// cbr_disturb_tb.sv : read-disturb counter testbench with its own model
// =============================================================================

module cbr_disturb_tb;
  import cbr_pkg::*;

  // ---------------------------------------------------------------------------
  // Bench settings
  // ---------------------------------------------------------------------------
  localparam realtime CLK_HALF = 1.1765ns;
  localparam int RANDOM_CYCLES = 200_000;
  localparam int COUNTED = DISTURB_SECTORS;
  localparam int IDS = 512;
  localparam int READ_LIMIT = 14;
  localparam int HEAD_LIMIT = 16;
  localparam longint COUNT_MAX = (longint'(1) << DISTURB_COUNT_W) - 1;

  // Pin events reach the queue of the unit this many cycles later, so the
  // model runs this far behind the pins. The model pops a taken head at once,
  // and the unit shows it for one more cycle (see model_step).
  localparam int LAG = 3;

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #(CLK_HALF) clk = ~clk;

  int errors = 0;
  int checks = 0;

  initial begin
    #(2.353ns * 2_000_000);
    $display("FAIL cbr_disturb_tb watchdog");
    $finish;
  end

  // ---------------------------------------------------------------------------
  // Unit under test
  // ---------------------------------------------------------------------------
  cbr_macro_if macro ();
  cbr_disturb_if counters ();

  logic               erase_ok;
  logic [PSECT_W-1:0] erase_psect;

  cbr_disturb #(
      .BANK_ID(0)
  ) u_dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .macro      (macro),
      .erase_ok   (erase_ok),
      .erase_psect(erase_psect),
      .counters   (counters)
  );

  assign macro.rdata       = '0;
  assign macro.settle_done = 1'b0;
  assign macro.hv_ready    = 1'b0;
  assign macro.ref_code    = '0;
  assign macro.hv_req      = 1'b0;
  assign macro.hv_mode     = 1'b0;
  assign macro.prog_en     = 1'b0;
  assign macro.prog_mask   = '0;
  assign macro.erase_en    = 1'b0;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  typedef struct {
    bit strobe;
    int strobe_psect;
    bit erase;
    int erase_psect;
    bit clear;
    int clear_psect;
    bit release_;
    int release_psect;
  } events_t;

  longint  count[COUNTED];
  int      queue[$];
  events_t delay[$];

  // queue after the last step, and the variant with the head dropped
  int      expect_plain[$];
  int      expect_drop[$];
  bit      drop_legal;

  function automatic bit counted(int psect);
    return psect < COUNTED;
  endfunction

  function automatic longint count_of(int psect);
    return counted(psect) ? count[psect] : 0;
  endfunction

  function automatic bit in_queue(int psect, ref int entries[$]);
    foreach (entries[i]) if (entries[i] == psect) return 1'b1;
    return 1'b0;
  endfunction

  function automatic void remove_psect(ref int entries[$], input int psect);
    for (int i = entries.size() - 1; i >= 0; i--) if (entries[i] == psect) entries.delete(i);
  endfunction

  function automatic void model_reset();
    foreach (count[i]) count[i] = 0;
    queue.delete();
    delay.delete();
    expect_plain.delete();
    expect_drop.delete();
    drop_legal = 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Read expectations
  // ---------------------------------------------------------------------------
  bit     read_open;
  int     read_psect_open;
  int     read_cycle;
  longint read_counts[$];
  bit     read_members[$];
  int     cycle = 0;

  function automatic void note_read(input bit after_strobe);
    if (!read_open) return;
    if (cycle >= read_cycle + LAG) read_counts.push_back(count_of(read_psect_open));
    if (after_strobe && cycle >= read_cycle + LAG - 1) begin
      read_members.push_back(in_queue(read_psect_open, expect_plain));
      if (drop_legal) read_members.push_back(in_queue(read_psect_open, expect_drop));
    end
  endfunction

  // ---------------------------------------------------------------------------
  // Model step, one queue-stage cycle
  // ---------------------------------------------------------------------------
  function automatic void model_step(input events_t ev, input bit take, input longint threshold);
    int  head;
    bit  had_head;
    bit  head_left;
    bit  push;
    bit  took;
    bit  pushed;
    int  entries[$];

    had_head = queue.size() > 0;
    head     = had_head ? queue[0] : -1;

    // clears and removals come before the read of the same cycle
    if (ev.erase && counted(ev.erase_psect)) count[ev.erase_psect] = 0;
    if (ev.clear && counted(ev.clear_psect)) count[ev.clear_psect] = 0;
    if (ev.erase) remove_psect(queue, ev.erase_psect);
    if (ev.clear) remove_psect(queue, ev.clear_psect);
    if (ev.release_) remove_psect(queue, ev.release_psect);
    took = take && had_head && queue.size() > 0 && queue[0] == head;
    if (took) queue.delete(0);
    note_read(1'b0);

    if (ev.strobe && counted(ev.strobe_psect) && count[ev.strobe_psect] < COUNT_MAX) begin
      count[ev.strobe_psect]++;
    end

    // a head below the threshold may be dropped by the unit
    head_left  = !had_head || !in_queue(head, queue);
    drop_legal = had_head && !head_left && count_of(head) < threshold;
    entries    = queue;
    if (drop_legal) remove_psect(entries, head);

    push = ev.strobe && counted(ev.strobe_psect) && threshold != 0
         && count[ev.strobe_psect] >= threshold;
    pushed = push && !in_queue(ev.strobe_psect, queue) && queue.size() < REFRESH_QUEUE;
    if (pushed) queue.push_back(ev.strobe_psect);
    if (push && !in_queue(ev.strobe_psect, entries) && entries.size() < REFRESH_QUEUE) begin
      entries.push_back(ev.strobe_psect);
    end
    expect_plain = queue;
    expect_drop  = entries;

    // The unit still shows a taken head in the next cycle. A push that only
    // the pop made room for (the head itself, or any sector into a full
    // queue) shows one cycle later too. The model state stays as above.
    if (took) begin
      if (pushed && (ev.strobe_psect == head || queue.size() == REFRESH_QUEUE)) begin
        void'(expect_plain.pop_back());
      end
      expect_plain.push_front(head);
      drop_legal = 1'b0;
    end
    note_read(1'b1);
  endfunction

  // ---------------------------------------------------------------------------
  // Stimulus state
  // ---------------------------------------------------------------------------
  int mode;
  int mode_left;
  bit directed;
  int hot[5];
  int thrash[8];
  int thrash_size;
  int since_strobe;
  int burst_left;
  int burst_psect;
  int alternate;
  bit quiet;
  bit hold_takes;
  int reset_left;

  function automatic int random_psect();
    unique case ($urandom_range(0, 9))
      0: return 256 + $urandom_range(0, 7);
      1: return $urandom_range(264, 511);
      default: return $urandom_range(0, 255);
    endcase
  endfunction

  function automatic int event_psect();
    unique case ($urandom_range(0, 3))
      0: return random_psect();
      1: return queue.size() > 0 ? queue[$urandom_range(0, queue.size() - 1)] : hot[0];
      default: return hot[$urandom_range(0, 4)];
    endcase
  endfunction

  function automatic void new_mode();
    mode      = $urandom_range(0, 8);
    mode_left = $urandom_range(50, 400);
    foreach (hot[i]) hot[i] = random_psect();
    if (mode == 4) foreach (hot[i]) hot[i] = 256 + $urandom_range(0, 7);

    // Thrash: five to eight main sectors, the first two sharing a RAM row.
    thrash_size = $urandom_range(5, 8);
    thrash[0]   = 2 * $urandom_range(0, 127);
    thrash[1]   = thrash[0] + 1;
    for (int i = 2; i < 8; i++) begin
      do thrash[i] = $urandom_range(0, 255); while (thrash[i] inside {thrash[0], thrash[1]});
    end
    hold_takes = $urandom_range(0, 3) == 0;
  endfunction

  // next strobe sector of the mode, or -1 for none this cycle
  function automatic int next_strobe();
    if (quiet || since_strobe < 1) return -1;
    if (burst_left > 0) begin
      burst_left--;
      return burst_psect;
    end
    unique case (mode)
      0: return $urandom_range(0, 3) != 0 ? hot[$urandom_range(0, 2)] : -1;
      1: begin
        burst_psect = hot[$urandom_range(0, 4)];
        burst_left  = $urandom_range(0, 1) ? 2 : 4;
        return burst_psect;
      end
      2: begin
        alternate = (alternate + 1) % 2;
        return hot[alternate];
      end
      3: return $urandom_range(0, 2) == 0 ? random_psect() : hot[$urandom_range(0, 1)];
      4: return hot[$urandom_range(0, 4)];
      5: return $urandom_range(0, 7) == 0 ? random_psect() : -1;
      6: return $urandom_range(0, 4) != 0 ? hot[$urandom_range(0, 4)] : -1;
      // five sectors in turn every second cycle, each missing four cache ways
      7: begin
        alternate = (alternate + 1) % 5;
        return hot[alternate];
      end
      // main sectors in turn at the shortest spacing, with counter reads
      8: begin
        alternate = (alternate + 1) % thrash_size;
        return thrash[alternate];
      end
      default: return -1;
    endcase
  endfunction

  // ---------------------------------------------------------------------------
  // Checks of the queue, head flag and reads
  // ---------------------------------------------------------------------------
  int      head_same;
  int      thrash_reads = 0;
  int      thrash_checks = 0;
  int      last_head;
  longint  last_threshold;
  bit      last_head_valid;
  bit      last_take;

  task automatic error(input string text);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, text);
  endtask

  function automatic string queue_text(ref int entries[$]);
    string text;
    text = "{";
    foreach (entries[i]) text = {text, $sformatf(" %0d", entries[i])};
    return {text, " }"};
  endfunction

  task automatic check_queue();
    int shown[$];
    for (int i = 0; i < REFRESH_QUEUE; i++) begin
      if (counters.queue_valid[i]) shown.push_back(int'(counters.queue_psect[i]));
    end
    for (int i = 1; i < REFRESH_QUEUE; i++) begin
      if (counters.queue_valid[i] && !counters.queue_valid[i-1]) error("queue valid bits not contiguous");
    end
    checks++;
    if (shown == expect_plain) return;
    if (drop_legal && shown == expect_drop) begin
      queue = expect_drop;
      return;
    end
    error($sformatf("queue %s, expected %s%s", queue_text(shown), queue_text(expect_plain),
                    drop_legal ? {" or ", queue_text(expect_drop)} : ""));
    queue = shown;
  endtask

  task automatic check_head();
    longint threshold;
    threshold = longint'(counters.threshold);
    if (counters.head_ok) begin
      checks++;
      if (!counters.queue_valid[0]) error("head_ok without a head");
      else if (count_of(int'(counters.queue_psect[0])) < threshold)
        error($sformatf("head_ok with head %0d at count %0d below %0d",
                        counters.queue_psect[0], count_of(int'(counters.queue_psect[0])), threshold));
      if (threshold != last_threshold) error("head_ok in the cycle of a threshold change");
    end

    // head checks that end while sectors are thrashed
    if (mode == 8 && !directed && last_head_valid && head_same > 0
        && (counters.head_ok || !counters.queue_valid[0]
            || int'(counters.queue_psect[0]) != last_head)) begin
      thrash_checks++;
    end

    // cycles of one head without head_ok, a take starting a new entry
    if (counters.queue_valid[0] && last_head_valid && int'(counters.queue_psect[0]) == last_head
        && threshold == last_threshold && !counters.head_ok && !last_take) begin
      head_same++;
    end else begin
      head_same = 0;
    end
    last_head_valid = counters.queue_valid[0];
    last_head       = int'(counters.queue_psect[0]);
    last_threshold  = threshold;
    last_take       = counters.take;

    if (head_same > HEAD_LIMIT) begin
      if (count_of(last_head) < threshold) begin
        error($sformatf("head %0d below threshold kept", last_head));
      end else begin
        error($sformatf("head %0d not checked within %0d cycles", last_head, HEAD_LIMIT));
      end
      head_same = 0;
    end
  endtask

  function automatic bit count_seen(input longint value);
    foreach (read_counts[i]) if (read_counts[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  function automatic bit member_seen(input bit value);
    foreach (read_members[i]) if (read_members[i] == value) return 1'b1;
    return 1'b0;
  endfunction

  task automatic check_read();
    if (counters.read_valid) begin
      checks++;
      if (!read_open) begin
        error("counter read answer without a request");
      end else begin
        if (mode == 8 && !directed) thrash_reads++;
        if (!count_seen(longint'(counters.read_word.count)))
          error($sformatf("counter %0d read %0d, not a count of the window", read_psect_open,
                          counters.read_word.count));
        if (!member_seen(counters.read_word.pending))
          error($sformatf("counter %0d pending %0b, not the queue membership", read_psect_open,
                          counters.read_word.pending));
        read_open = 1'b0;
      end
    end
    if (read_open && cycle - read_cycle > READ_LIMIT) begin
      error($sformatf("counter %0d read not answered in %0d cycles", read_psect_open, READ_LIMIT));
      read_open = 1'b0;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Clocked bench: sample, step the model, then drive the next cycle
  // ---------------------------------------------------------------------------
  // Directed reads put their requests here, the random traffic otherwise.
  int      directed_psect;
  bit      directed_req;

  // The issuer takes only a checked head, in the cycle it is offered.
  logic    take_want;

  assign counters.take = take_want && counters.head_ok && counters.queue_valid[0];

  always @(posedge clk) begin
    events_t ev;
    events_t out;
    int      psect;
    cycle++;

    if (!rst_n) begin
      model_reset();
      read_open = 1'b0;
      head_same = 0;
    end else begin
      check_queue();
      check_head();

      ev.strobe        = macro.rd_strobe;
      ev.strobe_psect  = int'(macro.addr.psect);
      ev.erase         = erase_ok;
      ev.erase_psect   = int'(erase_psect);
      ev.clear         = counters.clear_valid;
      ev.clear_psect   = int'(counters.clear_psect);
      ev.release_      = counters.release_valid;
      ev.release_psect = int'(counters.release_psect);
      delay.push_back(ev);
      if (delay.size() > LAG) begin
        out = delay.pop_front();
      end else begin
        out = '{default: 0};
      end
      model_step(out, counters.take, longint'(counters.threshold));

      check_read();
      if (counters.read_req) begin
        read_open       = 1'b1;
        read_psect_open = int'(counters.read_psect);
        read_cycle      = cycle;
        read_counts.delete();
        read_members.delete();
      end
    end

    // next cycle
    since_strobe <= since_strobe + 1;
    macro.rd_strobe <= 1'b0;
    erase_ok <= 1'b0;
    counters.clear_valid <= 1'b0;
    counters.release_valid <= 1'b0;
    take_want <= 1'b0;
    counters.read_req <= 1'b0;

    if (reset_left > 0) begin
      reset_left <= reset_left - 1;
      rst_n <= 1'b0;
    end else begin
      rst_n <= 1'b1;
    end

    if (!directed) begin
      if (mode_left == 0) new_mode();
      else mode_left--;

      psect = next_strobe();
      if (psect >= 0 && !macro.rd_strobe) begin
        macro.rd_strobe <= 1'b1;
        macro.addr.psect <= PSECT_W'(psect);
        macro.addr.line <= LINE_W'($urandom());
        since_strobe <= 0;
      end

      if (!quiet) begin
        if ($urandom_range(0, 99) < 3) begin
          erase_ok <= 1'b1;
          erase_psect <= PSECT_W'(event_psect());
        end
        if ($urandom_range(0, 99) < 3) begin
          counters.clear_valid <= 1'b1;
          counters.clear_psect <= PSECT_W'(event_psect());
        end
        if ($urandom_range(0, 99) < 4) begin
          counters.release_valid <= 1'b1;
          counters.release_psect <= PSECT_W'(event_psect());
        end
        if (mode == 8 && $urandom_range(0, 99) < 12) begin
          counters.read_req <= 1'b1;
          counters.read_psect <= PSECT_W'(thrash[$urandom_range(0, 7)]);
        end else if ($urandom_range(0, 99) < 5) begin
          counters.read_req <= 1'b1;
          counters.read_psect <= PSECT_W'($urandom_range(0, 1) ? event_psect() : random_psect());
        end
        if ($urandom_range(0, 999) < 3) begin
          counters.threshold <= $urandom_range(0, 9) == 0 ? '0 : DISTURB_COUNT_W'($urandom_range(1, 12));
        end
      end
      if (!hold_takes && $urandom_range(0, 2) == 0) begin
        take_want <= 1'b1;
      end
    end else if (directed_req) begin
      counters.read_req <= 1'b1;
      counters.read_psect <= PSECT_W'(directed_psect);
    end
  end

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  task automatic directed_read(input int psect, input longint expected);
    bit answered;
    answered       = 1'b0;
    directed_psect <= psect;
    directed_req   <= 1'b1;
    @(posedge clk);
    directed_req <= 1'b0;
    for (int wait_cycles = 0; wait_cycles < READ_LIMIT + 2 && !answered; wait_cycles++) begin
      @(posedge clk);
      if (counters.read_valid) begin
        answered = 1'b1;
        checks++;
        if (longint'(counters.read_word.count) != expected || counters.read_word.pending != in_queue(psect, queue))
          error($sformatf("directed read of %0d gave %0d pending %0b, expected %0d", psect,
                          counters.read_word.count, counters.read_word.pending, expected));
      end
    end
    if (!answered) error($sformatf("directed read of %0d not answered", psect));
  endtask

  initial begin
    int seed;
    if ($value$plusargs("SEED=%d", seed)) void'($urandom(seed));
    rst_n                  = 1'b0;
    directed               = 1'b1;
    directed_req           = 1'b0;
    quiet                  = 1'b0;
    reset_left             = 4;
    since_strobe           = 0;
    burst_left             = 0;
    alternate              = 0;
    mode_left              = 0;
    last_threshold         = 0;
    last_head_valid        = 1'b0;
    macro.rd_strobe        = 1'b0;
    macro.addr             = '0;
    erase_ok               = 1'b0;
    erase_psect            = '0;
    counters.threshold     = DISTURB_THRESHOLD_RESET;
    counters.read_req      = 1'b0;
    counters.read_psect    = '0;
    take_want              = 1'b0;
    counters.release_valid = 1'b0;
    counters.release_psect = '0;
    counters.clear_valid   = 1'b0;
    counters.clear_psect   = '0;
    new_mode();
    wait (rst_n);
    @(posedge clk);

    // every counter reads 0 after reset, before and after the sweep
    for (int psect = 0; psect < IDS; psect++) directed_read(psect, 0);
    if (!counters.cleared) error("cleared low after the reset sweep");
    checks++;

    // random traffic with resets in the middle of it
    directed <= 1'b0;
    for (int step = 0; step < RANDOM_CYCLES; step++) begin
      @(posedge clk);
      if ($urandom_range(0, 2999) == 0) reset_left <= $urandom_range(1, 3);
    end

    // quiet, then every counter exactly
    quiet <= 1'b1;
    repeat (20) @(posedge clk);
    directed <= 1'b1;
    repeat (4) @(posedge clk);
    for (int psect = 0; psect < IDS; psect++) directed_read(psect, count_of(psect));

    // the thrash pattern must have met both bounds
    $display("NOTE %0d counter reads and %0d head checks ended under thrash", thrash_reads,
             thrash_checks);
    if (thrash_reads == 0) error("no counter read answered under thrash");
    if (thrash_checks == 0) error("no head check ended under thrash");
    if (errors == 0) $display("PASS cbr_disturb_tb, %0d checks", checks);
    else $display("FAIL cbr_disturb_tb, %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
