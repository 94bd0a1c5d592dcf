// =============================================================================
// cbr_apb_regs.sv : APB4 register block with test lock and interrupts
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

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned ADDR_W = 12;
  localparam logic [31:0] ID_VALUE = 32'hC0BA_0001;
  localparam logic [31:0] TEST_KEY = 32'h7E57_C0DE;

  localparam logic [6:0] GLOBAL_WINDOW = 7'b0000000;  // 0x000 to 0x01f
  localparam logic [2:0] ID_INDEX = 3'd0;
  localparam logic [2:0] STATUS_INDEX = 3'd1;
  localparam logic [2:0] TEST_CTRL_INDEX = 3'd2;
  localparam logic [2:0] TEST_LOCK_INDEX = 3'd3;
  localparam logic [2:0] IRQ_RAW_INDEX = 3'd4;
  localparam logic [2:0] IRQ_EN_INDEX = 3'd5;
  localparam logic [2:0] IRQ_STATUS_INDEX = 3'd6;

  localparam logic [5:0] CFG_WINDOW = 6'b000001;  // 0x040 to 0x07f
  localparam logic [3:0] CFG_RD_WAIT_INDEX = 4'd0;
  localparam logic [3:0] CFG_NOMINAL_REF_INDEX = 4'd1;
  localparam logic [3:0] CFG_PV_OFFSET_INDEX = 4'd2;
  localparam logic [3:0] CFG_EV_OFFSET_INDEX = 4'd3;
  localparam logic [3:0] CFG_SETTLE_MIN_INDEX = 4'd4;
  localparam logic [3:0] CFG_SETTLE_TIMEOUT_INDEX = 4'd5;
  localparam logic [3:0] CFG_HV_TIMEOUT_INDEX = 4'd6;
  localparam logic [3:0] CFG_SUSPEND_CYCLES_INDEX = 4'd7;
  localparam logic [3:0] CFG_RESUME_MIN_INDEX = 4'd8;
  localparam logic [3:0] CFG_PREEMPT_LIMIT_INDEX = 4'd9;
  localparam logic [3:0] CFG_PROG_PULSE_INDEX = 4'd10;
  localparam logic [3:0] CFG_ERASE_PULSE_INDEX = 4'd11;
  localparam logic [3:0] CFG_PROG_MAX_PULSES_INDEX = 4'd12;
  localparam logic [3:0] CFG_ERASE_MAX_PULSES_INDEX = 4'd13;

  localparam logic [6:0] ECC_WINDOW = 7'b0000100;  // 0x080 to 0x09f
  localparam logic [2:0] ECC_CORR_COUNT_INDEX = 3'd0;
  localparam logic [2:0] ECC_CORR_ADDR_INDEX = 3'd1;
  localparam logic [2:0] ECC_UNCORR_COUNT_INDEX = 3'd2;
  localparam logic [2:0] ECC_UNCORR_ADDR_INDEX = 3'd3;
  localparam logic [2:0] ECC_UNCORR_SYND_INDEX = 3'd4;
  localparam logic [2:0] SETTLE_ERR_COUNT_INDEX = 3'd5;
  localparam logic [2:0] SETTLE_ERR_ADDR_INDEX = 3'd6;

  localparam logic [5:0] CAM_WINDOW = 6'b010000;  // 0x400 to 0x43f

  localparam int unsigned CAM_VALID_BIT = 31;
  localparam int unsigned ECC_COUNT_W = 16;
  localparam int unsigned STATUS_W = 12;

  // ---------------------------------------------------------------------------
  // Interrupt sources
  // ---------------------------------------------------------------------------
  localparam int unsigned IRQ_W = 14;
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

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Access port
  // ---------------------------------------------------------------------------
  // Every master presents one request to this port, and the request is decoded,
  // checked and stored in its own cycle. APB requests in its setup phase, so
  // the registered response is on the bus in the access phase. The bridge gets
  // the port in cycles without an APB setup phase. APB has at most one setup
  // phase in two cycles, so a waiting bridge request is taken in the next one.
  logic              acc_valid;
  logic              acc_write;
  logic [ADDR_W-1:2] acc_addr;
  logic [      31:0] acc_wdata;
  logic [       3:0] acc_strb;
  logic              acc_hit;
  logic [      31:0] acc_rdata;
  logic              acc_error;
  logic              acc_store;

  logic              apb_setup;
  logic              bridge_take;

  assign apb_setup        = psel && !penable;
  assign bridge_take      = rst_n && bridge.req_valid && !apb_setup;
  assign bridge.req_ready = bridge_take;

  // The APB select arrives late and drives about a hundred multiplexers.
  // The copies of the address and the data take it from different terms, so
  // that each net carries a part of the load. The terms differ only when no
  // bridge request is taken and there is no APB setup phase.
  logic              addr_from_bridge;
  logic              cmd_addr_from_bridge;
  logic              scan_addr_from_bridge;
  logic              patrol_addr_from_bridge;
  logic              data_from_bridge;
  logic [ADDR_W-1:2] cmd_addr;
  logic [ADDR_W-1:2] scan_addr;
  logic [ADDR_W-1:2] patrol_addr;
  logic [       3:0] apb_strb;
  logic [       3:0] bridge_strb;

  assign addr_from_bridge        = bridge_take;
  assign cmd_addr_from_bridge    = rst_n && !apb_setup;
  assign scan_addr_from_bridge   = !apb_setup;
  assign patrol_addr_from_bridge = !(apb_setup || (!rst_n && !bridge.req_valid));
  assign data_from_bridge        = bridge.req_valid && !apb_setup;
  assign apb_strb                = pwrite ? pstrb : 4'b0000;
  assign bridge_strb             = {4{bridge.req_write}};

  assign acc_valid               = apb_setup || (rst_n && bridge.req_valid);
  assign acc_write               = apb_setup ? pwrite : bridge.req_write;
  assign acc_addr                = addr_from_bridge ? bridge.req_addr : paddr[ADDR_W-1:2];
  assign cmd_addr                = cmd_addr_from_bridge ? bridge.req_addr : paddr[ADDR_W-1:2];
  assign scan_addr               = scan_addr_from_bridge ? bridge.req_addr : paddr[ADDR_W-1:2];
  assign patrol_addr             = patrol_addr_from_bridge ? bridge.req_addr : paddr[ADDR_W-1:2];
  assign acc_wdata               = data_from_bridge ? bridge.req_wdata : pwdata;
  assign acc_strb                = data_from_bridge ? bridge_strb : apb_strb;

  // APB response
  logic [31:0] response_rdata;
  logic        response_error;
  logic [31:0] log_rdata;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready         <= 1'b0;
      response_rdata <= '0;
      response_error <= 1'b0;
      pslverr        <= 1'b0;
    end else begin
      pready  <= 1'b1;
      pslverr <= apb_setup && acc_error;
      if (apb_setup && !pwrite) begin
        response_rdata <= acc_rdata;
        response_error <= acc_error;
      end
    end
  end

  // bridge response
  logic        bridge_responding;
  logic [31:0] bridge_rdata;
  logic        bridge_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bridge_responding <= 1'b0;
      bridge_rdata      <= '0;
      bridge_error      <= 1'b0;
    end else begin
      bridge_responding <= bridge_take;
      // The bridge reads the response only with rsp_valid, so it is taken in
      // every cycle and the late take stays off the read data.
      bridge_rdata      <= bridge.req_write ? '0 : acc_rdata;
      bridge_error      <= acc_error;
    end
  end

  assign bridge.rsp_valid = bridge_responding;
  // A refused read returns 0. The error masks the stored word at the output,
  // which keeps the error tree off the read data flops.
  assign bridge.rsp_rdata = bridge_error ? '0 : bridge_rdata | (bridge_responding ? log_rdata : '0);
  assign bridge.rsp_error = bridge_error;

  // Step log words are zero outside the cycle after a log read. The cycle
  // after a bridge take is never an APB access phase, and its log word is
  // kept off PRDATA. A refused read shows 0 until the next read, as the
  // bridge response does.
  assign prdata = response_error ? '0 : response_rdata | (bridge_responding ? '0 : log_rdata);

  // ---------------------------------------------------------------------------
  // Command registers
  // ---------------------------------------------------------------------------
  logic                                test_mode;
  logic                                test_lock;
  logic                                cmd_hit;
  logic   [         31:0]              cmd_rdata;
  logic                                cmd_error;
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

  assign rec_flag_error[0] = rec_0.rec_error;
  assign rec_flag_error[1] = rec_1.rec_error;

  cbr_reg_cmd #(
      .ADDR_W(ADDR_W)
  ) u_cmd (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_valid        (acc_valid),
      .acc_write        (acc_write),
      .acc_addr         (cmd_addr),
      .acc_wdata        (acc_wdata),
      .acc_strb         (acc_strb),
      .test_mode        (test_mode),
      .acc_hit          (cmd_hit),
      .acc_rdata        (cmd_rdata),
      .acc_error        (cmd_error),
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
      .repair_hold      (repair_hold),
      .repair_hold_lsect(repair_hold_lsect),
      .trim_table_valid (trim.table_valid),
      .trim_rules_ok    (trim.table_ok)
  );

  // ---------------------------------------------------------------------------
  // Margin scan registers
  // ---------------------------------------------------------------------------
  logic                 scan_hit;
  logic [         31:0] scan_rdata;
  logic                 scan_error;
  logic                 scan_done_event;
  logic                 scan_weak_event;
  logic [NUM_BANKS-1:0] scan_cand_event;
  logic                 scan_cand_weak;
  logic [  LSECT_W-1:0] scan_cand_lsect;
  logic                 scan_done_clear;

  cbr_patrol_if patrol_scan ();

  cbr_reg_scan #(
      .ADDR_W(ADDR_W)
  ) u_scan (
      .clk              (clk),
      .rst_n            (rst_n),
      .acc_valid        (acc_valid),
      .acc_write        (acc_write),
      .acc_addr         (scan_addr),
      .acc_wdata        (acc_wdata),
      .acc_strb         (acc_strb),
      .test_mode        (test_mode),
      .bank_ready       (bank_ready),
      .repair_hold      (repair_hold),
      .repair_hold_lsect(repair_hold_lsect),
      .acc_hit          (scan_hit),
      .acc_rdata        (scan_rdata),
      .acc_error        (scan_error),
      .log_rdata        (log_rdata),
      .bist             (bist),
      .patrol           (patrol_scan),
      .scan_done_clear  (scan_done_clear),
      .scan_done_event  (scan_done_event),
      .scan_weak_event  (scan_weak_event),
      .cand_event       (scan_cand_event),
      .cand_weak        (scan_cand_weak),
      .cand_lsect       (scan_cand_lsect)
  );

  // ---------------------------------------------------------------------------
  // Repair registers and candidates
  // ---------------------------------------------------------------------------
  logic                              repair_hit;
  logic [         31:0]              repair_rdata;
  logic                              repair_error;
  logic                              repair_busy;
  logic                              repair_done_event;
  logic                              repair_failed_event;

  logic [NUM_BANKS-1:0]              cand_valid;
  logic [NUM_BANKS-1:0][LSECT_W-1:0] cand_lsect;

  cbr_reg_repair #(
      .ADDR_W(ADDR_W)
  ) u_repair (
      .clk                (clk),
      .rst_n              (rst_n),
      .acc_valid          (acc_valid),
      .acc_write          (acc_write),
      .acc_addr           (scan_addr),
      .acc_wdata          (acc_wdata),
      .acc_strb           (acc_strb),
      .acc_hit            (repair_hit),
      .acc_rdata          (repair_rdata),
      .acc_error          (repair_error),
      .bank_ready         (bank_ready),
      .rec_busy           (rec_busy),
      .rec_flag_error     (rec_flag_error),
      .pe_cand_event      (pe_cand_event),
      .pe_cand_op         (pe_cand_op),
      .pe_active          (pe_active),
      .pe_lsect           (pe_lsect),
      .pe_cand_line       (pe_cand_line),
      .pe_cand_data       (pe_cand_data),
      .scan_cand_event    (scan_cand_event),
      .scan_cand_weak     (scan_cand_weak),
      .scan_cand_lsect    (scan_cand_lsect),
      .repair             (repair),
      .cand_valid         (cand_valid),
      .cand_lsect         (cand_lsect),
      .hold               (repair_hold),
      .hold_lsect         (repair_hold_lsect),
      .repair_busy        (repair_busy),
      .repair_done_event  (repair_done_event),
      .repair_failed_event(repair_failed_event)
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
  logic        trim_hit;
  logic [31:0] trim_rdata;
  logic        trim_error;

  cbr_reg_trim #(
      .ADDR_W(ADDR_W)
  ) u_trim (
      .clk      (clk),
      .rst_n    (rst_n),
      .acc_valid(acc_valid),
      .acc_write(acc_write),
      .acc_addr (patrol_addr),
      .acc_wdata(acc_wdata),
      .acc_strb (acc_strb),
      .test_mode(test_mode),
      .acc_hit  (trim_hit),
      .acc_rdata(trim_rdata),
      .acc_error(trim_error),
      .trim     (trim)
  );

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic       global_window_hit;
  logic [2:0] global_index;
  logic       cfg_window_hit;
  logic [3:0] cfg_index;
  logic       ecc_window_hit;
  logic [2:0] ecc_index;
  logic       cam_window_hit;
  logic [3:0] cam_index;

  assign global_window_hit = acc_addr[11:5] == GLOBAL_WINDOW;
  assign global_index      = acc_addr[4:2];
  assign cfg_window_hit    = acc_addr[11:6] == CFG_WINDOW;
  assign cfg_index         = acc_addr[5:2];
  assign ecc_window_hit    = acc_addr[11:5] == ECC_WINDOW;
  assign ecc_index         = acc_addr[4:2];
  assign cam_window_hit    = acc_addr[11:6] == CAM_WINDOW;
  assign cam_index         = acc_addr[5:2];

  logic        global_write;
  logic        cfg_write;
  logic        ecc_write;
  logic        key_refused;

  logic        local_hit;
  logic [31:0] local_rdata;
  logic        local_read_only;

  // Stores of the local windows see only their own refusals, since no other
  // unit decodes these addresses. This keeps the error trees of the other
  // units out of the store path behind the late APB select.
  assign acc_store    = acc_valid && acc_write && local_hit && !local_read_only && !key_refused;
  assign global_write = acc_store && global_window_hit;
  assign cfg_write    = acc_store && cfg_window_hit;


  // ---------------------------------------------------------------------------
  // Test mode and lock
  // ---------------------------------------------------------------------------
  logic key_written;
  logic apb_key;
  logic bridge_key;
  logic key_data;

  // The key is compared on each master's data before the port multiplexer.
  assign apb_key = pwrite && pstrb == 4'b1111 && pwdata == TEST_KEY;
  assign bridge_key = bridge.req_write && bridge.req_wdata == TEST_KEY;
  assign key_data = data_from_bridge ? bridge_key : apb_key;
  assign key_written = acc_valid && acc_write && global_window_hit &&
                       global_index == TEST_CTRL_INDEX && key_data;
  assign key_refused = key_written && test_lock;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_mode <= 1'b0;
      test_lock <= 1'b0;
    end else if (global_write) begin
      if (global_index == TEST_CTRL_INDEX && |acc_strb) begin
        test_mode <= key_written;
      end
      if (global_index == TEST_LOCK_INDEX && acc_strb[0] && acc_wdata[0]) begin
        test_lock <= 1'b1;
        test_mode <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // The merged words are full bus words, and only the bits of each field are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [31:0] irq_en_merged;
  logic [31:0] irq_clear_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [31:0] cfg_word;

  always_comb begin
    cfg_word = '0;
    case (cfg_index)
      CFG_RD_WAIT_INDEX:          cfg_word[RD_WAIT_W-1:0] = cfg.rd_wait;
      CFG_NOMINAL_REF_INDEX:      cfg_word[REF_W-1:0] = cfg.nominal_ref;
      CFG_PV_OFFSET_INDEX:        cfg_word[REF_W-1:0] = cfg.pv_offset;
      CFG_EV_OFFSET_INDEX:        cfg_word[REF_W-1:0] = cfg.ev_offset;
      CFG_SETTLE_MIN_INDEX:       cfg_word[SETTLE_W-1:0] = cfg.settle_min;
      CFG_SETTLE_TIMEOUT_INDEX:   cfg_word[TIMEOUT_W-1:0] = cfg.settle_timeout;
      CFG_HV_TIMEOUT_INDEX:       cfg_word[TIMEOUT_W-1:0] = cfg.hv_timeout;
      CFG_SUSPEND_CYCLES_INDEX:   cfg_word[SUSPEND_W-1:0] = cfg.suspend_cycles;
      CFG_RESUME_MIN_INDEX:       cfg_word[PULSE_W-1:0] = cfg.resume_min;
      CFG_PREEMPT_LIMIT_INDEX:    cfg_word[PREEMPT_W-1:0] = cfg.preempt_limit;
      CFG_PROG_PULSE_INDEX:       cfg_word[PULSE_W-1:0] = cfg.prog_pulse;
      CFG_ERASE_PULSE_INDEX:      cfg_word[PULSE_W-1:0] = cfg.erase_pulse;
      CFG_PROG_MAX_PULSES_INDEX:  cfg_word[PULSE_CNT_W-1:0] = cfg.prog_max_pulses;
      CFG_ERASE_MAX_PULSES_INDEX: cfg_word[PULSE_CNT_W-1:0] = cfg.erase_max_pulses;
      default:                    cfg_word = '0;
    endcase
  end

  // code registers after this edge, for the effective codes
  assign trim.nominal_next = (cfg_write && cfg_index == CFG_NOMINAL_REF_INDEX) ?
      REF_W'(merge(32'(cfg.nominal_ref), acc_wdata, acc_strb)) : cfg.nominal_ref;
  assign trim.pv_offset_next = (cfg_write && cfg_index == CFG_PV_OFFSET_INDEX) ?
      REF_W'(merge(32'(cfg.pv_offset), acc_wdata, acc_strb)) : cfg.pv_offset;
  assign trim.ev_offset_next = (cfg_write && cfg_index == CFG_EV_OFFSET_INDEX) ?
      REF_W'(merge(32'(cfg.ev_offset), acc_wdata, acc_strb)) : cfg.ev_offset;

  // Each field is merged with its own old value, so the store data does not
  // wait for the read multiplexer.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
    end else if (cfg_write) begin
      case (cfg_index)
        CFG_RD_WAIT_INDEX: cfg.rd_wait <= RD_WAIT_W'(merge(32'(cfg.rd_wait), acc_wdata, acc_strb));
        CFG_NOMINAL_REF_INDEX:
        cfg.nominal_ref <= REF_W'(merge(32'(cfg.nominal_ref), acc_wdata, acc_strb));
        CFG_PV_OFFSET_INDEX:
        cfg.pv_offset <= REF_W'(merge(32'(cfg.pv_offset), acc_wdata, acc_strb));
        CFG_EV_OFFSET_INDEX:
        cfg.ev_offset <= REF_W'(merge(32'(cfg.ev_offset), acc_wdata, acc_strb));
        CFG_SETTLE_MIN_INDEX:
        cfg.settle_min <= SETTLE_W'(merge(32'(cfg.settle_min), acc_wdata, acc_strb));
        CFG_SETTLE_TIMEOUT_INDEX:
        cfg.settle_timeout <= TIMEOUT_W'(merge(32'(cfg.settle_timeout), acc_wdata, acc_strb));
        CFG_HV_TIMEOUT_INDEX:
        cfg.hv_timeout <= TIMEOUT_W'(merge(32'(cfg.hv_timeout), acc_wdata, acc_strb));
        CFG_SUSPEND_CYCLES_INDEX:
        cfg.suspend_cycles <= SUSPEND_W'(merge(32'(cfg.suspend_cycles), acc_wdata, acc_strb));
        CFG_RESUME_MIN_INDEX:
        cfg.resume_min <= PULSE_W'(merge(32'(cfg.resume_min), acc_wdata, acc_strb));
        CFG_PREEMPT_LIMIT_INDEX:
        cfg.preempt_limit <= PREEMPT_W'(merge(32'(cfg.preempt_limit), acc_wdata, acc_strb));
        CFG_PROG_PULSE_INDEX:
        cfg.prog_pulse <= PULSE_W'(merge(32'(cfg.prog_pulse), acc_wdata, acc_strb));
        CFG_ERASE_PULSE_INDEX:
        cfg.erase_pulse <= PULSE_W'(merge(32'(cfg.erase_pulse), acc_wdata, acc_strb));
        CFG_PROG_MAX_PULSES_INDEX:
        cfg.prog_max_pulses <= PULSE_CNT_W'(merge(32'(cfg.prog_max_pulses), acc_wdata, acc_strb));
        CFG_ERASE_MAX_PULSES_INDEX:
        cfg.erase_max_pulses <= PULSE_CNT_W'(merge(32'(cfg.erase_max_pulses), acc_wdata, acc_strb));
        default: ;
      endcase
    end
  end

  // ---------------------------------------------------------------------------
  // Host ECC log
  // ---------------------------------------------------------------------------
  logic [ECC_COUNT_W-1:0] corr_count;
  logic [    HADDR_W-1:0] corr_addr;
  logic [ECC_COUNT_W-1:0] uncorr_count;
  logic [    HADDR_W-1:0] uncorr_addr;
  logic [     SYND_W-1:0] uncorr_syndrome;
  logic [ECC_COUNT_W-1:0] settle_count;
  logic [    HADDR_W-1:0] settle_addr;
  logic                   corr_clear;
  logic                   uncorr_clear;
  logic                   settle_clear;

  // the counters have no refusal, so their clears leave out the error tree
  assign ecc_write    = acc_valid && acc_write && ecc_window_hit;
  assign corr_clear   = ecc_write && ecc_index == ECC_CORR_COUNT_INDEX && |acc_strb;
  assign uncorr_clear = ecc_write && ecc_index == ECC_UNCORR_COUNT_INDEX && |acc_strb;
  assign settle_clear = ecc_write && ecc_index == SETTLE_ERR_COUNT_INDEX && |acc_strb;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_count      <= '0;
      corr_addr       <= '0;
      uncorr_count    <= '0;
      uncorr_addr     <= '0;
      uncorr_syndrome <= '0;
      settle_count    <= '0;
      settle_addr     <= '0;
    end else begin
      if (corr_clear) begin
        corr_count <= ECC_COUNT_W'(hostlog.corr_event);
      end else if (hostlog.corr_event && !(&corr_count)) begin
        corr_count <= corr_count + 1'b1;
      end
      if (hostlog.corr_event) begin
        corr_addr <= hostlog.corr_addr;
      end

      if (uncorr_clear) begin
        uncorr_count <= ECC_COUNT_W'(hostlog.uncorr_event);
      end else if (hostlog.uncorr_event && !(&uncorr_count)) begin
        uncorr_count <= uncorr_count + 1'b1;
      end
      if (hostlog.uncorr_event) begin
        uncorr_addr     <= hostlog.uncorr_addr;
        uncorr_syndrome <= hostlog.uncorr_syndrome;
      end

      if (settle_clear) begin
        settle_count <= ECC_COUNT_W'(hostlog.settle_event);
      end else if (hostlog.settle_event && !(&settle_count)) begin
        settle_count <= settle_count + 1'b1;
      end
      if (hostlog.settle_event) begin
        settle_addr <= hostlog.settle_addr;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Interrupts
  // ---------------------------------------------------------------------------
  logic [IRQ_W-1:0] irq_raw;
  logic [IRQ_W-1:0] irq_en;
  logic [IRQ_W-1:0] irq_event;
  logic [IRQ_W-1:0] irq_clear;
  logic [IRQ_W-1:0] irq_raw_next;
  logic [IRQ_W-1:0] irq_en_next;
  logic             irq_raw_write;
  logic             irq_en_write;

  always_comb begin
    irq_event                    = '0;
    irq_event[IRQ_ECC_CORR]      = hostlog.corr_event;
    irq_event[IRQ_ECC_UNCORR]    = hostlog.uncorr_event;
    irq_event[IRQ_PE_DONE]       = |pe_done_event;
    irq_event[IRQ_PE_ERROR]      = |pe_error_event;
    irq_event[IRQ_SCAN_DONE]     = scan_done_event;
    irq_event[IRQ_WEAK_SECTOR]   = scan_weak_event;
    irq_event[IRQ_REPAIR_DONE]   = repair_done_event;
    irq_event[IRQ_REPAIR_FAILED] = repair_failed_event;
    irq_event[IRQ_RECORD_DONE]   = |rec_done_event;
    irq_event[IRQ_RECORD_ERROR]  = |rec_error_event;
    irq_event[IRQ_PATROL_DONE]   = patrol_done_event;
    irq_event[IRQ_HOST_SETTLE]   = hostlog.settle_event;
    irq_event[IRQ_TRIM_STALE]    = trim.stale_event;
    irq_event[IRQ_TRIM_CLAMP]    = trim.clamp_event;
  end

  assign irq_clear_word = merge('0, acc_wdata, acc_strb);
  // IRQ_RAW and IRQ_EN have no refusal, so their writes leave out the error tree.
  assign irq_raw_write = acc_valid && acc_write && global_window_hit &&
                         global_index == IRQ_RAW_INDEX;
  assign irq_en_write = acc_valid && acc_write && global_window_hit && global_index == IRQ_EN_INDEX;
  assign irq_clear = irq_raw_write ? irq_clear_word[IRQ_W-1:0] : '0;
  assign scan_done_clear = irq_clear[IRQ_SCAN_DONE];
  assign irq_en_merged = merge(32'(irq_en), acc_wdata, acc_strb);

  // an event in the cycle of its clear is kept
  assign irq_raw_next = (irq_raw & ~irq_clear) | irq_event;
  assign irq_en_next = irq_en_write ? irq_en_merged[IRQ_W-1:0] : irq_en;

  // irq comes from a flop that tracks IRQ_STATUS in the same cycle
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      irq_raw <= '0;
      irq_en  <= '0;
      irq     <= 1'b0;
    end else begin
      irq_raw <= irq_raw_next;
      irq_en  <= irq_en_next;
      irq     <= |(irq_raw_next & irq_en_next);
    end
  end

  // ---------------------------------------------------------------------------
  // Read data and errors
  // ---------------------------------------------------------------------------
  logic [STATUS_W-1:0] status_word;

  assign status_word[1:0] = bank_ready;
  assign status_word[3:2] = engine_busy;
  assign status_word[5:4] = rec_busy;
  assign status_word[6]   = raw_busy;
  assign status_word[7]   = repair_busy;
  assign status_word[8]   = test_mode;
  assign status_word[9]   = test_lock;
  assign status_word[10]  = bist.busy;
  assign status_word[11]  = patrol_active;

  assign bridge.status    = JTAG_STATUS_W'(status_word);


  always_comb begin
    local_hit       = 1'b0;
    local_rdata     = '0;
    local_read_only = 1'b0;

    if (global_window_hit) begin
      local_hit = 1'b1;
      case (global_index)
        ID_INDEX: begin
          local_rdata     = ID_VALUE;
          local_read_only = 1'b1;
        end
        STATUS_INDEX: begin
          local_rdata[STATUS_W-1:0] = status_word;
          local_read_only           = 1'b1;
        end
        TEST_CTRL_INDEX: local_rdata[0] = test_mode;
        TEST_LOCK_INDEX: local_rdata[0] = test_lock;
        IRQ_RAW_INDEX:   local_rdata[IRQ_W-1:0] = irq_raw;
        IRQ_EN_INDEX:    local_rdata[IRQ_W-1:0] = irq_en;
        IRQ_STATUS_INDEX: begin
          local_rdata[IRQ_W-1:0] = irq_raw & irq_en;
          local_read_only        = 1'b1;
        end
        default:         local_hit = 1'b0;
      endcase
    end

    if (cfg_window_hit) begin
      local_hit   = cfg_index <= CFG_ERASE_MAX_PULSES_INDEX;
      local_rdata = cfg_word;
    end

    if (ecc_window_hit) begin
      local_hit       = 1'b1;
      local_read_only = 1'b1;
      case (ecc_index)
        ECC_CORR_COUNT_INDEX: begin
          local_rdata[ECC_COUNT_W-1:0] = corr_count;
          local_read_only              = 1'b0;
        end
        ECC_CORR_ADDR_INDEX:   local_rdata[HADDR_W-1:0] = corr_addr;
        ECC_UNCORR_COUNT_INDEX: begin
          local_rdata[ECC_COUNT_W-1:0] = uncorr_count;
          local_read_only              = 1'b0;
        end
        ECC_UNCORR_ADDR_INDEX: local_rdata[HADDR_W-1:0] = uncorr_addr;
        ECC_UNCORR_SYND_INDEX: local_rdata[SYND_W-1:0] = uncorr_syndrome;
        SETTLE_ERR_COUNT_INDEX: begin
          local_rdata[ECC_COUNT_W-1:0] = settle_count;
          local_read_only              = 1'b0;
        end
        SETTLE_ERR_ADDR_INDEX: local_rdata[HADDR_W-1:0] = settle_addr;
        default:               local_hit = 1'b0;
      endcase
    end

    if (cam_window_hit) begin
      local_hit                  = 1'b1;
      local_read_only            = 1'b1;
      local_rdata[LSECT_W-1:0]   = cam_act_lsect[cam_index];
      local_rdata[CAM_VALID_BIT] = cam_act_valid[cam_index];
    end
  end

  assign acc_hit = local_hit || cmd_hit || scan_hit || repair_hit || patrol_hit || trim_hit;
  assign acc_rdata = local_rdata | cmd_rdata | scan_rdata | repair_rdata | patrol_rdata |
                     trim_rdata;
  assign acc_error = acc_valid &&
                     (!acc_hit || cmd_error || scan_error || repair_error || patrol_error ||
                      trim_error || key_refused ||
                      (acc_write && local_read_only));

endmodule
