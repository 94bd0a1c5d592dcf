// =============================================================================
// cbr_cam_if.sv : one remap CAM lookup port
// =============================================================================

interface cbr_cam_if;
  import cbr_pkg::*;

  logic [ BANK_W-1:0] bank;
  logic [LSECT_W-1:0] lsect;
  logic               hit;
  logic [PSECT_W-1:0] psect;

  modport user(output bank, output lsect, input hit, input psect);

  modport cam(input bank, input lsect, output hit, output psect);
endinterface
