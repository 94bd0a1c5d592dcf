// =============================================================================
// cbr_reg_cmd.sv : command registers for program, raw read, record write
// =============================================================================

module cbr_reg_cmd
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // register access, write committed in the request cycle
    input  logic              acc_valid,
    input  logic              acc_write,
    input  logic [ADDR_W-1:2] acc_addr,
    input  logic [      31:0] acc_wdata,
    input  logic [       3:0] acc_strb,
    input  logic              test_mode,
    output logic [      31:0] acc_rdata,

    // response, from each master's own address and data
    input  logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input  logic [MASTERS-1:0]             master_write,
    input  logic [MASTERS-1:0][      31:0] master_wdata,
    input  logic [MASTERS-1:0][       3:0] master_strb,
    output logic [MASTERS-1:0]             master_hit,
    output logic [MASTERS-1:0]             master_error,

    // units
    cbr_cam_if.user    lk_0,
    cbr_cam_if.user    lk_1,
    cbr_pe_if.issuer   pe_0,
    cbr_pe_if.issuer   pe_1,
    cbr_bank_if.client raw_0,
    cbr_bank_if.client raw_1,
    cbr_rec_if.issuer  rec_0,
    cbr_rec_if.issuer  rec_1,

    // state and interrupt events
    output logic [NUM_BANKS-1:0] bank_ready,
    output logic [NUM_BANKS-1:0] engine_busy,
    output logic [NUM_BANKS-1:0] rec_busy,
    output logic                 raw_busy,
    output logic [NUM_BANKS-1:0] pe_done_event,
    output logic [NUM_BANKS-1:0] pe_error_event,
    output logic [NUM_BANKS-1:0] rec_done_event,
    output logic [NUM_BANKS-1:0] rec_error_event,

    // logical command taken by the engine, and repair candidates
    output logic   [NUM_BANKS-1:0]              pe_active,
    output logic   [NUM_BANKS-1:0][LSECT_W-1:0] pe_lsect,
    output logic   [NUM_BANKS-1:0]              pe_cand_event,
    output pe_op_e [NUM_BANKS-1:0]              pe_cand_op,
    output logic   [NUM_BANKS-1:0][ LINE_W-1:0] pe_cand_line,
    output line_t  [NUM_BANKS-1:0]              pe_cand_data,
    output line_t  [NUM_BANKS-1:0]              pe_cand_data_hi,

    // sector under relocation
    input logic [NUM_BANKS-1:0] repair_hold,
    input logic [  LSECT_W-1:0] repair_hold_lsect,

    // trim table in use, for the store
    input logic [NUM_BANKS-1:0] trim_table_valid,
    input logic [NUM_BANKS-1:0] trim_rules_ok
);

  // ---------------------------------------------------------------------------
  // Shared bank state
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] rec_flag_error;

  assign bank_ready[0]     = rec_0.ready;
  assign bank_ready[1]     = rec_1.ready;
  assign rec_busy[0]       = rec_0.busy;
  assign rec_busy[1]       = rec_1.busy;
  assign rec_flag_error[0] = rec_0.rec_error;
  assign rec_flag_error[1] = rec_1.rec_error;

  // ---------------------------------------------------------------------------
  // Program and erase slots
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0] pe_hit;
  logic [       31:0] pe_rdata;
  logic [MASTERS-1:0] pe_error;

  cbr_reg_pe #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_pe (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_valid        (acc_valid),
      .acc_write        (acc_write),
      .acc_addr         (acc_addr),
      .acc_wdata        (acc_wdata),
      .acc_strb         (acc_strb),
      .test_mode        (test_mode),
      .acc_rdata        (pe_rdata),
      .master_addr      (master_addr),
      .master_write     (master_write),
      .master_wdata     (master_wdata),
      .master_strb      (master_strb),
      .master_hit       (pe_hit),
      .master_error     (pe_error),
      .lk_0             (lk_0),
      .lk_1             (lk_1),
      .pe_0             (pe_0),
      .pe_1             (pe_1),
      .bank_ready       (bank_ready),
      .rec_busy         (rec_busy),
      .rec_flag_error   (rec_flag_error),
      .engine_busy      (engine_busy),
      .pe_done_event    (pe_done_event),
      .pe_error_event   (pe_error_event),
      .pe_active        (pe_active),
      .pe_lsect         (pe_lsect),
      .pe_cand_event    (pe_cand_event),
      .pe_cand_op       (pe_cand_op),
      .pe_cand_line     (pe_cand_line),
      .pe_cand_data     (pe_cand_data),
      .pe_cand_data_hi  (pe_cand_data_hi),
      .repair_hold      (repair_hold),
      .repair_hold_lsect(repair_hold_lsect)
  );

  // ---------------------------------------------------------------------------
  // Raw read
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0] raw_hit;
  logic [       31:0] raw_rdata;
  logic [MASTERS-1:0] raw_error;

  cbr_reg_raw #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_raw (
      .clk         (clk),
      .rst_n       (rst_n),
      .acc_valid   (acc_valid),
      .acc_write   (acc_write),
      .acc_addr    (acc_addr),
      .acc_wdata   (acc_wdata),
      .acc_strb    (acc_strb),
      .test_mode   (test_mode),
      .acc_rdata   (raw_rdata),
      .master_addr (master_addr),
      .master_write(master_write),
      .master_wdata(master_wdata),
      .master_strb (master_strb),
      .master_hit  (raw_hit),
      .master_error(raw_error),
      .raw_0       (raw_0),
      .raw_1       (raw_1),
      .bank_ready  (bank_ready),
      .raw_busy    (raw_busy)
  );

  // ---------------------------------------------------------------------------
  // Record write
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0] rec_hit;
  logic [       31:0] rec_rdata;
  logic [MASTERS-1:0] rec_error;

  cbr_reg_rec #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_rec (
      .clk             (clk),
      .rst_n           (rst_n),
      .acc_valid       (acc_valid),
      .acc_write       (acc_write),
      .acc_addr        (acc_addr),
      .acc_wdata       (acc_wdata),
      .acc_strb        (acc_strb),
      .test_mode       (test_mode),
      .acc_rdata       (rec_rdata),
      .master_addr     (master_addr),
      .master_write    (master_write),
      .master_wdata    (master_wdata),
      .master_strb     (master_strb),
      .master_hit      (rec_hit),
      .master_error    (rec_error),
      .rec_0           (rec_0),
      .rec_1           (rec_1),
      .bank_ready      (bank_ready),
      .rec_busy        (rec_busy),
      .rec_flag_error  (rec_flag_error),
      .repair_hold     (repair_hold),
      .trim_table_valid(trim_table_valid),
      .trim_rules_ok   (trim_rules_ok),
      .rec_done_event  (rec_done_event),
      .rec_error_event (rec_error_event)
  );

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  assign acc_rdata    = pe_rdata | raw_rdata | rec_rdata;
  assign master_hit   = pe_hit | raw_hit | rec_hit;
  assign master_error = pe_error | raw_error | rec_error;

endmodule
