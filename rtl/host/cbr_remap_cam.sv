// =============================================================================
// cbr_remap_cam.sv : sector remap CAM with shadow copy and swap
// =============================================================================

module cbr_remap_cam
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    cbr_cam_if.cam lk_ahb_addr,
    cbr_cam_if.cam lk_ahb_held,
    cbr_cam_if.cam lk_regs_0,
    cbr_cam_if.cam lk_regs_1,
    cbr_cam_if.cam lk_bist,

    cbr_cam_upd_if.cam upd_0,
    cbr_cam_upd_if.cam upd_1,

    output logic [CAM_ENTRIES-1:0]              act_valid,
    output logic [CAM_ENTRIES-1:0][LSECT_W-1:0] act_lsect
);

  typedef struct packed {
    logic               hit;
    logic [PSECT_W-1:0] psect;
  } lookup_t;

  // ---------------------------------------------------------------------------
  // Port gathering
  // ---------------------------------------------------------------------------
  logic    [  NUM_BANKS-1:0]              shadow_we;
  logic    [  NUM_BANKS-1:0][SPARE_W-1:0] shadow_spare;
  logic    [  NUM_BANKS-1:0]              shadow_wvalid;
  logic    [  NUM_BANKS-1:0][LSECT_W-1:0] shadow_wlsect;
  logic    [  NUM_BANKS-1:0]              swap;
  logic    [  NUM_BANKS-1:0]              swapped_q;

  logic    [CAM_LOOKUPS-1:0][ BANK_W-1:0] lookup_bank;
  logic    [CAM_LOOKUPS-1:0][LSECT_W-1:0] lookup_lsect;
  lookup_t [CAM_LOOKUPS-1:0]              lookup_result;

  assign shadow_we[0]              = upd_0.sh_we;
  assign shadow_spare[0]           = upd_0.sh_spare;
  assign shadow_wvalid[0]          = upd_0.sh_valid;
  assign shadow_wlsect[0]          = upd_0.sh_lsect;
  assign swap[0]                   = upd_0.swap;
  assign upd_0.swapped             = swapped_q[0];

  assign shadow_we[1]              = upd_1.sh_we;
  assign shadow_spare[1]           = upd_1.sh_spare;
  assign shadow_wvalid[1]          = upd_1.sh_valid;
  assign shadow_wlsect[1]          = upd_1.sh_lsect;
  assign swap[1]                   = upd_1.swap;
  assign upd_1.swapped             = swapped_q[1];

  assign lookup_bank[LK_AHB_ADDR]  = lk_ahb_addr.bank;
  assign lookup_lsect[LK_AHB_ADDR] = lk_ahb_addr.lsect;
  assign lk_ahb_addr.hit           = lookup_result[LK_AHB_ADDR].hit;
  assign lk_ahb_addr.psect         = lookup_result[LK_AHB_ADDR].psect;

  assign lookup_bank[LK_AHB_HELD]  = lk_ahb_held.bank;
  assign lookup_lsect[LK_AHB_HELD] = lk_ahb_held.lsect;
  assign lk_ahb_held.hit           = lookup_result[LK_AHB_HELD].hit;
  assign lk_ahb_held.psect         = lookup_result[LK_AHB_HELD].psect;

  assign lookup_bank[LK_REGS_0]    = lk_regs_0.bank;
  assign lookup_lsect[LK_REGS_0]   = lk_regs_0.lsect;
  assign lk_regs_0.hit             = lookup_result[LK_REGS_0].hit;
  assign lk_regs_0.psect           = lookup_result[LK_REGS_0].psect;

  assign lookup_bank[LK_REGS_1]    = lk_regs_1.bank;
  assign lookup_lsect[LK_REGS_1]   = lk_regs_1.lsect;
  assign lk_regs_1.hit             = lookup_result[LK_REGS_1].hit;
  assign lk_regs_1.psect           = lookup_result[LK_REGS_1].psect;

  assign lookup_bank[LK_BIST]      = lk_bist.bank;
  assign lookup_lsect[LK_BIST]     = lk_bist.lsect;
  assign lk_bist.hit               = lookup_result[LK_BIST].hit;
  assign lk_bist.psect             = lookup_result[LK_BIST].psect;

  // ---------------------------------------------------------------------------
  // Active and shadow copies
  // ---------------------------------------------------------------------------
  logic [CAM_ENTRIES-1:0]              shadow_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] shadow_lsect;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      act_valid    <= '0;
      act_lsect    <= '0;
      shadow_valid <= '0;
      shadow_lsect <= '0;
      swapped_q    <= '0;
    end else begin
      for (int unsigned b = 0; b < NUM_BANKS; b++) begin
        for (int unsigned s = 0; s < SPARES; s++) begin
          if (swap[b]) begin
            act_valid[b*SPARES+s] <= shadow_valid[b*SPARES+s];
            act_lsect[b*SPARES+s] <= shadow_lsect[b*SPARES+s];
          end
          if (shadow_we[b] && (shadow_spare[b] == SPARE_W'(s))) begin
            shadow_valid[b*SPARES+s] <= shadow_wvalid[b];
            shadow_lsect[b*SPARES+s] <= shadow_wlsect[b];
          end
        end
      end
      swapped_q <= swap;
    end
  end

  // ---------------------------------------------------------------------------
  // Lookup
  // ---------------------------------------------------------------------------
  // All sixteen entries are compared and the bank only gates the match, so the
  // address bits reach the comparators without a select in front of them.
  function automatic lookup_t lookup(
      input logic [CAM_ENTRIES-1:0] valid, input logic [CAM_ENTRIES-1:0][LSECT_W-1:0] sectors,
      input logic [BANK_W-1:0] bank, input logic [LSECT_W-1:0] lsect);
    logic    [SPARES-1:0] match;
    logic    [SPARE_W-1:0] spare;
    lookup_t result;
    match = '0;
    for (int unsigned b = 0; b < NUM_BANKS; b++) begin
      for (int unsigned s = 0; s < SPARES; s++) begin
        match[s] = match[s] | ((bank == BANK_W'(b)) && valid[b*SPARES+s]
                               && (sectors[b*SPARES+s] == lsect));
      end
    end
    spare = '0;
    for (int unsigned s = 0; s < SPARES; s++) begin
      spare = spare | ({SPARE_W{match[s]}} & SPARE_W'(s));
    end
    result.hit   = |match;
    result.psect = result.hit ? spare_psect(spare) : {1'b0, lsect};
    return result;
  endfunction

  for (genvar p = 0; p < CAM_LOOKUPS; p++) begin : g_lookup
    assign lookup_result[p] = lookup(act_valid, act_lsect, lookup_bank[p], lookup_lsect[p]);
  end

endmodule
