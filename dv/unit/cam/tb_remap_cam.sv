// =============================================================================
// tb_remap_cam.sv : remap CAM unit testbench with reference model
// =============================================================================

module tb_remap_cam;
  import cbr_pkg::*;

  localparam int unsigned RANDOM_CYCLES = 20000;
  localparam int unsigned MIN_HITS = 1000;
  localparam int unsigned MAX_REPORTS = 20;

  // ---------------------------------------------------------------------------
  // Clock, reset and DUT
  // ---------------------------------------------------------------------------
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  cbr_cam_if lk_ahb_addr ();
  cbr_cam_if lk_ahb_held ();
  cbr_cam_if lk_regs_0 ();
  cbr_cam_if lk_regs_1 ();
  cbr_cam_if lk_bist ();
  cbr_cam_upd_if upd_0 ();
  cbr_cam_upd_if upd_1 ();

  logic [CAM_ENTRIES-1:0]              act_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] act_lsect;

  cbr_remap_cam u_cam (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_ahb_addr(lk_ahb_addr),
      .lk_ahb_held(lk_ahb_held),
      .lk_regs_0  (lk_regs_0),
      .lk_regs_1  (lk_regs_1),
      .lk_bist    (lk_bist),
      .upd_0      (upd_0),
      .upd_1      (upd_1),
      .act_valid  (act_valid),
      .act_lsect  (act_lsect)
  );

  // ---------------------------------------------------------------------------
  // Port access by index
  // ---------------------------------------------------------------------------
  logic [CAM_LOOKUPS-1:0][ BANK_W-1:0] lookup_bank;
  logic [CAM_LOOKUPS-1:0][LSECT_W-1:0] lookup_lsect;
  logic [CAM_LOOKUPS-1:0]              lookup_hit;
  logic [CAM_LOOKUPS-1:0][PSECT_W-1:0] lookup_psect;

  assign lk_ahb_addr.bank          = lookup_bank[LK_AHB_ADDR];
  assign lk_ahb_addr.lsect         = lookup_lsect[LK_AHB_ADDR];
  assign lookup_hit[LK_AHB_ADDR]   = lk_ahb_addr.hit;
  assign lookup_psect[LK_AHB_ADDR] = lk_ahb_addr.psect;
  assign lk_ahb_held.bank          = lookup_bank[LK_AHB_HELD];
  assign lk_ahb_held.lsect         = lookup_lsect[LK_AHB_HELD];
  assign lookup_hit[LK_AHB_HELD]   = lk_ahb_held.hit;
  assign lookup_psect[LK_AHB_HELD] = lk_ahb_held.psect;
  assign lk_regs_0.bank            = lookup_bank[LK_REGS_0];
  assign lk_regs_0.lsect           = lookup_lsect[LK_REGS_0];
  assign lookup_hit[LK_REGS_0]     = lk_regs_0.hit;
  assign lookup_psect[LK_REGS_0]   = lk_regs_0.psect;
  assign lk_regs_1.bank            = lookup_bank[LK_REGS_1];
  assign lk_regs_1.lsect           = lookup_lsect[LK_REGS_1];
  assign lookup_hit[LK_REGS_1]     = lk_regs_1.hit;
  assign lookup_psect[LK_REGS_1]   = lk_regs_1.psect;
  assign lk_bist.bank              = lookup_bank[LK_BIST];
  assign lk_bist.lsect             = lookup_lsect[LK_BIST];
  assign lookup_hit[LK_BIST]       = lk_bist.hit;
  assign lookup_psect[LK_BIST]     = lk_bist.psect;

  logic [NUM_BANKS-1:0]              sh_we;
  logic [NUM_BANKS-1:0][SPARE_W-1:0] sh_spare;
  logic [NUM_BANKS-1:0]              sh_valid;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] sh_lsect;
  logic [NUM_BANKS-1:0]              swap;
  logic [NUM_BANKS-1:0]              swapped;

  assign upd_0.sh_we    = sh_we[0];
  assign upd_0.sh_spare = sh_spare[0];
  assign upd_0.sh_valid = sh_valid[0];
  assign upd_0.sh_lsect = sh_lsect[0];
  assign upd_0.swap     = swap[0];
  assign swapped[0]     = upd_0.swapped;
  assign upd_1.sh_we    = sh_we[1];
  assign upd_1.sh_spare = sh_spare[1];
  assign upd_1.sh_valid = sh_valid[1];
  assign upd_1.sh_lsect = sh_lsect[1];
  assign upd_1.swap     = swap[1];
  assign swapped[1]     = upd_1.swapped;

  // ---------------------------------------------------------------------------
  // Reference model
  // ---------------------------------------------------------------------------
  logic                 model_act_valid[CAM_ENTRIES];
  logic [  LSECT_W-1:0] model_act_lsect[CAM_ENTRIES];
  logic                 model_sh_valid [CAM_ENTRIES];
  logic [  LSECT_W-1:0] model_sh_lsect [CAM_ENTRIES];
  logic [NUM_BANKS-1:0] model_swapped;

  task automatic model_reset();
    for (int e = 0; e < CAM_ENTRIES; e++) begin
      model_act_valid[e] = 1'b0;
      model_act_lsect[e] = '0;
      model_sh_valid[e]  = 1'b0;
      model_sh_lsect[e]  = '0;
    end
    model_swapped = '0;
  endtask

  // State after the next clock edge, from the inputs now applied
  task automatic model_clock();
    for (int b = 0; b < NUM_BANKS; b++) begin
      if (swap[b]) begin
        for (int s = 0; s < SPARES; s++) begin
          model_act_valid[b*SPARES+s] = model_sh_valid[b*SPARES+s];
          model_act_lsect[b*SPARES+s] = model_sh_lsect[b*SPARES+s];
        end
      end
      if (sh_we[b]) begin
        model_sh_valid[b*SPARES+int'(sh_spare[b])] = sh_valid[b];
        model_sh_lsect[b*SPARES+int'(sh_spare[b])] = sh_lsect[b];
      end
      model_swapped[b] = swap[b];
    end
  endtask

  function automatic logic [PSECT_W:0] model_lookup(input logic [BANK_W-1:0] bank,
                                                    input logic [LSECT_W-1:0] lsect);
    for (int s = 0; s < SPARES; s++) begin
      if (model_act_valid[int'(bank)*SPARES+s] && model_act_lsect[int'(bank)*SPARES+s] == lsect)
        return {1'b1, PSECT_W'(PSECT_SPARE_BASE + s)};
    end
    return {1'b0, 1'b0, lsect};
  endfunction

  function automatic logic shadow_holds(input logic [BANK_W-1:0] bank,
                                        input logic [SPARE_W-1:0] spare,
                                        input logic [LSECT_W-1:0] lsect);
    int base;
    base = int'(bank) * SPARES;
    for (int s = 0; s < SPARES; s++) begin
      if (s != int'(spare) && model_sh_valid[base+s] && model_sh_lsect[base+s] == lsect)
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // ---------------------------------------------------------------------------
  // Checking
  // ---------------------------------------------------------------------------
  int errors = 0;
  int checks = 0;
  int hits[CAM_LOOKUPS];
  int swaps = 0;
  int resets = 0;

  task automatic fail(input string what);
    errors++;
    if (errors <= MAX_REPORTS) $display("ERROR %0t: %s", $time, what);
  endtask

  task automatic check_state();
    for (int e = 0; e < CAM_ENTRIES; e++) begin
      checks++;
      if (act_valid[e] !== model_act_valid[e] ||
          (model_act_valid[e] && act_lsect[e] !== model_act_lsect[e]))
        fail($sformatf(
             "entry %0d: %b/%0d, expected %b/%0d",
             e,
             act_valid[e],
             act_lsect[e],
             model_act_valid[e],
             model_act_lsect[e]
             ));
    end
    checks++;
    if (swapped !== model_swapped)
      fail($sformatf("swapped %b, expected %b", swapped, model_swapped));
  endtask

  task automatic check_lookups();
    logic [PSECT_W:0] expected;
    #0.1;
    for (int p = 0; p < CAM_LOOKUPS; p++) begin
      expected = model_lookup(lookup_bank[p], lookup_lsect[p]);
      checks++;
      if ({lookup_hit[p], lookup_psect[p]} !== expected)
        fail($sformatf(
             "port %0d bank %0d sector %0d: hit %b psect %0d, expected %b %0d",
             p,
             lookup_bank[p],
             lookup_lsect[p],
             lookup_hit[p],
             lookup_psect[p],
             expected[PSECT_W],
             expected[PSECT_W-1:0]
             ));
      if (lookup_hit[p] === 1'b1) hits[p]++;
    end
  endtask

  // ---------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------
  function automatic logic [LSECT_W-1:0] pool_sector();
    if ($urandom_range(9) == 0) return LSECT_W'($urandom);
    return LSECT_W'($urandom_range(11) * 21);
  endfunction

  task automatic random_lookups();
    int bank;
    for (int p = 0; p < CAM_LOOKUPS; p++) begin
      // Held inputs catch a result that does not follow a swap
      if ($urandom_range(2) == 0) continue;
      bank = int'($urandom_range(NUM_BANKS - 1));
      lookup_bank[p] = BANK_W'(bank);
      if ($urandom_range(1) == 0)
        lookup_lsect[p] = model_act_lsect[bank*SPARES+int'($urandom_range(SPARES-1))];
      else lookup_lsect[p] = pool_sector();
    end
  endtask

  // The writer keeps a shadow free of duplicate sectors, as the record store does
  task automatic random_updates(input int write_percent, input int swap_percent);
    logic [SPARE_W-1:0] spare;
    for (int b = 0; b < NUM_BANKS; b++) begin
      sh_we[b] = 1'b0;
      swap[b] = 1'b0;
      sh_spare[b] = SPARE_W'($urandom);
      sh_valid[b] = 1'b0;
      sh_lsect[b] = LSECT_W'($urandom);
      if ($urandom_range(99) < swap_percent) begin
        swap[b] = 1'b1;
      end else if ($urandom_range(99) < write_percent) begin
        spare = SPARE_W'($urandom_range(SPARES - 1));
        sh_we[b] = 1'b1;
        sh_spare[b] = spare;
        sh_lsect[b] = pool_sector();
        sh_valid[b] = ($urandom_range(3) != 0) && !shadow_holds(BANK_W'(b), spare, sh_lsect[b]);
      end
    end
  endtask

  task automatic quiet_updates();
    sh_we = '0;
    swap = '0;
    sh_spare = '0;
    sh_valid = '0;
    sh_lsect = '0;
  endtask

  // One cycle: compare state and lookups, then apply updates and step the model
  task automatic cycle(input int write_percent, input int swap_percent);
    @(negedge clk);
    check_state();
    random_lookups();
    check_lookups();
    random_updates(write_percent, swap_percent);
    if (rst_n) begin
      model_clock();
      swaps += $countones(swap);
    end
  endtask

  task automatic shadow_write(input logic [BANK_W-1:0] bank, input logic [SPARE_W-1:0] spare,
                              input logic valid, input logic [LSECT_W-1:0] lsect);
    @(negedge clk);
    check_state();
    quiet_updates();
    sh_we[bank] = 1'b1;
    sh_spare[bank] = SPARE_W'(spare);
    sh_valid[bank] = valid;
    sh_lsect[bank] = lsect;
    model_clock();
  endtask

  task automatic swap_bank(input logic [BANK_W-1:0] bank);
    @(negedge clk);
    check_state();
    quiet_updates();
    swap[bank] = 1'b1;
    model_clock();
    swaps++;
  endtask

  task automatic directed_lookup(input int port, input logic [BANK_W-1:0] bank,
                                 input logic [LSECT_W-1:0] lsect);
    @(negedge clk);
    check_state();
    quiet_updates();
    lookup_bank[port]  = BANK_W'(bank);
    lookup_lsect[port] = lsect;
    check_lookups();
    model_clock();
  endtask

  // ---------------------------------------------------------------------------
  // Sequence
  // ---------------------------------------------------------------------------
  initial begin
    int seed;
    int reset_cycles;

    if (!$value$plusargs("SEED=%d", seed)) seed = 1;
    void'($urandom(seed));
    for (int p = 0; p < CAM_LOOKUPS; p++) hits[p] = 0;

    // Reset with junk on every input
    rst_n = 1'b0;
    model_reset();
    lookup_bank  = '0;
    lookup_lsect = '0;
    random_updates(50, 50);
    repeat (3) @(negedge clk);

    // Swap in the first cycle after reset
    quiet_updates();
    @(posedge clk);
    #0.5 rst_n = 1'b1;
    swap_bank(0);

    // Fill both banks with the same sectors, swap one bank at a time
    for (int s = 0; s < SPARES; s++) shadow_write(0, SPARE_W'(s), 1'b1, LSECT_W'(10 + s));
    for (int s = 0; s < SPARES; s++) directed_lookup(s % CAM_LOOKUPS, 0, LSECT_W'(10 + s));
    swap_bank(0);
    for (int s = 0; s < SPARES; s++) directed_lookup(s % CAM_LOOKUPS, 0, LSECT_W'(10 + s));
    for (int s = 0; s < SPARES; s++) directed_lookup(s % CAM_LOOKUPS, 1, LSECT_W'(10 + s));
    for (int s = 0; s < SPARES; s++)
    shadow_write(1, SPARE_W'(SPARES - 1 - s), 1'b1, LSECT_W'(10 + s));
    swap_bank(1);
    for (int s = 0; s < SPARES; s++) directed_lookup(s % CAM_LOOKUPS, 1, LSECT_W'(10 + s));

    // Shadow writes stay invisible until the swap
    shadow_write(0, 3, 1'b0, '0);
    directed_lookup(LK_AHB_ADDR, 0, LSECT_W'(13));
    swap_bank(0);
    directed_lookup(LK_AHB_ADDR, 0, LSECT_W'(13));
    directed_lookup(LK_AHB_HELD, 0, LSECT_W'(255));

    // Random traffic with resets
    for (int n = 0; n < RANDOM_CYCLES; n++) begin
      if ($urandom_range(999) == 0) begin
        resets++;
        reset_cycles = int'($urandom_range(1, 3));
        rst_n = 1'b0;
        model_reset();
        for (int r = 0; r < reset_cycles; r++) cycle(50, 50);
        @(posedge clk);
        #0.5 rst_n = 1'b1;
      end
      cycle(20, 5);
    end
    @(negedge clk);
    check_state();

    for (int p = 0; p < CAM_LOOKUPS; p++) begin
      if (hits[p] < MIN_HITS) fail($sformatf("port %0d: only %0d hits", p, hits[p]));
    end
    if (resets == 0) fail("no reset in the random phase");
    if (errors == 0)
      $display(
          "PASS tb_remap_cam: %0d checks, %0d swaps, %0d resets, hits %0d %0d %0d %0d",
          checks,
          swaps,
          resets,
          hits[0],
          hits[1],
          hits[2],
          hits[3]
      );
    else $fatal(1, "FAIL tb_remap_cam: %0d errors in %0d checks", errors, checks);
    $finish;
  end

endmodule
