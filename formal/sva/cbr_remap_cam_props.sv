// =============================================================================
// cbr_remap_cam_props.sv : remap CAM proved properties for simulation
// =============================================================================

module cbr_remap_cam_props
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [CAM_ENTRIES-1:0]              act_valid,
    input logic [CAM_ENTRIES-1:0][LSECT_W-1:0] act_lsect,
    input logic [CAM_ENTRIES-1:0]              shadow_valid,
    input logic [CAM_ENTRIES-1:0][LSECT_W-1:0] shadow_lsect,
    input logic [  NUM_BANKS-1:0]              swap,

    input logic [CAM_LOOKUPS-1:0][ BANK_W-1:0] lookup_bank,
    input logic [CAM_LOOKUPS-1:0][LSECT_W-1:0] lookup_lsect,
    input logic [CAM_LOOKUPS-1:0][  PSECT_W:0] lookup_result
);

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
  // Active copy per bank
  // ---------------------------------------------------------------------------
  // Sampled functions take the port slices, not nets declared in the generate
  // block. Verilator 5.052 returns a wrong $past for such a net in every
  // iteration but the first, which failed bank 1 swaps.
  for (genvar b = 0; b < NUM_BANKS; b++) begin : g_bank
    localparam int unsigned FIRST = b * SPARES;

    p_active_unique :
    assert property (@(posedge clk) disable iff (!rst_n) !has_duplicate(
        act_valid[FIRST+:SPARES], act_lsect[FIRST+:SPARES]
    ))
    else $error("bank %0d: one logical sector in two active entries", b);

    p_swap_copies_shadow :
    assert property (@(posedge clk) disable iff (!rst_n)
        swap[b] |=> act_valid[FIRST+:SPARES] == $past(
        shadow_valid[FIRST+:SPARES]
    ) && act_lsect[FIRST+:SPARES] == $past(
        shadow_lsect[FIRST+:SPARES]
    ))
    else $error("bank %0d: swap did not copy the shadow", b);

    p_active_held :
    assert property (@(posedge clk) disable iff (!rst_n) !swap[b] |=> $stable(
        act_valid[FIRST+:SPARES]
    ) && $stable(
        act_lsect[FIRST+:SPARES]
    ))
    else $error("bank %0d: active copy moved without a swap of its bank", b);
  end

  // ---------------------------------------------------------------------------
  // Lookups
  // ---------------------------------------------------------------------------
  for (genvar p = 0; p < CAM_LOOKUPS; p++) begin : g_port
    logic [ SPARES-1:0] match;
    logic [        3:0] match_count;
    logic [PSECT_W-1:0] expect_psect;
    logic               hit;
    logic [PSECT_W-1:0] psect;

    assign hit   = lookup_result[p][PSECT_W];
    assign psect = lookup_result[p][PSECT_W-1:0];

    always_comb begin
      match_count  = '0;
      expect_psect = {1'b0, lookup_lsect[p]};
      for (int s = 0; s < SPARES; s++) begin
        match[s] = act_valid[int'(lookup_bank[p])*SPARES+s]
                 & (act_lsect[int'(lookup_bank[p])*SPARES+s] == lookup_lsect[p]);
        match_count = match_count + 4'(match[s]);
        if (match[s]) expect_psect = PSECT_W'(PSECT_SPARE_BASE + s);
      end
    end

    p_one_match :
    assert property (@(posedge clk) disable iff (!rst_n) match_count <= 4'd1)
    else $error("lookup port %0d: more than one entry matches", p);

    p_lookup_result :
    assert property (@(posedge clk) disable iff (!rst_n)
        hit == (match_count == 4'd1) && psect == expect_psect)
    else $error("lookup port %0d: result differs from the active entries", p);
  end

endmodule

bind cbr_remap_cam cbr_remap_cam_props u_remap_cam_props (
    .clk          (clk),
    .rst_n        (rst_n),
    .act_valid    (act_valid),
    .act_lsect    (act_lsect),
    .shadow_valid (shadow_valid),
    .shadow_lsect (shadow_lsect),
    .swap         (swap),
    .lookup_bank  (lookup_bank),
    .lookup_lsect (lookup_lsect),
    .lookup_result(lookup_result)
);
