// =============================================================================
// cbr_remap_cam_fv.sv : remap CAM proof wrapper
// =============================================================================

module cbr_remap_cam_fv
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CAM_LOOKUPS-1:0][ BANK_W-1:0] lookup_bank,
    input logic [CAM_LOOKUPS-1:0][LSECT_W-1:0] lookup_lsect,

    input logic [NUM_BANKS-1:0]              sh_we,
    input logic [NUM_BANKS-1:0][SPARE_W-1:0] sh_spare,
    input logic [NUM_BANKS-1:0]              sh_valid,
    input logic [NUM_BANKS-1:0][LSECT_W-1:0] sh_lsect,
    input logic [NUM_BANKS-1:0]              swap
);

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof
  // ---------------------------------------------------------------------------
  cbr_cam_if lk_ahb_addr ();
  cbr_cam_if lk_ahb_held ();
  cbr_cam_if lk_regs_0 ();
  cbr_cam_if lk_regs_1 ();
  cbr_cam_if lk_bist ();
  cbr_cam_upd_if upd_0 ();
  cbr_cam_upd_if upd_1 ();

  logic [CAM_ENTRIES-1:0]              act_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] act_lsect;
  logic [CAM_LOOKUPS-1:0]              hit;
  logic [CAM_LOOKUPS-1:0][PSECT_W-1:0] psect;

  assign lk_ahb_addr.bank   = lookup_bank[LK_AHB_ADDR];
  assign lk_ahb_addr.lsect  = lookup_lsect[LK_AHB_ADDR];
  assign hit[LK_AHB_ADDR]   = lk_ahb_addr.hit;
  assign psect[LK_AHB_ADDR] = lk_ahb_addr.psect;

  assign lk_ahb_held.bank   = lookup_bank[LK_AHB_HELD];
  assign lk_ahb_held.lsect  = lookup_lsect[LK_AHB_HELD];
  assign hit[LK_AHB_HELD]   = lk_ahb_held.hit;
  assign psect[LK_AHB_HELD] = lk_ahb_held.psect;

  assign lk_regs_0.bank     = lookup_bank[LK_REGS_0];
  assign lk_regs_0.lsect    = lookup_lsect[LK_REGS_0];
  assign hit[LK_REGS_0]     = lk_regs_0.hit;
  assign psect[LK_REGS_0]   = lk_regs_0.psect;

  assign lk_regs_1.bank     = lookup_bank[LK_REGS_1];
  assign lk_regs_1.lsect    = lookup_lsect[LK_REGS_1];
  assign hit[LK_REGS_1]     = lk_regs_1.hit;
  assign psect[LK_REGS_1]   = lk_regs_1.psect;

  assign lk_bist.bank       = lookup_bank[LK_BIST];
  assign lk_bist.lsect      = lookup_lsect[LK_BIST];
  assign hit[LK_BIST]       = lk_bist.hit;
  assign psect[LK_BIST]     = lk_bist.psect;

  assign upd_0.sh_we        = sh_we[0];
  assign upd_0.sh_spare     = sh_spare[0];
  assign upd_0.sh_valid     = sh_valid[0];
  assign upd_0.sh_lsect     = sh_lsect[0];
  assign upd_0.swap         = swap[0];

  assign upd_1.sh_we        = sh_we[1];
  assign upd_1.sh_spare     = sh_spare[1];
  assign upd_1.sh_valid     = sh_valid[1];
  assign upd_1.sh_lsect     = sh_lsect[1];
  assign upd_1.swap         = swap[1];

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
  // Reference shadow
  // ---------------------------------------------------------------------------
  logic [CAM_ENTRIES-1:0]              model_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] model_lsect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      model_valid <= '0;
      model_lsect <= '0;
    end else begin
      for (int b = 0; b < NUM_BANKS; b++) begin
        if (sh_we[b]) begin
          model_valid[b*SPARES+int'(sh_spare[b])] <= sh_valid[b];
          model_lsect[b*SPARES+int'(sh_spare[b])] <= sh_lsect[b];
        end
      end
    end
  end

  function automatic logic has_duplicate(input logic [SPARES-1:0] valid,
                                         input logic [SPARES-1:0][LSECT_W-1:0] lsect);
    logic found;
    found = 1'b0;
    for (int i = 0; i < SPARES; i++) begin
      for (int j = i + 1; j < SPARES; j++) begin
        found = found | (valid[i] & valid[j] & (lsect[i] == lsect[j]));
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Writer rules
  // ---------------------------------------------------------------------------
  // The record store fills the shadow from an accepted table, which never maps
  // one sector twice, and it never writes the shadow in the cycle of a swap.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_writer
    always_comb begin
      assume (!(sh_we[b] && swap[b]));
      if (swap[b]) begin
        assume (!has_duplicate(model_valid[b*SPARES+:SPARES], model_lsect[b*SPARES+:SPARES]));
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Previous cycle
  // ---------------------------------------------------------------------------
  logic                                rst_q;
  logic [  NUM_BANKS-1:0]              swap_q;
  logic [CAM_ENTRIES-1:0]              act_valid_q;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] act_lsect_q;
  logic [CAM_ENTRIES-1:0]              model_valid_q;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] model_lsect_q;

  always_ff @(posedge clk) begin
    rst_q         <= rst_n;
    swap_q        <= swap;
    act_valid_q   <= act_valid;
    act_lsect_q   <= act_lsect;
    model_valid_q <= model_valid;
    model_lsect_q <= model_lsect;
  end

  // ---------------------------------------------------------------------------
  // Shadow copy
  // ---------------------------------------------------------------------------
  // Tying the inner shadow to the reference makes the state inductive at a
  // depth of one.
  always_comb begin
    if (rst_n && rst_q) begin
      a_shadow_tracks :
      assert (u_cam.shadow_valid == model_valid && u_cam.shadow_lsect == model_lsect);
    end
  end

  // ---------------------------------------------------------------------------
  // Active copy
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned FIRST = b * SPARES;

    always_comb begin
      if (rst_n) begin
        a_active_unique :
        assert (!has_duplicate(act_valid[FIRST+:SPARES], act_lsect[FIRST+:SPARES]));
      end

      // a swap copies the whole shadow of its bank
      if (rst_n && rst_q && swap_q[b]) begin
        a_swap_copies_shadow :
        assert (act_valid[FIRST+:SPARES] == model_valid_q[FIRST+:SPARES] &&
                act_lsect[FIRST+:SPARES] == model_lsect_q[FIRST+:SPARES]);
      end

      // and nothing else moves the active copy of a bank
      if (rst_n && rst_q && !swap_q[b]) begin
        a_active_held :
        assert (act_valid[FIRST+:SPARES] == act_valid_q[FIRST+:SPARES] &&
                act_lsect[FIRST+:SPARES] == act_lsect_q[FIRST+:SPARES]);
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < CAM_LOOKUPS; p++) begin : g_port
    logic [ SPARES-1:0] match;
    logic [        3:0] match_count;
    logic [PSECT_W-1:0] expect_psect;

    always_comb begin
      match_count  = '0;
      expect_psect = {1'b0, lookup_lsect[p]};
      for (int s = 0; s < SPARES; s++) begin
        match[s] = act_valid[int'(lookup_bank[p])*SPARES+s]
                 & (act_lsect[int'(lookup_bank[p])*SPARES+s] == lookup_lsect[p]);
        match_count = match_count + 4'(match[s]);
        if (match[s]) expect_psect = PSECT_W'(PSECT_SPARE_BASE + s);
      end

      if (rst_n) begin
        a_one_match : assert (match_count <= 4'd1);

        a_lookup_result : assert (hit[p] == (match_count == 4'd1) && psect[p] == expect_psect);
      end
    end
  end

endmodule
