// =============================================================================
// tb_host_cam.sv : remap CAM stand-in for the host bench
// =============================================================================

module tb_host_cam
  import cbr_pkg::*;
(
    cbr_cam_if.cam lk_addr,
    cbr_cam_if.cam lk_held,

    input logic [NUM_BANKS-1:0][SPARES-1:0]              map_valid,
    input logic [NUM_BANKS-1:0][SPARES-1:0][LSECT_W-1:0] map_lsect
);

  function automatic logic [PSECT_W:0] lookup(logic [BANK_W-1:0] bank, logic [LSECT_W-1:0] lsect);
    for (int spare = 0; spare < SPARES; spare++) begin
      if (map_valid[bank][spare] && map_lsect[bank][spare] == lsect) begin
        return {1'b1, spare_psect(SPARE_W'(spare))};
      end
    end
    return {1'b0, PSECT_W'(lsect)};
  endfunction

  always_comb begin
    {lk_addr.hit, lk_addr.psect} = lookup(lk_addr.bank, lk_addr.lsect);
    {lk_held.hit, lk_held.psect} = lookup(lk_held.bank, lk_held.lsect);
  end

endmodule
