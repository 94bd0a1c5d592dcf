// =============================================================================
// cbr_disturb.sv : read-disturb counters and refresh queue of one bank
// =============================================================================

module cbr_disturb
  import cbr_pkg::*;
#(
    /* verilator lint_off UNUSEDPARAM */
    parameter int unsigned BANK_ID     = 0,
    /* verilator lint_on UNUSEDPARAM */
    parameter int unsigned MAIN_COUNT  = MAIN_SECTORS,
    parameter int unsigned SPARE_COUNT = SPARES,
    parameter int unsigned COUNT_W     = DISTURB_COUNT_W,
    parameter int unsigned CACHE_WAYS  = 4
) (
    input logic clk,
    input logic rst_n,

    // strobes and sectors of the bank's macro pins
    cbr_macro_if.mon macro,

    // erase of a sector ended OK
    input logic               erase_ok,
    input logic [PSECT_W-1:0] erase_psect,

    cbr_disturb_if.disturb counters
);

  localparam int unsigned MAIN_W = $clog2(MAIN_COUNT);
  localparam int unsigned SPARE_IDX_W = (SPARE_COUNT > 1) ? $clog2(SPARE_COUNT) : 1;
  localparam int unsigned WAY_W = (CACHE_WAYS > 1) ? $clog2(CACHE_WAYS) : 1;
  localparam int unsigned RAM_W = 32;
  localparam int unsigned QUEUE_W = REFRESH_QUEUE_W;
  localparam int unsigned QUEUE_INDEX_W = $clog2(REFRESH_QUEUE);

  typedef logic [COUNT_W-1:0] count_t;
  typedef logic [PSECT_W-1:0] psect_t;
  typedef logic [MAIN_W-1:0] main_t;
  typedef logic [SPARE_IDX_W-1:0] spare_idx_t;
  typedef logic [WAY_W-1:0] way_t;

  localparam count_t COUNT_MAX = '1;

  function automatic logic is_main(input psect_t psect);
    return psect < PSECT_W'(MAIN_COUNT);
  endfunction

  function automatic logic is_spare(input psect_t psect);
    return (psect >= PSECT_W'(PSECT_SPARE_BASE))
        && (psect < PSECT_W'(PSECT_SPARE_BASE + SPARE_COUNT));
  endfunction

  function automatic disturb_count_t widen(input count_t count);
    return DISTURB_COUNT_W'(count);
  endfunction

  // ---------------------------------------------------------------------------
  // Event tap
  // ---------------------------------------------------------------------------
  // Every event of a pin cycle is registered here, so that clears keep their
  // place ahead of the strobe of the same cycle all the way down.
  logic   tap_strobe_q;
  psect_t tap_strobe_psect_q;
  logic   tap_erase_q;
  psect_t tap_erase_psect_q;
  logic   tap_clear_q;
  psect_t tap_clear_psect_q;
  logic   tap_release_q;
  psect_t tap_release_psect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      tap_strobe_q  <= 1'b0;
      tap_erase_q   <= 1'b0;
      tap_clear_q   <= 1'b0;
      tap_release_q <= 1'b0;
    end else begin
      tap_strobe_q  <= macro.rd_strobe && (is_main(macro.addr.psect) || is_spare(macro.addr.psect));
      tap_erase_q   <= erase_ok;
      tap_clear_q   <= counters.clear_valid;
      tap_release_q <= counters.release_valid;
    end
  end

  always_ff @(posedge clk) begin
    tap_strobe_psect_q  <= macro.addr.psect;
    tap_erase_psect_q   <= erase_psect;
    tap_clear_psect_q   <= counters.clear_psect;
    tap_release_psect_q <= counters.release_psect;
  end

  // clears of the tapped cycle, by sector
  function automatic logic cleared_now(input psect_t psect);
    return (tap_erase_q && tap_erase_psect_q == psect) || (tap_clear_q && tap_clear_psect_q == psect);
  endfunction

  // ---------------------------------------------------------------------------
  // Storage
  // ---------------------------------------------------------------------------
  // A set zero flag means the RAM word of that main sector is stale and its
  // count is 0. Clears and the reset only set flags, so they never need a RAM
  // write. A write of the word drops the flag.
  logic   [   MAIN_COUNT-1:0] zero_q;

  logic   [   CACHE_WAYS-1:0] way_valid_q;
  main_t  [   CACHE_WAYS-1:0] way_sector_q;
  count_t [   CACHE_WAYS-1:0] way_count_q;
  way_t   [   CACHE_WAYS-1:0] way_age_q;

  logic                       writeback_valid_q;
  main_t                      writeback_sector_q;
  count_t                     writeback_count_q;

  count_t [  SPARE_COUNT-1:0] spare_count_q;

  logic                       look_valid_q;
  logic                       look_strobe_q;

  logic                       sweep_active_q;
  main_t                      sweep_sector_q;
  logic                       cleared_q;

  // ---------------------------------------------------------------------------
  // Refresh queue state
  // ---------------------------------------------------------------------------
  logic   [REFRESH_QUEUE-1:0] queue_valid_q;
  psect_t [REFRESH_QUEUE-1:0] queue_psect_q;

  function automatic logic queued(input psect_t psect);
    logic found;
    found = 1'b0;
    for (int entry = 0; entry < REFRESH_QUEUE; entry++) begin
      if (queue_valid_q[entry] && queue_psect_q[entry] == psect) found = 1'b1;
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Counter read requests
  // ---------------------------------------------------------------------------
  // A request waits one cycle before it may probe, so that the count it
  // returns is of the request cycle or later. The generation bit cancels an
  // older request that is still in flight.
  logic   read_delay_q;
  psect_t read_delay_psect_q;
  logic   read_pending_q;
  psect_t read_pending_psect_q;
  logic   read_gen_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_delay_q <= 1'b0;
      read_gen_q   <= 1'b0;
    end else begin
      read_delay_q <= counters.read_req;
      if (counters.read_req) read_gen_q <= !read_gen_q;
    end
  end

  always_ff @(posedge clk) begin
    if (counters.read_req) read_delay_psect_q <= counters.read_psect;
  end

  // ---------------------------------------------------------------------------
  // Probe and RAM port schedule
  // ---------------------------------------------------------------------------
  // The strobe in the tap owns the read port that cycle, and a probe (counter
  // read or head check) takes it otherwise. Strobes come at most every second
  // cycle, so a probe waits at most one cycle, and the lookup-stage strobe
  // never meets a strobe in the tap. The write-back owns the write port, and
  // the reset sweep takes what is left of it. The write address and data do
  // not wait for the zero flag of the sweep, which is on a long path.
  logic check_want;
  logic check_busy;
  logic probe_is_read;
  psect_t probe_psect;
  logic probe_main;
  logic probe_go;
  logic read_take;

  logic ram_re;
  main_t ram_raddr;
  logic ram_we;
  main_t ram_waddr;
  logic [RAM_W-1:0] ram_wdata;
  logic [RAM_W-1:0] ram_rdata;
  logic writeback_write;
  logic sweep_step;
  logic sweep_write;

  assign read_take     = read_pending_q && !read_delay_q && !counters.read_req;
  assign probe_is_read = read_take;
  assign probe_psect   = probe_is_read ? read_pending_psect_q : queue_psect_q[0];
  assign probe_main    = is_main(probe_psect);
  assign probe_go      = !tap_strobe_q && (read_take || check_want);

  // read port
  always_comb begin
    ram_re    = 1'b0;
    ram_raddr = '0;
    if (tap_strobe_q && is_main(tap_strobe_psect_q)) begin
      ram_re    = 1'b1;
      ram_raddr = tap_strobe_psect_q[MAIN_W-1:0];
    end else if (probe_go && probe_main) begin
      ram_re    = 1'b1;
      ram_raddr = probe_psect[MAIN_W-1:0];
    end
  end

  // write port
  assign writeback_write = writeback_valid_q;
  assign sweep_step      = sweep_active_q && !writeback_valid_q;
  assign sweep_write     = sweep_step && zero_q[sweep_sector_q];
  assign ram_we          = writeback_write || sweep_write;
  assign ram_waddr       = writeback_valid_q ? writeback_sector_q : sweep_sector_q;
  assign ram_wdata       = writeback_valid_q ? RAM_W'(writeback_count_q) : '0;

  cbr_ram_1r1w #(
      .WORDS(MAIN_COUNT),
      .WIDTH(RAM_W)
  ) u_counts (
      .clk  (clk),
      .rst_n(rst_n),
      .re   (ram_re),
      .raddr(ram_raddr),
      .rdata(ram_rdata),
      .we   (ram_we),
      .waddr(ram_waddr),
      .wdata(ram_wdata)
  );

  // The RAM takes a write one cycle after its request, and a word read in
  // that cycle is undefined. A read of a sector whose write was requested in
  // the cycle of the read or the one before takes the written count at
  // lookup instead.
  logic   write_last_q;
  main_t  write_last_sector_q;
  count_t write_last_count_q;
  logic   bypass_now;
  logic   bypass_q;
  count_t bypass_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_last_q <= 1'b0;
      bypass_q     <= 1'b0;
    end else begin
      write_last_q <= ram_we;
      bypass_q     <= ram_re && (bypass_now || (write_last_q && write_last_sector_q == ram_raddr));
    end
  end

  assign bypass_now = ram_we && ram_waddr == ram_raddr;

  always_ff @(posedge clk) begin
    write_last_sector_q <= ram_waddr;
    write_last_count_q  <= ram_wdata[COUNT_W-1:0];
    bypass_count_q      <= bypass_now ? ram_wdata[COUNT_W-1:0] : write_last_count_q;
  end

  // ---------------------------------------------------------------------------
  // Lookup stage
  // ---------------------------------------------------------------------------
  logic   look_read_q;
  logic   look_read_gen_q;
  psect_t look_psect_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      look_valid_q <= 1'b0;
    end else begin
      look_valid_q <= tap_strobe_q || probe_go;
    end
  end

  always_ff @(posedge clk) begin
    look_strobe_q   <= tap_strobe_q;
    look_read_q     <= !tap_strobe_q && probe_is_read;
    look_read_gen_q <= read_gen_q;
    look_psect_q    <= tap_strobe_q ? tap_strobe_psect_q : probe_psect;
  end

  logic                        look_main;
  logic                        look_spare;
  main_t                       look_sector;
  spare_idx_t                  look_spare_index;
  logic       [CACHE_WAYS-1:0] look_hit;
  way_t                        look_way;
  logic                        look_writeback_hit;
  count_t                      look_count;
  count_t                      look_next;
  logic                        look_update;
  logic                        look_alloc;
  way_t                        victim_way;
  logic                        victim_found;
  logic                        evict;

  assign look_main = is_main(look_psect_q);
  assign look_spare = is_spare(look_psect_q);
  assign look_sector = look_psect_q[MAIN_W-1:0];

  // the spare base is a multiple of 256
  assign look_spare_index = look_psect_q[SPARE_IDX_W-1:0];

  always_comb begin
    look_hit = '0;
    look_way = '0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (way_valid_q[way] && way_sector_q[way] == look_sector && look_main) begin
        look_hit[way] = 1'b1;
        look_way      = WAY_W'(way);
      end
    end
  end

  assign look_writeback_hit = writeback_valid_q && writeback_sector_q == look_sector && look_main;

  // count source, newest first
  always_comb begin
    if (look_spare) look_count = spare_count_q[look_spare_index];
    else if (!look_main) look_count = '0;
    else if (|look_hit) look_count = way_count_q[look_way];
    else if (look_writeback_hit) look_count = writeback_count_q;
    else if (zero_q[look_sector]) look_count = '0;
    else if (bypass_q) look_count = bypass_count_q;
    else look_count = ram_rdata[COUNT_W-1:0];
  end

  // Each source is incremented ahead of the source select, so the carry
  // chain runs in parallel with the sector decode instead of after it.
  function automatic count_t count_up(input count_t count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  count_t [SPARE_COUNT-1:0] spare_up;
  count_t [ CACHE_WAYS-1:0] way_up;
  count_t                   writeback_up;
  count_t                   bypass_up;
  count_t                   ram_up;

  always_comb begin
    for (int spare = 0; spare < SPARE_COUNT; spare++)
    spare_up[spare] = count_up(spare_count_q[spare]);
    for (int way = 0; way < CACHE_WAYS; way++) way_up[way] = count_up(way_count_q[way]);
  end

  assign writeback_up = count_up(writeback_count_q);
  assign bypass_up    = count_up(bypass_count_q);
  assign ram_up       = count_up(ram_rdata[COUNT_W-1:0]);

  // same order as the count source above; a zero count goes to one
  always_comb begin
    if (look_spare) look_next = spare_up[look_spare_index];
    else if (!look_main) look_next = count_t'(1);
    else if (|look_hit) look_next = way_up[look_way];
    else if (look_writeback_hit) look_next = writeback_up;
    else if (zero_q[look_sector]) look_next = count_t'(1);
    else if (bypass_q) look_next = bypass_up;
    else look_next = ram_up;
  end

  // A clear from the tap is a later event and wins over this increment. The
  // compares are written out here, because a continuous assignment is not
  // evaluated again in simulation when a signal read inside a function moves.
  logic   look_cleared;
  logic   victim_cleared;
  psect_t victim_psect;

  assign look_cleared = (tap_erase_q && tap_erase_psect_q == look_psect_q)
                      || (tap_clear_q && tap_clear_psect_q == look_psect_q);
  assign look_update = look_valid_q && look_strobe_q && !look_cleared;
  assign look_alloc = look_update && look_main && !(|look_hit);

  // victim: an invalid way first, else the least recent
  always_comb begin
    victim_way   = '0;
    victim_found = 1'b0;
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (!victim_found && !way_valid_q[way]) begin
        victim_way   = WAY_W'(way);
        victim_found = 1'b1;
      end
    end
    for (int way = 0; way < CACHE_WAYS; way++) begin
      if (!victim_found && way_age_q[way] == WAY_W'(CACHE_WAYS - 1)) begin
        victim_way   = WAY_W'(way);
        victim_found = 1'b1;
      end
    end
  end

  assign victim_psect = PSECT_W'(way_sector_q[victim_way]);
  assign victim_cleared = (tap_erase_q && tap_erase_psect_q == victim_psect)
                        || (tap_clear_q && tap_clear_psect_q == victim_psect);
  assign evict = look_alloc && way_valid_q[victim_way] && !victim_cleared;

  // ---------------------------------------------------------------------------
  // Cache, write-back and spare updates
  // ---------------------------------------------------------------------------
  way_t touch_way;
  logic touch;

  assign touch     = look_update && look_main;
  assign touch_way = (|look_hit) ? look_way : victim_way;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      way_valid_q <= '0;
      for (int way = 0; way < CACHE_WAYS; way++) way_age_q[way] <= WAY_W'(way);
    end else begin
      for (int way = 0; way < CACHE_WAYS; way++) begin
        if (touch && touch_way == WAY_W'(way)) begin
          way_valid_q[way] <= 1'b1;
        end else if (cleared_now(PSECT_W'(way_sector_q[way]))) begin
          way_valid_q[way] <= 1'b0;
        end
        if (touch) begin
          if (touch_way == WAY_W'(way)) way_age_q[way] <= '0;
          else if (way_age_q[way] < way_age_q[touch_way]) way_age_q[way] <= way_age_q[way] + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (touch) begin
      way_sector_q[touch_way] <= look_sector;
      way_count_q[touch_way]  <= look_next;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      writeback_valid_q <= 1'b0;
    end else if (evict) begin
      writeback_valid_q <= 1'b1;
    end else if (writeback_write || cleared_now(PSECT_W'(writeback_sector_q))) begin
      writeback_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (evict) begin
      writeback_sector_q <= way_sector_q[victim_way];
      writeback_count_q  <= way_count_q[victim_way];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      spare_count_q <= '0;
    end else begin
      for (int spare = 0; spare < SPARE_COUNT; spare++) begin
        if (cleared_now(PSECT_W'(PSECT_SPARE_BASE + spare))) begin
          spare_count_q[spare] <= '0;
        end else if (look_update && look_spare && look_spare_index == SPARE_IDX_W'(spare)) begin
          spare_count_q[spare] <= spare_up[spare];
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Zero flags and reset sweep
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      zero_q <= '1;
    end else begin
      for (int sector = 0; sector < MAIN_COUNT; sector++) begin
        if (cleared_now(PSECT_W'(sector))) begin
          zero_q[sector] <= 1'b1;
        end else if ((writeback_write && writeback_sector_q == MAIN_W'(sector))
                     || (sweep_write && sweep_sector_q == MAIN_W'(sector))) begin
          zero_q[sector] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sweep_active_q <= 1'b1;
      sweep_sector_q <= '0;
      cleared_q      <= 1'b0;
    end else if (sweep_step) begin
      sweep_sector_q <= sweep_sector_q + 1'b1;
      if (sweep_sector_q == MAIN_W'(MAIN_COUNT - 1)) begin
        sweep_active_q <= 1'b0;
        cleared_q      <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Counter read answer
  // ---------------------------------------------------------------------------
  logic          read_valid_q;
  disturb_word_t read_word_q;
  logic          look_answer;

  assign look_answer = look_valid_q && look_read_q && look_read_gen_q == read_gen_q
                     && !counters.read_req;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_pending_q <= 1'b0;
      read_valid_q   <= 1'b0;
    end else begin
      if (read_delay_q) read_pending_q <= 1'b1;
      else if (probe_go && probe_is_read) read_pending_q <= 1'b0;
      read_valid_q <= look_answer;
    end
  end

  always_ff @(posedge clk) begin
    if (read_delay_q) read_pending_psect_q <= read_delay_psect_q;
    if (look_answer) begin
      read_word_q.pending <= (look_main || look_spare) && queued(look_psect_q);
      read_word_q.count   <= widen(look_count);
    end
  end

  // ---------------------------------------------------------------------------
  // Queue stage
  // ---------------------------------------------------------------------------
  // Removals and the crossing of one pin cycle meet here three cycles later,
  // removals first. The head drop acts on the queue as shown, the take one
  // cycle later (below).
  logic   queue_strobe_q;
  psect_t queue_strobe_psect_q;
  count_t queue_strobe_count_q;
  logic   queue_erase_q;
  psect_t queue_erase_psect_q;
  logic   queue_clear_q;
  psect_t queue_clear_psect_q;
  logic   queue_release_q;
  psect_t queue_release_psect_q;
  logic   mid_erase_q;
  psect_t mid_erase_psect_q;
  logic   mid_clear_q;
  psect_t mid_clear_psect_q;
  logic   mid_release_q;
  psect_t mid_release_psect_q;
  logic   check_look_q;
  count_t check_count_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      mid_erase_q     <= 1'b0;
      mid_clear_q     <= 1'b0;
      mid_release_q   <= 1'b0;
      queue_erase_q   <= 1'b0;
      queue_clear_q   <= 1'b0;
      queue_release_q <= 1'b0;
      queue_strobe_q  <= 1'b0;
      check_look_q    <= 1'b0;
    end else begin
      mid_erase_q     <= tap_erase_q;
      mid_clear_q     <= tap_clear_q;
      mid_release_q   <= tap_release_q;
      queue_erase_q   <= mid_erase_q;
      queue_clear_q   <= mid_clear_q;
      queue_release_q <= mid_release_q;
      queue_strobe_q  <= look_valid_q && look_strobe_q;
      check_look_q    <= look_valid_q && !look_strobe_q && !look_read_q;
    end
  end

  always_ff @(posedge clk) begin
    mid_erase_psect_q     <= tap_erase_psect_q;
    mid_clear_psect_q     <= tap_clear_psect_q;
    mid_release_psect_q   <= tap_release_psect_q;
    queue_erase_psect_q   <= mid_erase_psect_q;
    queue_clear_psect_q   <= mid_clear_psect_q;
    queue_release_psect_q <= mid_release_psect_q;
    queue_strobe_count_q  <= look_next;
    check_count_q         <= look_count;
  end

  // held until the next strobe, for a deferred push (below)
  always_ff @(posedge clk) begin
    if (look_valid_q && look_strobe_q) queue_strobe_psect_q <= look_psect_q;
  end

  // ---------------------------------------------------------------------------
  // Head check
  // ---------------------------------------------------------------------------
  disturb_count_t threshold_q;
  logic           threshold_moved;
  logic           head_ok_q;
  logic           check_live_q;
  logic           strobe_at_threshold;
  logic           lookup_at_threshold;
  logic           check_done;
  logic           check_pass;
  logic           drop_head;
  logic           head_change;

  always_ff @(posedge clk) begin
    threshold_q <= counters.threshold;
  end

  assign threshold_moved = counters.threshold != threshold_q;

  // one check in flight at a time
  assign check_busy = check_live_q || (look_valid_q && !look_strobe_q && !look_read_q)
                    || check_look_q;
  assign check_want = queue_valid_q[0] && !head_ok_q && !check_busy && !threshold_moved;

  // The increment of the head in the queue stage is newer than the lookup.
  // Both counts are compared before the pick, to keep the sector compare off
  // the 31-bit comparison on the way to the queue update.
  assign strobe_at_threshold = widen(queue_strobe_count_q) >= counters.threshold;
  assign lookup_at_threshold = widen(check_count_q) >= counters.threshold;
  assign check_done = check_look_q && check_live_q && !threshold_moved;
  assign check_pass  = (queue_strobe_q && queue_strobe_psect_q == queue_psect_q[0])
                     ? strobe_at_threshold : lookup_at_threshold;
  assign drop_head = check_done && !check_pass;

  // ---------------------------------------------------------------------------
  // Queue update
  // ---------------------------------------------------------------------------
  logic   [REFRESH_QUEUE-1:0] queue_keep;
  logic   [REFRESH_QUEUE-1:0] queue_valid_next;
  psect_t [REFRESH_QUEUE-1:0] queue_psect_next;
  logic   [      QUEUE_W-1:0] queue_kept;
  logic                       queue_member;
  logic                       crossing;
  logic                       push;
  logic                       member_behind_head;
  logic                       defer_removed;

  // ---------------------------------------------------------------------------
  // Delayed take
  // ---------------------------------------------------------------------------
  // The take comes late in the cycle from the register decode, so it is
  // registered and its entry leaves in the next cycle. That entry is still
  // entry 0 then, because it was kept and kept entries keep their order. A
  // crossing that the take would have made room for (the taken sector itself
  // or any sector into a full queue) is pushed in that next cycle instead.
  // That cycle never has a crossing of its own because reads are two cycles
  // apart, and queue_strobe_psect_q still holds the sector.
  logic                       take_q;
  logic                       defer_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      take_q  <= 1'b0;
      defer_q <= 1'b0;
    end else begin
      take_q  <= counters.take && queue_keep[0];
      defer_q <= counters.take && queue_keep[0] && crossing && !push && !member_behind_head;
    end
  end

  assign defer_removed = (queue_erase_q && queue_erase_psect_q == queue_strobe_psect_q)
                      || (queue_clear_q && queue_clear_psect_q == queue_strobe_psect_q)
                      || (queue_release_q && queue_release_psect_q == queue_strobe_psect_q);

  always_comb begin
    for (int entry = 0; entry < REFRESH_QUEUE; entry++) begin
      queue_keep[entry] = queue_valid_q[entry]
          && !(queue_erase_q && queue_erase_psect_q == queue_psect_q[entry])
          && !(queue_clear_q && queue_clear_psect_q == queue_psect_q[entry])
          && !(queue_release_q && queue_release_psect_q == queue_psect_q[entry]);
    end
    if (take_q || drop_head) queue_keep[0] = 1'b0;
  end

  always_comb begin
    queue_valid_next = '0;
    queue_psect_next = '0;
    queue_kept       = '0;
    queue_member     = 1'b0;
    for (int entry = 0; entry < REFRESH_QUEUE; entry++) begin
      if (queue_keep[entry]) begin
        queue_valid_next[queue_kept[QUEUE_INDEX_W-1:0]] = 1'b1;
        queue_psect_next[queue_kept[QUEUE_INDEX_W-1:0]] = queue_psect_q[entry];
        queue_kept                                      = queue_kept + 1'b1;
        if (queue_psect_q[entry] == queue_strobe_psect_q) queue_member = 1'b1;
      end
    end
    crossing = queue_strobe_q && counters.threshold != '0 && strobe_at_threshold;
    push = (crossing && !queue_member && queue_kept < QUEUE_W'(REFRESH_QUEUE))
         || (defer_q && !defer_removed);
    if (push) begin
      queue_valid_next[queue_kept[QUEUE_INDEX_W-1:0]] = 1'b1;
      queue_psect_next[queue_kept[QUEUE_INDEX_W-1:0]] = queue_strobe_psect_q;
    end
  end

  // membership of the crossing sector apart from a kept head
  assign member_behind_head = queue_member
                           && !(queue_keep[0] && queue_psect_q[0] == queue_strobe_psect_q);

  assign head_change = (queue_valid_q[0] && !queue_keep[0]) || (!queue_valid_q[0] && push);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_valid_q <= '0;
    end else begin
      queue_valid_q <= queue_valid_next;
    end
  end

  always_ff @(posedge clk) begin
    queue_psect_q <= queue_psect_next;
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      head_ok_q    <= 1'b0;
      check_live_q <= 1'b0;
    end else begin
      if (head_change || threshold_moved) head_ok_q <= 1'b0;
      else if (check_done && check_pass) head_ok_q <= 1'b1;

      if (head_change || threshold_moved || check_look_q) check_live_q <= 1'b0;
      else if (probe_go && !probe_is_read) check_live_q <= 1'b1;
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign counters.cleared = cleared_q;
  assign counters.read_valid = read_valid_q;
  assign counters.read_word = read_word_q;
  assign counters.queue_valid = queue_valid_q;
  assign counters.queue_psect = queue_psect_q;
  assign counters.head_ok = head_ok_q && !threshold_moved && !take_q;

  // no release or clear of the engine left between the pins and the queue
  assign counters.events_settled = !(tap_release_q || tap_clear_q || mid_release_q || mid_clear_q
                                     || queue_release_q || queue_clear_q);

  logic unused_inputs;
  assign unused_inputs = ^{macro.addr.line, macro.rdata, macro.ref_code, macro.settle_done,
                           macro.hv_req, macro.hv_mode, macro.hv_ready, macro.prog_en,
                           macro.prog_mask, macro.erase_en, ram_rdata};

endmodule
