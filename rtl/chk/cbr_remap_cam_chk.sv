// =============================================================================
// cbr_remap_cam_chk.sv : remap CAM assertions and bind
// =============================================================================

module cbr_remap_cam_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CAM_ENTRIES-1:0]              act_valid,
    input logic [CAM_ENTRIES-1:0][LSECT_W-1:0] act_lsect,
    input logic [CAM_ENTRIES-1:0]              shadow_valid,
    input logic [CAM_ENTRIES-1:0][LSECT_W-1:0] shadow_lsect,

    input logic [NUM_BANKS-1:0] shadow_we,
    input logic [NUM_BANKS-1:0] swap,
    input logic [NUM_BANKS-1:0] swapped,

    input logic [CAM_LOOKUPS-1:0][ BANK_W-1:0] lookup_bank,
    input logic [CAM_LOOKUPS-1:0][LSECT_W-1:0] lookup_lsect,
    input logic [CAM_LOOKUPS-1:0][  PSECT_W:0] lookup_result
);

  // ---------------------------------------------------------------------------
  // Duplicate detection
  // ---------------------------------------------------------------------------
  function automatic logic has_duplicate(input logic [SPARES-1:0] valid,
                                         input logic [SPARES-1:0][LSECT_W-1:0] lsect);
    logic found;
    found = 1'b0;
    for (int unsigned i = 0; i < SPARES; i++) begin
      for (int unsigned j = i + 1; j < SPARES; j++) begin
        found = found | (valid[i] && valid[j] && (lsect[i] == lsect[j]));
      end
    end
    return found;
  endfunction

  // ---------------------------------------------------------------------------
  // Per-bank rules
  // ---------------------------------------------------------------------------
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    logic act_duplicate;
    logic shadow_duplicate;

    assign act_duplicate = has_duplicate(act_valid[b*SPARES+:SPARES], act_lsect[b*SPARES+:SPARES]);
    assign shadow_duplicate = has_duplicate(
        shadow_valid[b*SPARES+:SPARES], shadow_lsect[b*SPARES+:SPARES]
    );

    a_active_unique :
    assert property (@(posedge clk) disable iff (!rst_n) !act_duplicate)
    else $error("bank %0d: logical sector in two active entries", b);

    a_shadow_unique_at_swap :
    assert property (@(posedge clk) disable iff (!rst_n) swap[b] |-> !shadow_duplicate)
    else $error("bank %0d: swap of a shadow with a duplicate sector", b);

    a_no_write_at_swap :
    assert property (@(posedge clk) disable iff (!rst_n) !(shadow_we[b] && swap[b]))
    else $error("bank %0d: shadow write and swap in one cycle", b);

    a_swapped_pulse :
    assert property (@(posedge clk) disable iff (!rst_n) swapped[b] == ($past(
        swap[b]
    ) && $past(
        rst_n
    )))
    else $error("bank %0d: swapped does not follow swap", b);

    c_swap_with_entry :
    cover property (@(posedge clk) disable iff (!rst_n) swap[b] && |shadow_valid[b*SPARES+:SPARES]);
  end

  // ---------------------------------------------------------------------------
  // Known outputs
  // ---------------------------------------------------------------------------
  a_state_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({act_valid, act_lsect, swapped}))
  else $error("CAM state unknown after reset");

  for (genvar p = 0; p < CAM_LOOKUPS; p++) begin : g_port
    logic               hit;
    logic [PSECT_W-1:0] psect;

    assign hit   = lookup_result[p][PSECT_W];
    assign psect = lookup_result[p][PSECT_W-1:0];

    a_lookup_known :
    assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
        {lookup_bank[p], lookup_lsect[p]}
    ) |-> !$isunknown(
        lookup_result[p]
    ))
    else $error("lookup port %0d: unknown result", p);

    a_hit_in_spares :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit |-> (psect >= PSECT_W'(PSECT_SPARE_BASE)) &&
                (psect < PSECT_W'(PSECT_SPARE_BASE + SPARES)))
    else $error("lookup port %0d: hit outside the spares", p);

    a_miss_identity :
    assert property (@(posedge clk) disable iff (!rst_n) !hit |-> psect == {1'b0, lookup_lsect[p]})
    else $error("lookup port %0d: miss does not map to itself", p);

    c_hit :
    cover property (@(posedge clk) disable iff (!rst_n) hit);
  end

endmodule

bind cbr_remap_cam cbr_remap_cam_chk u_remap_cam_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .act_valid    (act_valid),
    .act_lsect    (act_lsect),
    .shadow_valid (shadow_valid),
    .shadow_lsect (shadow_lsect),
    .shadow_we    (shadow_we),
    .swap         (swap),
    .swapped      (swapped_q),
    .lookup_bank  (lookup_bank),
    .lookup_lsect (lookup_lsect),
    .lookup_result(lookup_result)
);
