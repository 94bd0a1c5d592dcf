// =============================================================================
// cbr_disturb_chk.sv : disturb counter and queue assertions and bind
// =============================================================================

module cbr_disturb_chk
  import cbr_pkg::*;
#(
    parameter int unsigned MAIN_COUNT  = MAIN_SECTORS,
    parameter int unsigned SPARE_COUNT = SPARES,
    parameter int unsigned COUNT_W     = DISTURB_COUNT_W
) (
    input logic clk,
    input logic rst_n,

    // pin events
    input logic                 rd_strobe,
    input logic [  PSECT_W-1:0] strobe_psect,
    input logic                 erase_ok,
    input logic [  PSECT_W-1:0] erase_psect,
    input logic                 clear_valid,
    input logic [  PSECT_W-1:0] clear_psect,
    input logic                 release_valid,
    input disturb_count_t       threshold,

    // schedule
    input logic                 tap_strobe,
    input logic                 tap_main,
    input logic [  PSECT_W-1:0] tap_psect,
    input logic                 look_valid,
    input logic                 look_strobe,
    input logic                 look_main,
    input logic                 look_cached,
    input logic                 look_zero,
    input logic [  PSECT_W-1:0] look_psect,
    input logic [  COUNT_W-1:0] look_next,
    input logic                 evict,
    input logic                 writeback_valid,
    input logic                 writeback_write,
    input logic                 writeback_cleared,
    input logic                 read_take,
    input logic                 check_want,
    input logic                 probe_go,
    input logic                 ram_re,
    input logic [PSECT_W-1:0]   ram_read_sector,
    input logic                 ram_we,
    input logic [PSECT_W-1:0]   ram_write_sector,

    // delayed take
    input logic                 take,
    input logic                 take_pending,
    input logic                 defer_push,
    input logic                 queue_strobe,

    // outputs
    input logic                                    cleared,
    input logic                                    read_valid,
    input disturb_word_t                           read_word,
    input logic [REFRESH_QUEUE-1:0]                queue_valid,
    input logic [REFRESH_QUEUE-1:0][PSECT_W-1:0]   queue_psect,
    input logic                                    head_ok,
    input logic                                    events_settled
);

  localparam int unsigned COUNTED = PSECT_SPARE_BASE + SPARE_COUNT;
  localparam logic [COUNT_W-1:0] COUNT_MAX = '1;

  typedef logic [COUNT_W-1:0] count_t;

  function automatic logic counted(input logic [PSECT_W-1:0] psect);
    return (psect < PSECT_W'(MAIN_COUNT))
        || (psect >= PSECT_W'(PSECT_SPARE_BASE) && psect < PSECT_W'(COUNTED));
  endfunction

  function automatic count_t bump(input count_t count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  // ---------------------------------------------------------------------------
  // Shadow counts at the pins
  // ---------------------------------------------------------------------------
  // Every counted sector keeps the strobes since its last clear or reset, the
  // clears of a cycle going first.
  count_t pin_count_q[COUNTED];
  count_t pin_base;
  logic   pin_strobe;

  always_comb begin
    pin_strobe = rd_strobe && counted(strobe_psect);
    pin_base   = pin_strobe ? pin_count_q[strobe_psect] : '0;
    if ((erase_ok && erase_psect == strobe_psect) || (clear_valid && clear_psect == strobe_psect)) begin
      pin_base = '0;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int sector = 0; sector < COUNTED; sector++) pin_count_q[sector] <= '0;
    end else begin
      if (erase_ok && counted(erase_psect)) pin_count_q[erase_psect] <= '0;
      if (clear_valid && counted(clear_psect)) pin_count_q[clear_psect] <= '0;
      if (pin_strobe) pin_count_q[strobe_psect] <= bump(pin_base);
    end
  end

  // expected increment, two cycles on to the lookup stage
  logic                 expect_valid_q [2];
  logic [PSECT_W-1:0]   expect_psect_q [2];
  count_t               expect_count_q [2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      expect_valid_q[0] <= 1'b0;
      expect_valid_q[1] <= 1'b0;
    end else begin
      expect_valid_q[0] <= pin_strobe;
      expect_valid_q[1] <= expect_valid_q[0];
    end
    expect_psect_q[0] <= strobe_psect;
    expect_psect_q[1] <= expect_psect_q[0];
    expect_count_q[0] <= bump(pin_base);
    expect_count_q[1] <= expect_count_q[0];
  end

  // ---------------------------------------------------------------------------
  // Shadow counts as the queue sees them
  // ---------------------------------------------------------------------------
  // Pin events reach the queue stage three cycles late. lag_count_q holds the
  // counts after the pin cycle four back, and lag_clear_* the clears of the
  // cycle three back, which a counter read already sees.
  localparam int unsigned LAG = 3;

  logic               lag_strobe_q [LAG];
  logic [PSECT_W-1:0] lag_strobe_psect_q[LAG];
  logic               lag_erase_q [LAG];
  logic [PSECT_W-1:0] lag_erase_psect_q[LAG];
  logic               lag_clear_q [LAG];
  logic [PSECT_W-1:0] lag_clear_psect_q[LAG];
  count_t             lag_count_q [COUNTED];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < LAG; stage++) begin
        lag_strobe_q[stage] <= 1'b0;
        lag_erase_q[stage]  <= 1'b0;
        lag_clear_q[stage]  <= 1'b0;
      end
      for (int sector = 0; sector < COUNTED; sector++) lag_count_q[sector] <= '0;
    end else begin
      lag_strobe_q[0] <= pin_strobe;
      lag_erase_q[0]  <= erase_ok && counted(erase_psect);
      lag_clear_q[0]  <= clear_valid && counted(clear_psect);
      for (int stage = 1; stage < LAG; stage++) begin
        lag_strobe_q[stage] <= lag_strobe_q[stage-1];
        lag_erase_q[stage]  <= lag_erase_q[stage-1];
        lag_clear_q[stage]  <= lag_clear_q[stage-1];
      end
      if (lag_erase_q[LAG-1]) lag_count_q[lag_erase_psect_q[LAG-1]] <= '0;
      if (lag_clear_q[LAG-1]) lag_count_q[lag_clear_psect_q[LAG-1]] <= '0;
      if (lag_strobe_q[LAG-1]) begin
        lag_count_q[lag_strobe_psect_q[LAG-1]] <= bump(
            ((lag_erase_q[LAG-1] && lag_erase_psect_q[LAG-1] == lag_strobe_psect_q[LAG-1])
             || (lag_clear_q[LAG-1] && lag_clear_psect_q[LAG-1] == lag_strobe_psect_q[LAG-1]))
            ? '0 : lag_count_q[lag_strobe_psect_q[LAG-1]]);
      end
    end
  end

  always_ff @(posedge clk) begin
    lag_strobe_psect_q[0] <= strobe_psect;
    lag_erase_psect_q[0]  <= erase_psect;
    lag_clear_psect_q[0]  <= clear_psect;
    for (int stage = 1; stage < LAG; stage++) begin
      lag_strobe_psect_q[stage] <= lag_strobe_psect_q[stage-1];
      lag_erase_psect_q[stage]  <= lag_erase_psect_q[stage-1];
      lag_clear_psect_q[stage]  <= lag_clear_psect_q[stage-1];
    end
  end

  // counter read snapshot of the sector looked up in the cycle before
  logic [PSECT_W-1:0] answer_psect_q;
  count_t             answer_expect;
  count_t             head_count;

  always_ff @(posedge clk) answer_psect_q <= look_psect;

  always_comb begin
    answer_expect = '0;
    if (counted(answer_psect_q)) answer_expect = lag_count_q[answer_psect_q];
    if ((lag_erase_q[LAG-1] && lag_erase_psect_q[LAG-1] == answer_psect_q)
        || (lag_clear_q[LAG-1] && lag_clear_psect_q[LAG-1] == answer_psect_q)) begin
      answer_expect = '0;
    end
    head_count = counted(queue_psect[0]) ? lag_count_q[queue_psect[0]] : '0;
  end

  // RAM read of the cycle before
  logic               ram_read_q;
  logic [PSECT_W-1:0] ram_read_sector_q;

  // reset and cleared flag of the cycle before
  logic rst_q;
  logic cleared_q;

  always_ff @(posedge clk) begin
    rst_q     <= rst_n;
    cleared_q <= cleared;
  end

  always_ff @(posedge clk) begin
    ram_read_q        <= ram_re;
    ram_read_sector_q <= ram_read_sector;
  end

  // releases and clears of the engine on their way to the queue stage
  logic [LAG-1:0] event_lag_q;

  always_ff @(posedge clk) begin
    if (!rst_n) event_lag_q <= '0;
    else event_lag_q <= {event_lag_q[LAG-2:0], release_valid || clear_valid};
  end

  // ---------------------------------------------------------------------------
  // Queue shape
  // ---------------------------------------------------------------------------
  logic queue_unique;
  logic queue_contiguous;

  always_comb begin
    queue_unique     = 1'b1;
    queue_contiguous = 1'b1;
    for (int first = 0; first < REFRESH_QUEUE; first++) begin
      if (first > 0 && queue_valid[first] && !queue_valid[first-1]) queue_contiguous = 1'b0;
      for (int second = first + 1; second < REFRESH_QUEUE; second++) begin
        if (queue_valid[first] && queue_valid[second] && queue_psect[first] == queue_psect[second]) begin
          queue_unique = 1'b0;
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  // RAM schedule and bandwidth
  a_strobe_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) rd_strobe |=> !rd_strobe);

  a_one_strobe_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) !(tap_strobe && look_valid && look_strobe));

  a_strobe_owns_read_port :
  assert property (@(posedge clk) disable iff (!rst_n)
      tap_strobe && tap_main |-> ram_re && ram_read_sector == tap_psect);

  a_writeback_written :
  assert property (@(posedge clk) disable iff (!rst_n) writeback_valid |-> writeback_write);

  a_writeback_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n)
      evict |-> !writeback_valid || writeback_write || writeback_cleared);

  a_ram_read_for_lookup :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_valid && look_main && !look_cached && !look_zero |-> ram_read_q
      && ram_read_sector_q == look_psect);

  a_probe_blocked_only_by_strobes :
  assert property (@(posedge clk) disable iff (!rst_n)
      (read_take || check_want) && !probe_go |-> tap_strobe);

  a_read_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_take && !probe_go |=> !read_take || probe_go);

  a_check_waits_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      check_want && !read_take && !probe_go |=> !check_want || read_take || probe_go);

  // engine handshake
  a_settled_when_applied :
  assert property (@(posedge clk) disable iff (!rst_n) events_settled == (event_lag_q == '0));

  // counts
  a_increment_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      look_valid && look_strobe |-> expect_valid_q[1] && look_psect == expect_psect_q[1]
      && look_next == expect_count_q[1]);

  a_no_lost_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      expect_valid_q[1] |-> look_valid && look_strobe);

  a_read_count_exact :
  assert property (@(posedge clk) disable iff (!rst_n)
      read_valid |-> read_word.count == DISTURB_COUNT_W'(answer_expect));

  a_cleared_held :
  assert property (@(posedge clk) disable iff (!rst_n) rst_q && cleared_q |-> cleared);

  // refresh queue
  a_queue_unique :
  assert property (@(posedge clk) disable iff (!rst_n) queue_unique);

  a_queue_contiguous :
  assert property (@(posedge clk) disable iff (!rst_n) queue_contiguous);

  a_head_ok_at_threshold :
  assert property (@(posedge clk) disable iff (!rst_n)
      head_ok |-> queue_valid[0] && DISTURB_COUNT_W'(head_count) >= threshold);

  a_take_of_checked_head :
  assert property (@(posedge clk) disable iff (!rst_n) take |-> head_ok && queue_valid[0]);

  a_taken_head_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      take_pending |-> queue_valid[0] && queue_psect[0] == $past(queue_psect[0]));

  a_deferred_push_alone :
  assert property (@(posedge clk) disable iff (!rst_n) defer_push |-> !queue_strobe);

  a_head_ok_drops_on_threshold :
  assert property (@(posedge clk) disable iff (!rst_n) threshold != $past(
      threshold
  ) |-> !head_ok);

  // ---------------------------------------------------------------------------
  // Cover
  // ---------------------------------------------------------------------------
  c_evict :
  cover property (@(posedge clk) disable iff (!rst_n) evict);
  c_read_of_written_sector :
  cover property (@(posedge clk) disable iff (!rst_n)
      ram_re && ram_we && ram_read_sector == ram_write_sector);
  c_queue_full :
  cover property (@(posedge clk) disable iff (!rst_n) &queue_valid);
  c_probe_blocked :
  cover property (@(posedge clk) disable iff (!rst_n) read_take && !probe_go);
  c_deferred_push :
  cover property (@(posedge clk) disable iff (!rst_n) defer_push);

endmodule

bind cbr_disturb cbr_disturb_chk #(
    .MAIN_COUNT (MAIN_COUNT),
    .SPARE_COUNT(SPARE_COUNT),
    .COUNT_W    (COUNT_W)
) u_disturb_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .rd_strobe        (macro.rd_strobe),
    .strobe_psect     (macro.addr.psect),
    .erase_ok         (erase_ok),
    .erase_psect      (erase_psect),
    .clear_valid      (counters.clear_valid),
    .clear_psect      (counters.clear_psect),
    .release_valid    (counters.release_valid),
    .threshold        (counters.threshold),
    .tap_strobe       (tap_strobe_q),
    .tap_main         (tap_strobe_q && tap_strobe_psect_q < PSECT_W'(MAIN_COUNT)),
    .tap_psect        (tap_strobe_psect_q),
    .look_valid       (look_valid_q),
    .look_strobe      (look_strobe_q),
    .look_main        (look_main),
    .look_cached      ((|look_hit) || look_writeback_hit),
    .look_zero        (zero_q[look_sector]),
    .look_psect       (look_psect_q),
    .look_next        (look_next),
    .evict            (evict),
    .writeback_valid  (writeback_valid_q),
    .writeback_write  (writeback_write),
    .writeback_cleared(cleared_now(PSECT_W'(writeback_sector_q))),
    .read_take        (read_take),
    .check_want       (check_want),
    .probe_go         (probe_go),
    .ram_re           (ram_re),
    .ram_read_sector  (PSECT_W'(ram_raddr)),
    .ram_we           (ram_we),
    .ram_write_sector (PSECT_W'(ram_waddr)),
    .take             (counters.take),
    .take_pending     (take_q),
    .defer_push       (defer_q),
    .queue_strobe     (queue_strobe_q),
    .cleared          (counters.cleared),
    .read_valid       (counters.read_valid),
    .read_word        (counters.read_word),
    .queue_valid      (counters.queue_valid),
    .queue_psect      (counters.queue_psect),
    .head_ok          (counters.head_ok),
    .events_settled   (counters.events_settled)
);
