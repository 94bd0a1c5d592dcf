// =============================================================================
// cbr_apb_regs.sv : APB4 register block with its register units
// =============================================================================

module cbr_apb_regs
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // APB4
    input  logic        psel,
    input  logic        penable,
    // PPROT and the byte offset of PADDR are ignored
    /* verilator lint_off UNUSEDSIGNAL */
    input  logic [11:0] paddr,
    input  logic        pwrite,
    input  logic [31:0] pwdata,
    input  logic [ 3:0] pstrb,
    input  logic [ 2:0] pprot,
    /* verilator lint_on UNUSEDSIGNAL */
    output logic        pready,
    output logic [31:0] prdata,
    output logic        pslverr,

    // configuration
    output cfg_t cfg,

    // remap CAM
          cbr_cam_if.user                                lk_0,
          cbr_cam_if.user                                lk_1,
    input logic           [CAM_ENTRIES-1:0]              cam_act_valid,
    input logic           [CAM_ENTRIES-1:0][LSECT_W-1:0] cam_act_lsect,

    // commands
    cbr_pe_if.issuer pe_0,
    cbr_pe_if.issuer pe_1,
    cbr_bank_if.client raw_0,
    cbr_bank_if.client raw_1,
    cbr_rec_if.issuer rec_0,
    cbr_rec_if.issuer rec_1,
    cbr_bist_if.issuer bist,
    cbr_repair_if.issuer repair,

    // host ECC and settle events
    cbr_hostlog_if.regs hostlog,

    // second master, from the register bridge
    cbr_regbus_if.regs bridge,

    // temperature trim
    cbr_trim_reg_if.regs trim,

    // read-disturb counters and refresh queues
    cbr_disturb_if.regs   disturb_0,
    cbr_disturb_if.regs   disturb_1,
    cbr_disturb_if.issuer refresh_0,
    cbr_disturb_if.issuer refresh_1,

    output logic irq
);

  localparam int unsigned ADDR_W = 12;
  localparam int unsigned MASTERS = 2;
  localparam int unsigned STATUS_W = 12;

  // ---------------------------------------------------------------------------
  // Interrupt sources
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_W = 16;
  localparam int unsigned IRQ_ECC_CORR = 0;
  localparam int unsigned IRQ_ECC_UNCORR = 1;
  localparam int unsigned IRQ_PE_DONE = 2;
  localparam int unsigned IRQ_PE_ERROR = 3;
  localparam int unsigned IRQ_SCAN_DONE = 4;
  localparam int unsigned IRQ_WEAK_SECTOR = 5;
  localparam int unsigned IRQ_REPAIR_DONE = 6;
  localparam int unsigned IRQ_REPAIR_FAILED = 7;
  localparam int unsigned IRQ_RECORD_DONE = 8;
  localparam int unsigned IRQ_RECORD_ERROR = 9;
  localparam int unsigned IRQ_PATROL_DONE = 10;
  localparam int unsigned IRQ_HOST_SETTLE = 11;
  localparam int unsigned IRQ_TRIM_STALE = 12;
  localparam int unsigned IRQ_TRIM_CLAMP = 13;
  localparam int unsigned IRQ_REFRESH_DONE = 14;
  localparam int unsigned IRQ_REFRESH_FAILED = 15;

  // ---------------------------------------------------------------------------
  // Access port
  // ---------------------------------------------------------------------------
  logic                            apb_access;
  logic                            bridge_access;
  logic                            apb_write_access;
  logic                            bridge_write_access;
  logic [ MASTERS-1:0][ADDR_W-1:2] master_addr;
  logic [ MASTERS-1:0]             master_write;
  logic [ MASTERS-1:0]             master_key;
  logic [ MASTERS-1:0][      31:0] master_wdata;
  logic [ MASTERS-1:0][       3:0] master_strb;
  logic                            acc_valid;
  logic                            acc_write;
  logic [        31:0]             acc_wdata;
  logic [         3:0]             acc_strb;
  logic [  ADDR_W-1:2]             cmd_addr;
  logic [  ADDR_W-1:2]             scan_addr;
  logic [  ADDR_W-1:2]             repair_addr;
  logic [  ADDR_W-1:2]             patrol_addr;
  logic [  ADDR_W-1:2]             trim_addr;
  logic [ MASTERS-1:0]             local_hit;
  logic [ MASTERS-1:0][      31:0] local_rdata;
  logic [ MASTERS-1:0]             local_error;
  logic [ MASTERS-1:0]             unit_hit;
  logic [        31:0]             unit_rdata;
  logic [ MASTERS-1:0]             unit_error;
  logic [        31:0]             log_rdata;
  logic [STATUS_W-1:0]             status_word;

  cbr_reg_port #(
      .ADDR_W  (ADDR_W),
      .STATUS_W(STATUS_W),
      .MASTERS (MASTERS)
  ) u_port (
      .clk                (clk),
      .rst_n              (rst_n),
      .psel               (psel),
      .penable            (penable),
      .paddr              (paddr[ADDR_W-1:2]),
      .pwrite             (pwrite),
      .pwdata             (pwdata),
      .pstrb              (pstrb),
      .pready             (pready),
      .prdata             (prdata),
      .pslverr            (pslverr),
      .bridge             (bridge),
      .status_word        (status_word),
      .apb_access         (apb_access),
      .bridge_access      (bridge_access),
      .apb_write_access   (apb_write_access),
      .bridge_write_access(bridge_write_access),
      .master_addr        (master_addr),
      .master_write       (master_write),
      .master_key         (master_key),
      .master_wdata       (master_wdata),
      .master_strb        (master_strb),
      .acc_valid          (acc_valid),
      .acc_write          (acc_write),
      .acc_wdata          (acc_wdata),
      .acc_strb           (acc_strb),
      .cmd_addr           (cmd_addr),
      .scan_addr          (scan_addr),
      .repair_addr        (repair_addr),
      .patrol_addr        (patrol_addr),
      .trim_addr          (trim_addr),
      .local_hit          (local_hit),
      .local_rdata        (local_rdata),
      .local_error        (local_error),
      .unit_hit           (unit_hit),
      .unit_rdata         (unit_rdata),
      .unit_error         (unit_error),
      .log_rdata          (log_rdata)
  );

  // ---------------------------------------------------------------------------
  // Identity, test mode and configuration
  // ---------------------------------------------------------------------------
  logic                     test_mode;
  logic                     test_lock;
  logic [MASTERS-1:0]       cfg_hit;
  logic [MASTERS-1:0][31:0] cfg_rdata;
  logic [MASTERS-1:0]       cfg_error;

  cbr_reg_cfg #(
      .ADDR_W  (ADDR_W),
      .STATUS_W(STATUS_W),
      .MASTERS (MASTERS)
  ) u_cfg (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_access         (apb_access),
      .bridge_access      (bridge_access),
      .apb_write_access   (apb_write_access),
      .bridge_write_access(bridge_write_access),
      .master_addr        (master_addr),
      .master_write       (master_write),
      .master_key         (master_key),
      .master_wdata       (master_wdata),
      .master_strb        (master_strb),
      .acc_wdata          (acc_wdata),
      .acc_strb           (acc_strb),
      .local_hit          (cfg_hit),
      .local_rdata        (cfg_rdata),
      .local_error        (cfg_error),
      .cfg                (cfg),
      .nominal_write      (trim.nominal_write),
      .pv_offset_write    (trim.pv_offset_write),
      .ev_offset_write    (trim.ev_offset_write),
      .test_mode          (test_mode),
      .test_lock          (test_lock),
      .status_word        (status_word),
      .cam_act_valid      (cam_act_valid),
      .cam_act_lsect      (cam_act_lsect)
  );

  // ---------------------------------------------------------------------------
  // Command registers
  // ---------------------------------------------------------------------------
  logic   [  MASTERS-1:0]              cmd_hit;
  logic   [         31:0]              cmd_rdata;
  logic   [  MASTERS-1:0]              cmd_error;
  logic   [NUM_BANKS-1:0]              bank_ready;
  logic   [NUM_BANKS-1:0]              engine_busy;
  logic   [NUM_BANKS-1:0]              rec_busy;
  logic                                raw_busy;
  logic   [NUM_BANKS-1:0]              pe_done_event;
  logic   [NUM_BANKS-1:0]              pe_error_event;
  logic   [NUM_BANKS-1:0]              rec_done_event;
  logic   [NUM_BANKS-1:0]              rec_error_event;
  logic   [NUM_BANKS-1:0]              rec_flag_error;
  logic   [NUM_BANKS-1:0]              repair_hold;
  logic   [  LSECT_W-1:0]              repair_hold_lsect;

  logic   [NUM_BANKS-1:0]              pe_cand_event;
  pe_op_e [NUM_BANKS-1:0]              pe_cand_op;
  logic   [NUM_BANKS-1:0]              pe_active;
  logic   [NUM_BANKS-1:0][LSECT_W-1:0] pe_lsect;
  logic   [NUM_BANKS-1:0][ LINE_W-1:0] pe_cand_line;
  line_t  [NUM_BANKS-1:0]              pe_cand_data;
  line_t  [NUM_BANKS-1:0]              pe_cand_data_hi;

  assign rec_flag_error[0] = rec_0.rec_error;
  assign rec_flag_error[1] = rec_1.rec_error;

  // mode in use of each bank, fixed from boot to reset
  ecc_mode_e [NUM_BANKS-1:0] bank_mode;

  assign bank_mode[0] = rec_0.mode_use;
  assign bank_mode[1] = rec_1.mode_use;

  cbr_reg_cmd #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_valid        (acc_valid),
      .acc_write        (acc_write),
      .acc_addr         (cmd_addr),
      .acc_wdata        (acc_wdata),
      .acc_strb         (acc_strb),
      .test_mode        (test_mode),
      .acc_rdata        (cmd_rdata),
      .master_addr      (master_addr),
      .master_write     (master_write),
      .master_wdata     (master_wdata),
      .master_strb      (master_strb),
      .master_hit       (cmd_hit),
      .master_error     (cmd_error),
      .lk_0             (lk_0),
      .lk_1             (lk_1),
      .pe_0             (pe_0),
      .pe_1             (pe_1),
      .raw_0            (raw_0),
      .raw_1            (raw_1),
      .rec_0            (rec_0),
      .rec_1            (rec_1),
      .bank_ready       (bank_ready),
      .engine_busy      (engine_busy),
      .rec_busy         (rec_busy),
      .raw_busy         (raw_busy),
      .pe_done_event    (pe_done_event),
      .pe_error_event   (pe_error_event),
      .rec_done_event   (rec_done_event),
      .rec_error_event  (rec_error_event),
      .pe_cand_event    (pe_cand_event),
      .pe_cand_op       (pe_cand_op),
      .pe_active        (pe_active),
      .pe_lsect         (pe_lsect),
      .pe_cand_line     (pe_cand_line),
      .pe_cand_data     (pe_cand_data),
      .pe_cand_data_hi  (pe_cand_data_hi),
      .repair_hold      (repair_hold),
      .repair_hold_lsect(repair_hold_lsect),
      .trim_table_valid (trim.table_valid),
      .trim_rules_ok    (trim.table_ok)
  );

  // ---------------------------------------------------------------------------
  // Margin scan registers
  // ---------------------------------------------------------------------------
  logic [  MASTERS-1:0] scan_hit;
  logic [         31:0] scan_rdata;
  logic [  MASTERS-1:0] scan_error;
  logic                 scan_done_event;
  logic                 scan_weak_event;
  logic [NUM_BANKS-1:0] scan_cand_event;
  logic                 scan_cand_weak;
  logic [  LSECT_W-1:0] scan_cand_lsect;
  logic                 scan_done_clear;

  cbr_patrol_if patrol_scan ();

  cbr_reg_scan #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_scan (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_write_access   (apb_write_access),
      .bridge_write_access(bridge_write_access),
      .master_addr        (master_addr),
      .master_write       (master_write),
      .master_wdata       (master_wdata),
      .master_strb        (master_strb),
      .acc_valid          (acc_valid),
      .acc_write          (acc_write),
      .acc_addr           (scan_addr),
      .acc_wdata          (acc_wdata),
      .acc_strb           (acc_strb),
      .test_mode          (test_mode),
      .bank_ready         (bank_ready),
      .repair_hold        (repair_hold),
      .repair_hold_lsect  (repair_hold_lsect),
      .acc_rdata          (scan_rdata),
      .master_hit         (scan_hit),
      .master_error       (scan_error),
      .log_rdata          (log_rdata),
      .bist               (bist),
      .patrol             (patrol_scan),
      .scan_done_clear    (scan_done_clear),
      .scan_done_event    (scan_done_event),
      .scan_weak_event    (scan_weak_event),
      .cand_event         (scan_cand_event),
      .cand_weak          (scan_cand_weak),
      .cand_lsect         (scan_cand_lsect)
  );

  // ---------------------------------------------------------------------------
  // Repair registers and candidates
  // ---------------------------------------------------------------------------
  logic [  MASTERS-1:0]              repair_hit;
  logic [         31:0]              repair_rdata;
  logic [  MASTERS-1:0]              repair_error;
  logic                              repair_busy;
  logic                              repair_done_event;
  logic                              repair_failed_event;

  logic [NUM_BANKS-1:0]              cand_valid;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect;

  logic                              auto_refresh;
  logic                              refresh_busy;
  logic                              refresh_clear;
  logic                              refresh_end;
  logic                              refresh_done_event;
  logic                              refresh_failed_event;
  logic [   BANK_W-1:0]              refresh_bank;
  logic                              refresh_auto;

  cbr_reg_repair #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_repair (
      .clk                 (clk),
      .rst_n               (rst_n),
      .apb_write_access    (apb_write_access),
      .bridge_write_access (bridge_write_access),
      .master_addr         (master_addr),
      .master_write        (master_write),
      .master_wdata        (master_wdata),
      .master_strb         (master_strb),
      .acc_valid           (acc_valid),
      .acc_write           (acc_write),
      .acc_addr            (repair_addr),
      .acc_wdata           (acc_wdata),
      .acc_strb            (acc_strb),
      .acc_rdata           (repair_rdata),
      .master_hit          (repair_hit),
      .master_error        (repair_error),
      .bank_ready          (bank_ready),
      .rec_busy            (rec_busy),
      .rec_flag_error      (rec_flag_error),
      .bank_mode           (bank_mode),
      .pe_cand_event       (pe_cand_event),
      .pe_cand_op          (pe_cand_op),
      .pe_active           (pe_active),
      .pe_lsect            (pe_lsect),
      .pe_cand_line        (pe_cand_line),
      .pe_cand_data        (pe_cand_data),
      .pe_cand_data_hi     (pe_cand_data_hi),
      .scan_cand_event     (scan_cand_event),
      .scan_cand_weak      (scan_cand_weak),
      .scan_cand_lsect     (scan_cand_lsect),
      .repair              (repair),
      .auto_refresh        (auto_refresh),
      .refresh_0           (refresh_0),
      .refresh_1           (refresh_1),
      .cand_valid          (cand_valid),
      .cand_lsect          (cand_lsect),
      .hold                (repair_hold),
      .hold_lsect          (repair_hold_lsect),
      .repair_busy         (repair_busy),
      .repair_done_event   (repair_done_event),
      .repair_failed_event (repair_failed_event),
      .refresh_busy        (refresh_busy),
      .refresh_clear       (refresh_clear),
      .refresh_end         (refresh_end),
      .refresh_done_event  (refresh_done_event),
      .refresh_failed_event(refresh_failed_event),
      .refresh_bank        (refresh_bank),
      .refresh_auto        (refresh_auto)
  );

  assign repair.cand_valid = cand_valid;
  assign repair.cand_lsect = cand_lsect;

  // ---------------------------------------------------------------------------
  // Read-disturb counters and refresh
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0]       disturb_hit;
  logic [MASTERS-1:0][31:0] disturb_rdata;
  logic [MASTERS-1:0]       disturb_error;

  cbr_reg_disturb #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_disturb (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_write_access   (apb_write_access),
      .bridge_write_access(bridge_write_access),
      .master_addr        (master_addr),
      .master_write       (master_write),
      .master_strb        (master_strb),
      .acc_wdata          (acc_wdata),
      .acc_strb           (acc_strb),
      .local_hit          (disturb_hit),
      .local_rdata        (disturb_rdata),
      .local_error        (disturb_error),
      .disturb_0          (disturb_0),
      .disturb_1          (disturb_1),
      .auto_refresh       (auto_refresh),
      .refresh_busy       (refresh_busy),
      .refresh_clear      (refresh_clear),
      .refresh_end        (refresh_end),
      .refresh_ok         (refresh_done_event),
      .refresh_bank       (refresh_bank),
      .refresh_auto       (refresh_auto),
      .result_status      (repair.status),
      .result_spare       (repair.spare),
      .result_retired     (repair.retired),
      .result_fail_line   (repair.fail_line),
      .result_lsect       (repair.result_lsect),
      .result_source      (repair.result_source)
  );

  // ---------------------------------------------------------------------------
  // Patrol
  // ---------------------------------------------------------------------------
  logic        patrol_hit;
  logic [31:0] patrol_rdata;
  logic        patrol_error;
  logic        patrol_active;
  logic        patrol_done_event;

  cbr_patrol #(
      .ADDR_W(ADDR_W)
  ) u_patrol (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_valid        (acc_valid),
      .acc_write        (acc_write),
      .acc_addr         (patrol_addr),
      .acc_wdata        (acc_wdata),
      .acc_strb         (acc_strb),
      .acc_hit          (patrol_hit),
      .acc_rdata        (patrol_rdata),
      .acc_error        (patrol_error),
      .host_access      (hostlog.access),
      .bank_ready       (bank_ready),
      .cand_valid       (cand_valid),
      .cand_lsect       (cand_lsect),
      .repair_hold      (repair_hold),
      .repair_hold_lsect(repair_hold_lsect),
      .scan             (patrol_scan),
      .active           (patrol_active),
      .round_done_event (patrol_done_event)
  );

  // ---------------------------------------------------------------------------
  // Temperature trim registers
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0]       trim_hit;
  logic [MASTERS-1:0][31:0] trim_rdata;
  logic [MASTERS-1:0]       trim_error;

  cbr_reg_trim #(
      .ADDR_W (ADDR_W),
      .MASTERS(MASTERS)
  ) u_trim (
      .clk                (clk),
      .rst_n              (rst_n),
      .apb_access         (apb_access),
      .bridge_access      (bridge_access),
      .apb_write_access   (apb_write_access),
      .bridge_write_access(bridge_write_access),
      .master_addr        (master_addr),
      .master_write       (master_write),
      .master_wdata       (master_wdata),
      .master_strb        (master_strb),
      .acc_valid          (acc_valid),
      .acc_write          (acc_write),
      .acc_addr           (trim_addr),
      .acc_wdata          (acc_wdata),
      .acc_strb           (acc_strb),
      .test_mode          (test_mode),
      .local_hit          (trim_hit),
      .local_rdata        (trim_rdata),
      .local_error        (trim_error),
      .trim               (trim)
  );

  assign trim.nominal_ref = cfg.nominal_ref;
  assign trim.pv_offset   = cfg.pv_offset;
  assign trim.ev_offset   = cfg.ev_offset;

  assign trim.wdata       = master_wdata;
  assign trim.wstrb       = master_strb;

  // ---------------------------------------------------------------------------
  // Interrupts and host logs
  // ---------------------------------------------------------------------------
  logic [  IRQ_W-1:0]       irq_event;
  logic [MASTERS-1:0]       irq_hit;
  logic [MASTERS-1:0][31:0] irq_rdata;
  logic [MASTERS-1:0]       irq_error;
  logic [  IRQ_W-1:0]       irq_clear;

  always_comb begin
    irq_event                     = '0;
    irq_event[IRQ_ECC_CORR]       = hostlog.corr_event;
    irq_event[IRQ_ECC_UNCORR]     = hostlog.uncorr_event;
    irq_event[IRQ_PE_DONE]        = |pe_done_event;
    irq_event[IRQ_PE_ERROR]       = |pe_error_event;
    irq_event[IRQ_SCAN_DONE]      = scan_done_event;
    irq_event[IRQ_WEAK_SECTOR]    = scan_weak_event;
    irq_event[IRQ_REPAIR_DONE]    = repair_done_event;
    irq_event[IRQ_REPAIR_FAILED]  = repair_failed_event;
    irq_event[IRQ_RECORD_DONE]    = |rec_done_event;
    irq_event[IRQ_RECORD_ERROR]   = |rec_error_event;
    irq_event[IRQ_PATROL_DONE]    = patrol_done_event;
    irq_event[IRQ_HOST_SETTLE]    = hostlog.settle_event;
    irq_event[IRQ_TRIM_STALE]     = trim.stale_event;
    irq_event[IRQ_TRIM_CLAMP]     = trim.clamp_event;
    irq_event[IRQ_REFRESH_DONE]   = refresh_done_event;
    irq_event[IRQ_REFRESH_FAILED] = refresh_failed_event;
  end

  cbr_reg_irq #(
      .ADDR_W (ADDR_W),
      .IRQ_W  (IRQ_W),
      .MASTERS(MASTERS)
  ) u_irq (
      .clk          (clk),
      .rst_n        (rst_n),
      .apb_access   (apb_access),
      .bridge_access(bridge_access),
      .master_addr  (master_addr),
      .master_write (master_write),
      .acc_wdata    (acc_wdata),
      .acc_strb     (acc_strb),
      .local_hit    (irq_hit),
      .local_rdata  (irq_rdata),
      .local_error  (irq_error),
      .hostlog      (hostlog),
      .irq_event    (irq_event),
      .irq_clear    (irq_clear),
      .irq          (irq)
  );

  // ---------------------------------------------------------------------------
  // Status and responses
  // ---------------------------------------------------------------------------
  assign status_word[1:0] = bank_ready;
  assign status_word[3:2] = engine_busy;
  assign status_word[5:4] = rec_busy;
  assign status_word[6]   = raw_busy;
  assign status_word[7]   = repair_busy;
  assign status_word[8]   = test_mode;
  assign status_word[9]   = test_lock;
  assign status_word[10]  = bist.busy;
  assign status_word[11]  = patrol_active;

  assign local_hit   = cfg_hit | irq_hit | trim_hit | disturb_hit;
  assign local_rdata = cfg_rdata | irq_rdata | trim_rdata | disturb_rdata;
  assign local_error = cfg_error | irq_error | trim_error | disturb_error;

  assign unit_hit    = cmd_hit | scan_hit | repair_hit | {MASTERS{patrol_hit}};
  assign unit_rdata  = cmd_rdata | scan_rdata | repair_rdata | patrol_rdata;
  assign unit_error  = cmd_error | scan_error | repair_error | {MASTERS{patrol_error}};

  // a write of 1 to IRQ_RAW.SCAN_DONE releases held scan results
  assign scan_done_clear = irq_clear[IRQ_SCAN_DONE];

endmodule
