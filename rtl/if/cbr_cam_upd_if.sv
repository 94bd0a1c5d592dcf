// =============================================================================
// cbr_cam_upd_if.sv : shadow writes and swap of one bank's CAM entries
// =============================================================================

interface cbr_cam_upd_if;
  import cbr_pkg::*;

  logic               sh_we;
  logic [SPARE_W-1:0] sh_spare;
  logic               sh_valid;
  logic [LSECT_W-1:0] sh_lsect;
  logic               swap;
  logic               swapped;

  modport writer(
      output sh_we,
      output sh_spare,
      output sh_valid,
      output sh_lsect,
      output swap,
      input swapped
  );

  modport cam(
      input sh_we,
      input sh_spare,
      input sh_valid,
      input sh_lsect,
      input swap,
      output swapped
  );
endinterface
