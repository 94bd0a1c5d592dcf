// =============================================================================
// cbr_ahb_port_obs.sv : host port with its log sampled at the event
// =============================================================================
//
// Observation wrapper for equivalence runs of mutants of cbr_ahb_port. It
// brings every port of the unit out flat, its interfaces included, and
// replaces the uncorrectable address and syndromes of the host log by copies
// loaded on uncorr_event with the reset of cbr_apb_regs, which is the only
// reader of those two outputs and samples them only with the event. A proof
// on this wrapper is a proof at their point of use. It is not part of the
// product.

module cbr_ahb_port_obs
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AHB5 slave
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

    // remap CAM lookups
    output logic [ BANK_W-1:0] lk_addr_bank,
    output logic [LSECT_W-1:0] lk_addr_lsect,
    input  logic               lk_addr_hit,
    input  logic [PSECT_W-1:0] lk_addr_psect,
    output logic [ BANK_W-1:0] lk_held_bank,
    output logic [LSECT_W-1:0] lk_held_lsect,
    input  logic               lk_held_hit,
    input  logic [PSECT_W-1:0] lk_held_psect,

    // banks
    input  logic                     bank_0_ready,
    input  logic                     bank_0_fast_ok,
    input  logic                     bank_0_req_ready,
    input  logic                     bank_0_req_error,
    input  logic                     bank_0_flag_valid,
    input  logic                     bank_0_flag_single,
    input  logic                     bank_0_flag_double,
    input  logic   [     SYND_W-1:0] bank_0_flag_syndrome,
    input  logic   [CORR_BITS_W-1:0] bank_0_flag_bits,
    input  logic   [     SYND_W-1:0] bank_0_flag_s3,
    input  logic                     bank_0_data_valid,
    input  line_t                    bank_0_data,
    input  logic                     bank_0_invalidate,
    output logic                     bank_0_fast_strobe,
    output maddr_t                   bank_0_fast_addr,
    output logic                     bank_0_req_valid,
    output maddr_t                   bank_0_req_addr,
    input  logic                     bank_1_ready,
    input  logic                     bank_1_fast_ok,
    input  logic                     bank_1_req_ready,
    input  logic                     bank_1_req_error,
    input  logic                     bank_1_flag_valid,
    input  logic                     bank_1_flag_single,
    input  logic                     bank_1_flag_double,
    input  logic   [     SYND_W-1:0] bank_1_flag_syndrome,
    input  logic   [CORR_BITS_W-1:0] bank_1_flag_bits,
    input  logic   [     SYND_W-1:0] bank_1_flag_s3,
    input  logic                     bank_1_data_valid,
    input  line_t                    bank_1_data,
    input  logic                     bank_1_invalidate,
    output logic                     bank_1_fast_strobe,
    output maddr_t                   bank_1_fast_addr,
    output logic                     bank_1_req_valid,
    output maddr_t                   bank_1_req_addr,

    // host log, the uncorrectable address and syndrome as sampled at the event
    output logic                   log_corr_event,
    output logic [    HADDR_W-1:0] log_corr_addr,
    output logic [CORR_BITS_W-1:0] log_corr_bits,
    output logic                   log_uncorr_event,
    output logic [    HADDR_W-1:0] log_uncorr_addr_sampled,
    output logic [     SYND_W-1:0] log_uncorr_syndrome_sampled,
    output logic [     SYND_W-1:0] log_uncorr_s3_sampled,
    output logic [  NUM_BANKS-1:0] log_access,
    output logic                   log_settle_event,
    output logic [    HADDR_W-1:0] log_settle_addr
);

  cbr_cam_if lk_addr ();
  cbr_cam_if lk_held ();
  cbr_host_if bank_0 ();
  cbr_host_if bank_1 ();
  cbr_hostlog_if log ();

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
      .lk_addr  (lk_addr),
      .lk_held  (lk_held),
      .bank_0   (bank_0),
      .bank_1   (bank_1),
      .log      (log)
  );

  // ---------------------------------------------------------------------------
  // Remap CAM lookups
  // ---------------------------------------------------------------------------
  assign lk_addr_bank         = lk_addr.bank;
  assign lk_addr_lsect        = lk_addr.lsect;
  assign lk_addr.hit          = lk_addr_hit;
  assign lk_addr.psect        = lk_addr_psect;
  assign lk_held_bank         = lk_held.bank;
  assign lk_held_lsect        = lk_held.lsect;
  assign lk_held.hit          = lk_held_hit;
  assign lk_held.psect        = lk_held_psect;

  // ---------------------------------------------------------------------------
  // Banks
  // ---------------------------------------------------------------------------
  assign bank_0.ready         = bank_0_ready;
  assign bank_0.fast_ok       = bank_0_fast_ok;
  assign bank_0.req_ready     = bank_0_req_ready;
  assign bank_0.req_error     = bank_0_req_error;
  assign bank_0.flag_valid    = bank_0_flag_valid;
  assign bank_0.flag_single   = bank_0_flag_single;
  assign bank_0.flag_double   = bank_0_flag_double;
  assign bank_0.flag_syndrome = bank_0_flag_syndrome;
  assign bank_0.flag_bits     = bank_0_flag_bits;
  assign bank_0.flag_s3       = bank_0_flag_s3;
  assign bank_0.data_valid    = bank_0_data_valid;
  assign bank_0.data          = bank_0_data;
  assign bank_0.invalidate    = bank_0_invalidate;
  assign bank_0_fast_strobe   = bank_0.fast_strobe;
  assign bank_0_fast_addr     = bank_0.fast_addr;
  assign bank_0_req_valid     = bank_0.req_valid;
  assign bank_0_req_addr      = bank_0.req_addr;

  assign bank_1.ready         = bank_1_ready;
  assign bank_1.fast_ok       = bank_1_fast_ok;
  assign bank_1.req_ready     = bank_1_req_ready;
  assign bank_1.req_error     = bank_1_req_error;
  assign bank_1.flag_valid    = bank_1_flag_valid;
  assign bank_1.flag_single   = bank_1_flag_single;
  assign bank_1.flag_double   = bank_1_flag_double;
  assign bank_1.flag_syndrome = bank_1_flag_syndrome;
  assign bank_1.flag_bits     = bank_1_flag_bits;
  assign bank_1.flag_s3       = bank_1_flag_s3;
  assign bank_1.data_valid    = bank_1_data_valid;
  assign bank_1.data          = bank_1_data;
  assign bank_1.invalidate    = bank_1_invalidate;
  assign bank_1_fast_strobe   = bank_1.fast_strobe;
  assign bank_1_fast_addr     = bank_1.fast_addr;
  assign bank_1_req_valid     = bank_1.req_valid;
  assign bank_1_req_addr      = bank_1.req_addr;

  // ---------------------------------------------------------------------------
  // Host log
  // ---------------------------------------------------------------------------
  assign log_corr_event       = log.corr_event;
  assign log_corr_addr        = log.corr_addr;
  assign log_corr_bits        = log.corr_bits;
  assign log_uncorr_event     = log.uncorr_event;
  assign log_access           = log.access;
  assign log_settle_event     = log.settle_event;
  assign log_settle_addr      = log.settle_addr;

  // sampled as cbr_apb_regs samples them
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      log_uncorr_addr_sampled     <= '0;
      log_uncorr_syndrome_sampled <= '0;
      log_uncorr_s3_sampled       <= '0;
    end else if (log.uncorr_event) begin
      log_uncorr_addr_sampled     <= log.uncorr_addr;
      log_uncorr_syndrome_sampled <= log.uncorr_syndrome;
      log_uncorr_s3_sampled       <= log.uncorr_s3;
    end
  end

endmodule
