// =============================================================================
// cbr_top.sv : flash test, repair and margin subsystem top level
// =============================================================================

module cbr_top
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AHB5 read port
    input  logic        hsel,
    input  logic [31:0] haddr,
    input  logic [ 1:0] htrans,
    input  logic [ 2:0] hsize,
    input  logic [ 2:0] hburst,
    input  logic [ 6:0] hprot,
    input  logic        hwrite,
    input  logic [31:0] hwdata,
    input  logic        hmastlock,
    input  logic        hnonsec,
    input  logic        hexcl,
    input  logic [ 3:0] hmaster,
    input  logic        hready,
    output logic        hreadyout,
    output logic        hresp,
    output logic [31:0] hrdata,
    output logic        hexokay,

    // APB4 register port
    input  logic        psel,
    input  logic        penable,
    input  logic [11:0] paddr,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // IEEE 1149.1 test access port
    input  logic tck,
    input  logic trst_n,
    input  logic tms,
    input  logic tdi,
    output logic tdo,
    output logic tdo_en,

    // flash macro, one slice per bank
    output logic [NUM_BANKS-1:0]              fm_rd_strobe,
    output logic [NUM_BANKS-1:0][MADDR_W-1:0] fm_addr,
    input  logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_rdata,
    output logic [NUM_BANKS-1:0][  REF_W-1:0] fm_ref_code,
    input  logic [NUM_BANKS-1:0]              fm_settle_done,
    output logic [NUM_BANKS-1:0]              fm_hv_req,
    output logic [NUM_BANKS-1:0]              fm_hv_mode,
    input  logic [NUM_BANKS-1:0]              fm_hv_ready,
    output logic [NUM_BANKS-1:0]              fm_prog_en,
    output logic [NUM_BANKS-1:0][ CODE_W-1:0] fm_prog_mask,
    output logic [NUM_BANKS-1:0]              fm_erase_en,

    // temperature sensor
    input logic [TEMP_W-1:0] temp_code,
    input logic              temp_valid,

    // status
    output logic                 irq,
    output logic [NUM_BANKS-1:0] bank_ready
);

  // ---------------------------------------------------------------------------
  // Interfaces
  // ---------------------------------------------------------------------------
  cfg_t cfg;

  cbr_cam_if lk_ahb_addr ();
  cbr_cam_if lk_ahb_held ();
  cbr_cam_if lk_regs_0 ();
  cbr_cam_if lk_regs_1 ();
  cbr_cam_if lk_bist ();

  cbr_cam_upd_if cam_upd_0 ();
  cbr_cam_upd_if cam_upd_1 ();

  logic [CAM_ENTRIES-1:0]              cam_act_valid;
  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] cam_act_lsect;

  cbr_hostlog_if hostlog ();

  cbr_host_if host_0 ();
  cbr_host_if host_1 ();

  cbr_macro_if macro_0 ();
  cbr_macro_if macro_1 ();

  cbr_bank_if rec_rd_0 ();
  cbr_bank_if rec_rd_1 ();
  cbr_bank_if repair_rd_0 ();
  cbr_bank_if repair_rd_1 ();
  cbr_bank_if bist_rd_0 ();
  cbr_bank_if bist_rd_1 ();
  cbr_bank_if test_rd_0 ();
  cbr_bank_if test_rd_1 ();

  cbr_pe_if rec_pe_0 ();
  cbr_pe_if rec_pe_1 ();
  cbr_pe_if repair_pe_0 ();
  cbr_pe_if repair_pe_1 ();
  cbr_pe_if user_pe_0 ();
  cbr_pe_if user_pe_1 ();

  cbr_rec_if rec_regs_0 ();
  cbr_rec_if rec_regs_1 ();
  cbr_rec_if rec_repair_0 ();
  cbr_rec_if rec_repair_1 ();

  cbr_bist_if bist ();

  cbr_repair_if repair ();

  cbr_tdr_if tdr ();
  cbr_regbus_if regbus ();

  cbr_trim_reg_if trim_regs ();
  cbr_trim_if trim_0 ();
  cbr_trim_if trim_1 ();
  cbr_disturb_if disturb_0 ();
  cbr_disturb_if disturb_1 ();

  cfg_t cfg_bank_0;
  cfg_t cfg_bank_1;
  ref_t [NUM_BANKS-1:0] bank_nominal;
  logic [NUM_BANKS-1:0] repair_hold;
  logic [NUM_BANKS-1:0] rec_hold;
  logic [NUM_BANKS-1:0] erase_ok;
  logic [NUM_BANKS-1:0][PSECT_W-1:0] erase_psect;
  ecc_mode_e [NUM_BANKS-1:0] bank_mode;

  assign bank_mode[0] = rec_regs_0.mode_use;
  assign bank_mode[1] = rec_regs_1.mode_use;

  // ---------------------------------------------------------------------------
  // Host read port and remap CAM
  // ---------------------------------------------------------------------------
  cbr_ahb_port u_ahb_port (
      .clk      (clk),
      .rst_n    (rst_n),
      .hsel     (hsel),
      .haddr    (haddr),
      .htrans   (htrans),
      .hsize    (hsize),
      .hburst   (hburst),
      .hprot    (hprot),
      .hwrite   (hwrite),
      .hwdata   (hwdata),
      .hmastlock(hmastlock),
      .hnonsec  (hnonsec),
      .hexcl    (hexcl),
      .hmaster  (hmaster),
      .hready   (hready),
      .hreadyout(hreadyout),
      .hresp    (hresp),
      .hrdata   (hrdata),
      .hexokay  (hexokay),
      .lk_addr  (lk_ahb_addr),
      .lk_held  (lk_ahb_held),
      .bank_0   (host_0),
      .bank_1   (host_1),
      .log      (hostlog)
  );

  cbr_remap_cam u_remap_cam (
      .clk        (clk),
      .rst_n      (rst_n),
      .lk_ahb_addr(lk_ahb_addr),
      .lk_ahb_held(lk_ahb_held),
      .lk_regs_0  (lk_regs_0),
      .lk_regs_1  (lk_regs_1),
      .lk_bist    (lk_bist),
      .upd_0      (cam_upd_0),
      .upd_1      (cam_upd_1),
      .act_valid  (cam_act_valid),
      .act_lsect  (cam_act_lsect)
  );

  // ---------------------------------------------------------------------------
  // Temperature trim
  // ---------------------------------------------------------------------------
  cbr_temp_trim u_temp_trim (
      .clk       (clk),
      .rst_n     (rst_n),
      .temp_code (temp_code),
      .temp_valid(temp_valid),
      .regs      (trim_regs),
      .store_0   (trim_0),
      .store_1   (trim_1)
  );

  assign cfg_bank_0 = bank_cfg(cfg, trim_regs.codes[0]);
  assign cfg_bank_1 = bank_cfg(cfg, trim_regs.codes[1]);

  assign bank_nominal[0] = trim_regs.codes[0].nominal;
  assign bank_nominal[1] = trim_regs.codes[1].nominal;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  // Only writes after the boot keep the codes of their start. The boot pass
  // takes its codes from boot_go, so its rewrites stay at the codes in force.
  assign rec_hold[0] = rec_regs_0.busy & rec_regs_0.ready;
  assign rec_hold[1] = rec_regs_1.busy & rec_regs_1.ready;

  cbr_bank #(
      .BANK_ID(0)
  ) u_bank_0 (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bank_0),
      .ready          (rec_regs_0.ready),
      .code_pending   (trim_regs.code_pending[0]),
      .swap_invalidate(cam_upd_0.swapped),
      .rec_hold       (rec_hold[0]),
      .repair_hold    (repair_hold[0]),
      .mode           (bank_mode[0]),
      .macro          (macro_0),
      .host           (host_0),
      .rec_rd         (rec_rd_0),
      .repair_rd      (repair_rd_0),
      .bist_rd        (bist_rd_0),
      .test_rd        (test_rd_0),
      .rec_pe         (rec_pe_0),
      .repair_pe      (repair_pe_0),
      .user_pe        (user_pe_0),
      .erase_ok       (erase_ok[0]),
      .erase_psect    (erase_psect[0])
  );

  cbr_bank #(
      .BANK_ID(1)
  ) u_bank_1 (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg            (cfg_bank_1),
      .ready          (rec_regs_1.ready),
      .code_pending   (trim_regs.code_pending[1]),
      .swap_invalidate(cam_upd_1.swapped),
      .rec_hold       (rec_hold[1]),
      .repair_hold    (repair_hold[1]),
      .mode           (bank_mode[1]),
      .macro          (macro_1),
      .host           (host_1),
      .rec_rd         (rec_rd_1),
      .repair_rd      (repair_rd_1),
      .bist_rd        (bist_rd_1),
      .test_rd        (test_rd_1),
      .rec_pe         (rec_pe_1),
      .repair_pe      (repair_pe_1),
      .user_pe        (user_pe_1),
      .erase_ok       (erase_ok[1]),
      .erase_psect    (erase_psect[1])
  );

  // ---------------------------------------------------------------------------
  // Repair-record stores
  // ---------------------------------------------------------------------------
  cbr_record_store #(
      .BANK_ID(0)
  ) u_record_store_0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bank_0),
      .rd        (rec_rd_0),
      .pe        (rec_pe_0),
      .cam       (cam_upd_0),
      .rec_regs  (rec_regs_0),
      .rec_repair(rec_repair_0),
      .trim      (trim_0),
      .disturb   (disturb_0)
  );

  cbr_record_store #(
      .BANK_ID(1)
  ) u_record_store_1 (
      .clk       (clk),
      .rst_n     (rst_n),
      .cfg       (cfg_bank_1),
      .rd        (rec_rd_1),
      .pe        (rec_pe_1),
      .cam       (cam_upd_1),
      .rec_regs  (rec_regs_1),
      .rec_repair(rec_repair_1),
      .trim      (trim_1),
      .disturb   (disturb_1)
  );

  // ---------------------------------------------------------------------------
  // Read-disturb counters
  // ---------------------------------------------------------------------------
  cbr_disturb #(
      .BANK_ID(0)
  ) u_disturb_0 (
      .clk        (clk),
      .rst_n      (rst_n),
      .macro      (macro_0),
      .erase_ok   (erase_ok[0]),
      .erase_psect(erase_psect[0]),
      .counters   (disturb_0)
  );

  cbr_disturb #(
      .BANK_ID(1)
  ) u_disturb_1 (
      .clk        (clk),
      .rst_n      (rst_n),
      .macro      (macro_1),
      .erase_ok   (erase_ok[1]),
      .erase_psect(erase_psect[1]),
      .counters   (disturb_1)
  );

  assign bank_ready[0] = rec_regs_0.ready;
  assign bank_ready[1] = rec_regs_1.ready;

  // ---------------------------------------------------------------------------
  // Register block
  // ---------------------------------------------------------------------------
  cbr_apb_regs u_apb_regs (
      .clk          (clk),
      .rst_n        (rst_n),
      .psel         (psel),
      .penable      (penable),
      .paddr        (paddr),
      .pwrite       (pwrite),
      .pwdata       (pwdata),
      .pstrb        (pstrb),
      .pprot        (pprot),
      .pready       (pready),
      .prdata       (prdata),
      .pslverr      (pslverr),
      .cfg          (cfg),
      .lk_0         (lk_regs_0),
      .lk_1         (lk_regs_1),
      .cam_act_valid(cam_act_valid),
      .cam_act_lsect(cam_act_lsect),
      .pe_0         (user_pe_0),
      .pe_1         (user_pe_1),
      .raw_0        (test_rd_0),
      .raw_1        (test_rd_1),
      .rec_0        (rec_regs_0),
      .rec_1        (rec_regs_1),
      .bist         (bist),
      .repair       (repair),
      .hostlog      (hostlog),
      .bridge       (regbus),
      .trim         (trim_regs),
      .disturb_0    (disturb_0),
      .disturb_1    (disturb_1),
      .refresh_0    (disturb_0),
      .refresh_1    (disturb_1),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Margin BIST
  // ---------------------------------------------------------------------------
  cbr_margin_bist u_margin_bist (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bank_nominal(bank_nominal),
      .bank_mode   (bank_mode),
      .cmd         (bist),
      .lk          (lk_bist),
      .rd_0        (bist_rd_0),
      .rd_1        (bist_rd_1),
      .macro_0     (macro_0),
      .macro_1     (macro_1),
      .bank_ready  (bank_ready),
      .cam_swapped ({cam_upd_1.swapped, cam_upd_0.swapped})
  );

  // ---------------------------------------------------------------------------
  // Repair allocator and relocation
  // ---------------------------------------------------------------------------
  cbr_repair u_repair (
      .clk         (clk),
      .rst_n       (rst_n),
      .cfg         (cfg),
      .bank_nominal(bank_nominal),
      .bank_mode   (bank_mode),
      .bank_hold   (repair_hold),
      .cmd         (repair),
      .rd_0        (repair_rd_0),
      .rd_1        (repair_rd_1),
      .pe_0        (repair_pe_0),
      .pe_1        (repair_pe_1),
      .rec_0       (rec_repair_0),
      .rec_1       (rec_repair_1),
      .dist_0      (disturb_0),
      .dist_1      (disturb_1)
  );

  // ---------------------------------------------------------------------------
  // Test access port and register bridge
  // ---------------------------------------------------------------------------
  logic tck_rst_n;

  cbr_reset_sync u_tck_reset_sync (
      .clk   (tck),
      .arst_n(trst_n),
      .rst_n (tck_rst_n)
  );

  cbr_tap u_tap (
      .tck      (tck),
      .trst_n   (trst_n),
      .tck_rst_n(tck_rst_n),
      .tms      (tms),
      .tdi      (tdi),
      .tdo      (tdo),
      .tdo_en   (tdo_en),
      .tdr      (tdr)
  );

  cbr_jtag_bridge u_jtag_bridge (
      .clk       (clk),
      .rst_n     (rst_n),
      .tck       (tck),
      .tck_rst_n (tck_rst_n),
      .bank_ready(bank_ready),
      .tdr       (tdr),
      .regbus    (regbus)
  );

  // ---------------------------------------------------------------------------
  // Macro pins
  // ---------------------------------------------------------------------------
  assign fm_rd_strobe[0]     = macro_0.rd_strobe;
  assign fm_addr[0]          = macro_0.addr;
  assign macro_0.rdata       = fm_rdata[0];
  assign fm_ref_code[0]      = macro_0.ref_code;
  assign macro_0.settle_done = fm_settle_done[0];
  assign fm_hv_req[0]        = macro_0.hv_req;
  assign fm_hv_mode[0]       = macro_0.hv_mode;
  assign macro_0.hv_ready    = fm_hv_ready[0];
  assign fm_prog_en[0]       = macro_0.prog_en;
  assign fm_prog_mask[0]     = macro_0.prog_mask;
  assign fm_erase_en[0]      = macro_0.erase_en;

  assign fm_rd_strobe[1]     = macro_1.rd_strobe;
  assign fm_addr[1]          = macro_1.addr;
  assign macro_1.rdata       = fm_rdata[1];
  assign fm_ref_code[1]      = macro_1.ref_code;
  assign macro_1.settle_done = fm_settle_done[1];
  assign fm_hv_req[1]        = macro_1.hv_req;
  assign fm_hv_mode[1]       = macro_1.hv_mode;
  assign macro_1.hv_ready    = fm_hv_ready[1];
  assign fm_prog_en[1]       = macro_1.prog_en;
  assign fm_prog_mask[1]     = macro_1.prog_mask;
  assign fm_erase_en[1]      = macro_1.erase_en;

endmodule
