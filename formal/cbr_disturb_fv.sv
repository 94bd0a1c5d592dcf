// =============================================================================
// cbr_disturb_fv.sv : disturb counter and queue proof wrapper
// =============================================================================

module cbr_disturb_fv
  import cbr_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rd_strobe,
    input logic [  PSECT_W-1:0] strobe_psect,
    input logic                 erase_ok,
    input logic [  PSECT_W-1:0] erase_psect,
    input logic                 clear_valid,
    input logic [  PSECT_W-1:0] clear_psect,
    input logic                 release_valid,
    input logic [  PSECT_W-1:0] release_psect,
    input logic                 take,
    input logic                 read_req,
    input logic [  PSECT_W-1:0] read_psect,
    input disturb_count_t       threshold,
    input logic [  PSECT_W-1:0] watch
);

  // ---------------------------------------------------------------------------
  // Proof size
  // ---------------------------------------------------------------------------
  // Four main sectors, two spares, two cache ways and a 3-bit count, so that
  // evictions, write-backs and saturation all lie within the bound.
  localparam int unsigned MAIN_COUNT = 4;
  localparam int unsigned SPARE_COUNT = 2;
  localparam int unsigned COUNT_W = 3;
  localparam int unsigned CACHE_WAYS = 2;

  typedef logic [COUNT_W-1:0] count_t;

  localparam count_t COUNT_MAX = '1;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle, watched sector fixed
  // ---------------------------------------------------------------------------
  logic                 init_q = 1'b1;
  logic [  PSECT_W-1:0] watch_q;
  logic                 strobe_q;

  always_ff @(posedge clk) begin
    init_q   <= 1'b0;
    watch_q  <= watch;
    strobe_q <= rd_strobe;
  end

  // The watched sector is any counted one. Strobes come at most every second
  // cycle, and the issuer takes only a checked head.
  always_comb begin
    if (init_q) assume (!rst_n);
    if (!init_q) assume (watch == watch_q);
    assume (watch < PSECT_W'(MAIN_COUNT)
            || (watch >= PSECT_W'(PSECT_SPARE_BASE)
                && watch < PSECT_W'(PSECT_SPARE_BASE + SPARE_COUNT)));
    if (!init_q) assume (!(strobe_q && rd_strobe));
    assume (!take || (counters.queue_valid[0] && counters.head_ok));
`ifdef CBR_FV_SMALL_DOMAIN
    // sectors 0 to 7 and 256 to 263, thresholds below 16
    assume (strobe_psect[7:3] == '0 && erase_psect[7:3] == '0 && clear_psect[7:3] == '0);
    assume (release_psect[7:3] == '0 && read_psect[7:3] == '0);
    assume (threshold < DISTURB_COUNT_W'(16));
`endif
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  cbr_macro_if macro ();
  cbr_disturb_if counters ();

  assign macro.rd_strobe      = rd_strobe;
  assign macro.addr.psect     = strobe_psect;
  assign macro.addr.line      = '0;
  assign macro.rdata          = '0;
  assign macro.ref_code       = '0;
  assign macro.settle_done    = 1'b0;
  assign macro.hv_req         = 1'b0;
  assign macro.hv_mode        = 1'b0;
  assign macro.hv_ready       = 1'b0;
  assign macro.prog_en        = 1'b0;
  assign macro.prog_mask      = '0;
  assign macro.erase_en       = 1'b0;

  assign counters.threshold     = threshold;
  assign counters.read_req      = read_req;
  assign counters.read_psect    = read_psect;
  assign counters.take          = take;
  assign counters.release_valid = release_valid;
  assign counters.release_psect = release_psect;
  assign counters.clear_valid   = clear_valid;
  assign counters.clear_psect   = clear_psect;

  cbr_disturb #(
      .MAIN_COUNT (MAIN_COUNT),
      .SPARE_COUNT(SPARE_COUNT),
      .COUNT_W    (COUNT_W),
      .CACHE_WAYS (CACHE_WAYS)
  ) u_disturb (
      .clk        (clk),
      .rst_n      (rst_n),
      .macro      (macro),
      .erase_ok   (erase_ok),
      .erase_psect(erase_psect),
      .counters   (counters)
  );

  // ---------------------------------------------------------------------------
  // Reference count of the watched sector
  // ---------------------------------------------------------------------------
  // Strobes since the last clear or reset, clears of a cycle going first.
  // The count after each strobe is carried two cycles on to the lookup stage,
  // where the unit forms its increment.
  function automatic count_t bump(input count_t count);
    return (count == COUNT_MAX) ? count : count + 1'b1;
  endfunction

  logic   watch_strobe;
  logic   watch_clear;
  count_t model_count_q;
  count_t model_next;
  logic   expect_valid_q[2];
  count_t expect_count_q[2];

  assign watch_strobe = rd_strobe && strobe_psect == watch;
  assign watch_clear  = (erase_ok && erase_psect == watch) || (clear_valid && clear_psect == watch);
  assign model_next   = bump(watch_clear ? '0 : model_count_q);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_count_q     <= '0;
      expect_valid_q[0] <= 1'b0;
      expect_valid_q[1] <= 1'b0;
    end else begin
      if (watch_strobe) model_count_q <= model_next;
      else if (watch_clear) model_count_q <= '0;
      expect_valid_q[0] <= watch_strobe;
      expect_valid_q[1] <= expect_valid_q[0];
    end
    expect_count_q[0] <= model_next;
    expect_count_q[1] <= expect_count_q[0];
  end

  // ---------------------------------------------------------------------------
  // Counts as a counter read sees them
  // ---------------------------------------------------------------------------
  // An answer in cycle v holds the strobes up to pin cycle v - 4 and the
  // clears up to v - 3.
  logic   lag_strobe_q[3];
  logic   lag_clear_q [3];
  count_t lag_count_q;
  logic   answer_watch_q;
  count_t answer_expect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int stage = 0; stage < 3; stage++) begin
        lag_strobe_q[stage] <= 1'b0;
        lag_clear_q[stage]  <= 1'b0;
      end
      lag_count_q <= '0;
    end else begin
      lag_strobe_q[0] <= watch_strobe;
      lag_clear_q[0]  <= watch_clear;
      for (int stage = 1; stage < 3; stage++) begin
        lag_strobe_q[stage] <= lag_strobe_q[stage-1];
        lag_clear_q[stage]  <= lag_clear_q[stage-1];
      end
      if (lag_strobe_q[2]) lag_count_q <= bump(lag_clear_q[2] ? '0 : lag_count_q);
      else if (lag_clear_q[2]) lag_count_q <= '0;
    end
    answer_watch_q <= u_disturb.look_psect_q == watch;
  end

  assign answer_expect = lag_clear_q[2] ? '0 : lag_count_q;

  // ---------------------------------------------------------------------------
  // Probe wait
  // ---------------------------------------------------------------------------
  // A counter read or head check that finds the read port taken goes in the
  // next cycle, whatever the traffic.
  logic probe_blocked_q;

  always_ff @(posedge clk) begin
    if (!rst_n) probe_blocked_q <= 1'b0;
    else probe_blocked_q <= (u_disturb.read_take || u_disturb.check_want) && !u_disturb.probe_go;
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  logic queue_unique;

  always_comb begin
    queue_unique = 1'b1;
    for (int first = 0; first < REFRESH_QUEUE; first++) begin
      for (int second = first + 1; second < REFRESH_QUEUE; second++) begin
        if (counters.queue_valid[first] && counters.queue_valid[second]
            && counters.queue_psect[first] == counters.queue_psect[second]) begin
          queue_unique = 1'b0;
        end
      end
    end
  end

  always_comb begin
    if (rst_n && !init_q) begin
      a_no_lost_strobe :
      assert (!expect_valid_q[1] || (u_disturb.look_valid_q && u_disturb.look_strobe_q
                                     && u_disturb.look_psect_q == watch));

      a_count_exact :
      assert (!(expect_valid_q[1] && u_disturb.look_valid_q && u_disturb.look_strobe_q)
              || u_disturb.look_next == expect_count_q[1]);

      a_read_exact :
      assert (!(counters.read_valid && answer_watch_q)
              || counters.read_word.count == DISTURB_COUNT_W'(answer_expect));

      a_writeback_no_overflow :
      assert (!u_disturb.evict || !u_disturb.writeback_valid_q || u_disturb.writeback_write
              || u_disturb.cleared_now(PSECT_W'(u_disturb.writeback_sector_q)));

      a_queue_unique : assert (queue_unique);

      a_probe_waits_one_cycle :
      assert (!(probe_blocked_q && (u_disturb.read_take || u_disturb.check_want))
              || u_disturb.probe_go);
    end
  end

endmodule
