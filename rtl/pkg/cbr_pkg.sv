// =============================================================================
// cbr_pkg.sv : array sizes, address fields and shared types
// =============================================================================

package cbr_pkg;

  // ---------------------------------------------------------------------------
  // Array geometry
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_BANKS = 2;
  localparam int unsigned BANK_W = 1;
  localparam int unsigned MAIN_SECTORS = 256;
  localparam int unsigned SPARES = 8;
  localparam int unsigned SPARE_W = 3;
  localparam int unsigned LINES = 512;
  localparam int unsigned LINE_W = 9;
  localparam int unsigned INFO_LINES = 1024;
  localparam int unsigned LSECT_W = 8;
  localparam int unsigned PSECT_W = 9;
  localparam int unsigned PSECT_SPARE_BASE = 256;
  localparam int unsigned PSECT_INFO_BASE = 264;
  localparam int unsigned PSECT_LAST = 265;

  // ---------------------------------------------------------------------------
  // Line and codeword
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_W = 128;
  localparam int unsigned CHECK_W = 9;
  localparam int unsigned CODE_W = 137;
  localparam int unsigned SYND_W = 9;

  // bits corrected by one decode: 0 or 1 with SECDED, 0, 1 or 2 with BCH
  localparam int unsigned CORR_BITS_W = 2;

  // read code of a bank's main and spare sectors (section 17.3)
  typedef enum logic {
    MODE_SECDED = 1'b0,
    MODE_BCH    = 1'b1
  } ecc_mode_e;

  typedef logic [DATA_W-1:0] line_t;
  typedef logic [CHECK_W-1:0] check_t;
  typedef logic [CODE_W-1:0] codeword_t;  // [127:0] data, [136:128] check

  // ---------------------------------------------------------------------------
  // Host and macro addresses
  // ---------------------------------------------------------------------------
  localparam int unsigned HADDR_W = 22;
  localparam int unsigned MADDR_W = 18;
  localparam int unsigned LINE_ADDR_W = 18;  // bank, sector, line of a host address

  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [LSECT_W-1:0] sector;
    logic [LINE_W-1:0]  line;
    logic [1:0]         word;
    logic [1:0]         byte_offset;
  } haddr_t;

  typedef struct packed {
    logic [BANK_W-1:0]  bank;
    logic [LSECT_W-1:0] sector;
    logic [LINE_W-1:0]  line;
  } lline_t;

  typedef struct packed {
    logic [PSECT_W-1:0] psect;
    logic [LINE_W-1:0]  line;
  } maddr_t;

  // ---------------------------------------------------------------------------
  // Sense reference
  // ---------------------------------------------------------------------------
  localparam int unsigned REF_W = 8;

  typedef logic [REF_W-1:0] ref_t;

  typedef enum logic [1:0] {
    VOTE_1 = 2'd0,
    VOTE_3 = 2'd1,
    VOTE_5 = 2'd2
  } vote_e;

  // Settle-done is ignored for this many cycles of a new code, one more than
  // the macro's worst drop delay of three cycles. The count is of pin cycles,
  // so the registered sample of cycle k is judged as cycle k.
  localparam int unsigned SETTLE_BLANK = 4;

  // ---------------------------------------------------------------------------
  // Bank clients and operations
  // ---------------------------------------------------------------------------
  localparam int unsigned NUM_CLIENTS = 6;
  localparam int unsigned CLIENT_W = 3;

  typedef enum logic [CLIENT_W-1:0] {
    CL_HOST   = 3'd0,
    CL_PE     = 3'd1,
    CL_REC    = 3'd2,
    CL_REPAIR = 3'd3,
    CL_BIST   = 3'd4,
    CL_TEST   = 3'd5
  } client_e;

  typedef enum logic [1:0] {
    OP_READ  = 2'd0,
    OP_PROG  = 2'd1,
    OP_ERASE = 2'd2
  } bank_op_e;

  typedef enum logic [1:0] {
    RSP_OK             = 2'd0,
    RSP_HV_TIMEOUT     = 2'd1,
    RSP_SETTLE_TIMEOUT = 2'd2,
    RSP_ABORTED        = 2'd3
  } bank_rsp_e;

  // ---------------------------------------------------------------------------
  // Program and erase commands
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    PE_PROG  = 2'd0,
    PE_ERASE = 2'd1
  } pe_op_e;

  typedef enum logic [2:0] {
    PE_OK             = 3'd0,
    PE_NOT_BLANK      = 3'd1,
    PE_EXHAUSTED      = 3'd2,
    PE_HV_TIMEOUT     = 3'd3,
    PE_SETTLE_TIMEOUT = 3'd4,
    PE_ABORTED        = 3'd5,
    PE_ODD_LINE       = 3'd6
  } pe_status_e;

  localparam int unsigned PULSE_CNT_W = 8;

  // ---------------------------------------------------------------------------
  // Remap CAM and spare table
  // ---------------------------------------------------------------------------
  localparam int unsigned CAM_ENTRIES = NUM_BANKS * SPARES;
  localparam int unsigned CAM_LOOKUPS = 5;

  // CAM lookup ports
  localparam int unsigned LK_AHB_ADDR = 0;
  localparam int unsigned LK_AHB_HELD = 1;
  localparam int unsigned LK_REGS_0 = 2;
  localparam int unsigned LK_REGS_1 = 3;
  localparam int unsigned LK_BIST = 4;

  typedef enum logic [1:0] {
    SPARE_FREE    = 2'd0,
    SPARE_MAPPED  = 2'd1,
    SPARE_RETIRED = 2'd2,
    SPARE_HOME    = 2'd3
  } spare_state_e;

  typedef struct packed {
    spare_state_e       state;
    logic [LSECT_W-1:0] lsect;
  } spare_entry_t;

  typedef spare_entry_t [SPARES-1:0] spare_table_t;

  // mapped by a repair, or borrowed by a refresh with the home sector good
  function automatic logic spare_in_use(input spare_state_e state);
    return (state == SPARE_MAPPED) || (state == SPARE_HOME);
  endfunction

  // A table maps each logical sector to at most one spare.
  function automatic logic spare_table_ok(input spare_table_t table_in);
    logic ok;
    ok = 1'b1;
    for (int first = 0; first < SPARES; first++) begin
      for (int second = first + 1; second < SPARES; second++) begin
        if (spare_in_use(
                table_in[first].state
            ) && spare_in_use(
                table_in[second].state
            ) && table_in[first].lsect == table_in[second].lsect)
          ok = 1'b0;
      end
    end
    return ok;
  endfunction

  // ---------------------------------------------------------------------------
  // Repair record and log
  // ---------------------------------------------------------------------------
  localparam int unsigned SEQ_W = 12;
  localparam int unsigned LOG_SLOTS = 64;
  localparam int unsigned SLOT_W = 6;
  localparam int unsigned RECORD_COPIES = 3;
  localparam logic [3:0] RECORD_TYPE = 4'hA;  // record of a bank in SECDED mode
  localparam logic [3:0] RECORD_TYPE_BCH = 4'hB;  // record of a bank in BCH mode

  typedef struct packed {
    logic [3:0]       rtype;
    logic [SEQ_W-1:0] seq;
    spare_table_t     table_;
    logic [31:0]      crc;
  } record_t;

  // ---------------------------------------------------------------------------
  // Margin scan
  // ---------------------------------------------------------------------------
  localparam int unsigned FAIL_W = 17;
  localparam int unsigned EDGE_W = 12;
  localparam int unsigned MARGIN_W = 13;
  localparam int unsigned FRAC_W = 4;
  localparam int unsigned SCAN_EDGES = 4;
  localparam int unsigned SCAN_LOG = 64;
  localparam int unsigned SCAN_LOG_W = 6;
  localparam int unsigned SIDE_PASSES_MAX = 16;

  // Edge order: program side K = 1 and 16, then erase side K = 1 and 16
  localparam int unsigned EDGE_P1 = 0;
  localparam int unsigned EDGE_P16 = 1;
  localparam int unsigned EDGE_E1 = 2;
  localparam int unsigned EDGE_E16 = 3;

  typedef logic [FAIL_W-1:0] fail_count_t;
  typedef logic [EDGE_W-1:0] edge_t;  // code * 16 + sixteenths
  typedef logic signed [MARGIN_W-1:0] margin_t;  // sixteenths of a step

  typedef enum logic [2:0] {
    SCAN_OK             = 3'd0,
    SCAN_UNCORRECTABLE  = 3'd1,
    SCAN_ABORTED        = 3'd2,
    SCAN_SETTLE_TIMEOUT = 3'd3
  } scan_status_e;

  typedef struct packed {
    ref_t        code;
    fail_count_t fail_program;
    fail_count_t fail_erase;
  } scan_log_entry_t;

  // ---------------------------------------------------------------------------
  // Repair
  // ---------------------------------------------------------------------------
  typedef enum logic [1:0] {
    REPAIR_COPY    = 2'd0,
    REPAIR_NO_COPY = 2'd1,
    REPAIR_PATCH   = 2'd2,
    REPAIR_REFRESH = 2'd3
  } repair_mode_e;

  typedef enum logic [2:0] {
    REPAIR_OK            = 3'd0,
    REPAIR_NO_SPARE      = 3'd1,
    REPAIR_UNCORRECTABLE = 3'd2,
    REPAIR_RECORD_ERROR  = 3'd3,
    REPAIR_REFUSED       = 3'd4,
    REPAIR_FAILED_READ   = 3'd5,
    REPAIR_KEPT_ON_SPARE = 3'd6,
    REPAIR_DROPPED       = 3'd7
  } repair_status_e;

  // ---------------------------------------------------------------------------
  // Read-disturb counters and refresh queue
  // ---------------------------------------------------------------------------
  localparam int unsigned DISTURB_COUNT_W = 31;
  localparam int unsigned DISTURB_SECTORS = PSECT_INFO_BASE;  // main and spare ids
  localparam int unsigned REFRESH_QUEUE = 4;
  localparam int unsigned REFRESH_QUEUE_W = 3;  // entry count, 0 to 4
  localparam logic [DISTURB_COUNT_W-1:0] DISTURB_THRESHOLD_RESET = 31'd1048576;

  typedef logic [DISTURB_COUNT_W-1:0] disturb_count_t;

  typedef struct packed {
    logic           pending;
    disturb_count_t count;
  } disturb_word_t;

  // ---------------------------------------------------------------------------
  // Configuration from the register block
  // ---------------------------------------------------------------------------
  localparam int unsigned RD_WAIT_W = 5;
  localparam int unsigned SETTLE_W = 12;
  localparam int unsigned TIMEOUT_W = 16;
  localparam int unsigned PULSE_W = 20;
  localparam int unsigned SUSPEND_W = 8;
  localparam int unsigned PREEMPT_W = 4;

  typedef struct packed {
    logic [RD_WAIT_W-1:0]   rd_wait;
    ref_t                   nominal_ref;
    ref_t                   pv_offset;
    ref_t                   ev_offset;
    logic [SETTLE_W-1:0]    settle_min;
    logic [TIMEOUT_W-1:0]   settle_timeout;
    logic [TIMEOUT_W-1:0]   hv_timeout;
    logic [SUSPEND_W-1:0]   suspend_cycles;
    logic [PULSE_W-1:0]     resume_min;
    logic [PREEMPT_W-1:0]   preempt_limit;
    logic [PULSE_W-1:0]     prog_pulse;
    logic [PULSE_W-1:0]     erase_pulse;
    logic [PULSE_CNT_W-1:0] prog_max_pulses;
    logic [PULSE_CNT_W-1:0] erase_max_pulses;
  } cfg_t;

  localparam logic [RD_WAIT_W-1:0] RD_WAIT_RESET = 5'd11;
  localparam ref_t NOMINAL_REF_RESET = 8'd128;
  localparam ref_t PV_OFFSET_RESET = 8'd16;
  localparam ref_t EV_OFFSET_RESET = 8'd16;
  localparam logic [SETTLE_W-1:0] SETTLE_MIN_RESET = 12'd8;
  localparam logic [TIMEOUT_W-1:0] SETTLE_TIMEOUT_RESET = 16'd1024;
  localparam logic [TIMEOUT_W-1:0] HV_TIMEOUT_RESET = 16'd4096;
  localparam logic [SUSPEND_W-1:0] SUSPEND_CYCLES_RESET = 8'd16;
  localparam logic [PULSE_W-1:0] RESUME_MIN_RESET = 20'd256;
  localparam logic [PREEMPT_W-1:0] PREEMPT_LIMIT_RESET = 4'd2;
  localparam logic [PULSE_W-1:0] PROG_PULSE_RESET = 20'd64;
  localparam logic [PULSE_W-1:0] ERASE_PULSE_RESET = 20'd4096;
  localparam logic [PULSE_CNT_W-1:0] PROG_MAX_PULSES_RESET = 8'd16;
  localparam logic [PULSE_CNT_W-1:0] ERASE_MAX_PULSES_RESET = 8'd16;

  localparam cfg_t CFG_RESET = '{
      rd_wait: RD_WAIT_RESET,
      nominal_ref: NOMINAL_REF_RESET,
      pv_offset: PV_OFFSET_RESET,
      ev_offset: EV_OFFSET_RESET,
      settle_min: SETTLE_MIN_RESET,
      settle_timeout: SETTLE_TIMEOUT_RESET,
      hv_timeout: HV_TIMEOUT_RESET,
      suspend_cycles: SUSPEND_CYCLES_RESET,
      resume_min: RESUME_MIN_RESET,
      preempt_limit: PREEMPT_LIMIT_RESET,
      prog_pulse: PROG_PULSE_RESET,
      erase_pulse: ERASE_PULSE_RESET,
      prog_max_pulses: PROG_MAX_PULSES_RESET,
      erase_max_pulses: ERASE_MAX_PULSES_RESET
  };

  // ---------------------------------------------------------------------------
  // Test access port and register bridge
  // ---------------------------------------------------------------------------
  localparam int unsigned IR_W = 4;
  localparam logic [IR_W-1:0] IR_CAPTURE = 4'b0001;
  localparam logic [IR_W-1:0] IR_IDCODE = 4'h1;
  localparam logic [IR_W-1:0] IR_REG_ACCESS = 4'h8;
  localparam logic [IR_W-1:0] IR_STATUS = 4'h9;
  localparam logic [IR_W-1:0] IR_BYPASS = 4'hF;
  localparam logic [31:0] IDCODE_DEFAULT = 32'h0C0B_A001;

  localparam int unsigned REG_ADDR_W = 12;
  localparam int unsigned REG_WORD_W = REG_ADDR_W - 2;
  localparam int unsigned REG_ACCESS_W = 1 + REG_WORD_W + 32;  // {write, word address, data}
  localparam int unsigned JTAG_STATUS_W = 32;

  typedef enum logic [3:0] {
    TAP_RESET      = 4'hF,
    TAP_IDLE       = 4'hC,
    TAP_SELECT_DR  = 4'h7,
    TAP_CAPTURE_DR = 4'h6,
    TAP_SHIFT_DR   = 4'h2,
    TAP_EXIT1_DR   = 4'h1,
    TAP_PAUSE_DR   = 4'h3,
    TAP_EXIT2_DR   = 4'h0,
    TAP_UPDATE_DR  = 4'h5,
    TAP_SELECT_IR  = 4'h4,
    TAP_CAPTURE_IR = 4'hE,
    TAP_SHIFT_IR   = 4'hA,
    TAP_EXIT1_IR   = 4'h9,
    TAP_PAUSE_IR   = 4'hB,
    TAP_EXIT2_IR   = 4'h8,
    TAP_UPDATE_IR  = 4'hD
  } tap_state_e;

  localparam int unsigned BRIDGE_STATUS_W = 2;
  localparam int unsigned BRIDGE_RESULT_W = BRIDGE_STATUS_W + 32;  // {status, data}
  localparam int unsigned SNAP_W = 13;  // STATUS bits 11:0 and the reset flag

  typedef enum logic [1:0] {
    BRIDGE_DONE      = 2'd0,
    BRIDGE_BUSY      = 2'd1,
    BRIDGE_REFUSED   = 2'd2,
    BRIDGE_SYS_RESET = 2'd3
  } bridge_status_e;

  // ---------------------------------------------------------------------------
  // Patrol
  // ---------------------------------------------------------------------------
  localparam int unsigned IDLE_W = 20;
  localparam int unsigned ROUND_W = 16;
  localparam int unsigned RETRY_W = 3;
  localparam logic [IDLE_W-1:0] IDLE_THRESHOLD_RESET = 20'd1024;
  localparam logic [RETRY_W-1:0] PATROL_RETRIES_RESET = 3'd2;


  // ---------------------------------------------------------------------------
  // Temperature trim
  // ---------------------------------------------------------------------------
  localparam int unsigned TEMP_W = 8;
  localparam int unsigned BANDS = 8;
  localparam int unsigned BAND_W = 3;
  localparam int unsigned TRIM_W = 5;
  localparam int unsigned DWELL_W = 16;
  localparam int unsigned STALE_W = 20;

  localparam logic [TEMP_W-1:0] TRIM_HYST_RESET = 8'd2;
  localparam logic [DWELL_W-1:0] TRIM_DWELL_RESET = 16'd1024;
  localparam logic [DWELL_W-1:0] TRIM_DWELL_MIN = 16'd256;
  localparam logic [STALE_W-1:0] TRIM_STALE_RESET = 20'd65536;
  localparam logic [STALE_W-1:0] TRIM_STALE_MIN = 20'd256;

  // code limits kept by the clamps
  localparam ref_t NOMINAL_MIN = 8'd2;
  localparam ref_t NOMINAL_MAX = 8'd254;
  localparam int unsigned PV_GAP_MIN = 1;
  localparam int unsigned EV_GAP_MIN = 2;

  typedef logic signed [TRIM_W-1:0] trim_t;

  typedef struct packed {
    logic [TEMP_W-1:0] bound;
    trim_t             read;
    trim_t             pv;
    trim_t             ev;
  } trim_entry_t;

  typedef trim_entry_t [BANDS-1:0] trim_table_t;

  // Effective codes of one bank. With trimmed clear they are the codes of the
  // code registers alone.
  typedef struct packed {
    logic trimmed;
    ref_t nominal;
    ref_t pv;
    ref_t ev;
    ref_t blank;
  } eff_codes_t;

  // trim area: three copies of two lines each, after the log slots
  localparam int unsigned TRIM_AREA_LINE = 192;
  localparam int unsigned TRIM_AREA_LINES = 2;
  localparam logic [3:0] TRIM_TYPE = 4'h5;
  localparam int unsigned TRIM_WORD_W = 2 * DATA_W;
  localparam int unsigned TRIM_ENTRY_W = 24;
  localparam int unsigned TRIM_TABLE_LSB = 48;


  // ---------------------------------------------------------------------------
  // Trim helpers
  // ---------------------------------------------------------------------------
  function automatic logic [9:0] code_sum(input ref_t base, input ref_t offset, input logic minus,
                                          input trim_t trim);
    logic signed [10:0] sum;
    sum = minus ? $signed({3'b000, base}) - $signed({3'b000, offset}) :
        $signed({3'b000, base}) + $signed({3'b000, offset});
    sum = sum + 11'(trim);
    // Fold a sum above 511 (255 + 255 + 15 at most) into the 10-bit result,
    // which would otherwise wrap negative and saturate to 0.
    if (sum > 11'sd511) sum = 11'sd511;
    return sum[9:0];
  endfunction

  function automatic ref_t code_sat(input logic [9:0] sum);
    if (sum[9]) return '0;
    if (sum[8]) return '1;
    return sum[REF_W-1:0];
  endfunction

  // Effective codes of a bank. Without trims they follow release 1.0, with
  // saturation at the code range. With trims every code is clamped to keep
  // the order ev <= nominal - 2 < nominal < nominal + 1 <= pv. The bound of
  // the entry is not used here.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic eff_codes_t eff_codes(input ref_t nominal_ref, input ref_t pv_offset,
                                           input ref_t ev_offset, input logic trimmed,
                                           input trim_entry_t entry, output logic clamped);
    eff_codes_t       codes;
    logic       [9:0] nominal_sum;
    ref_t             pv_raw;
    ref_t             ev_raw;
    ref_t             gap;
    clamped = 1'b0;
    codes.trimmed = trimmed;
    if (!trimmed) begin
      codes.nominal = nominal_ref;
      codes.pv = code_sat(code_sum(nominal_ref, pv_offset, 1'b0, '0));
      codes.ev = code_sat(code_sum(nominal_ref, ev_offset, 1'b1, '0));
      gap = ev_offset >> 1;
      codes.blank = (nominal_ref >= gap) ? nominal_ref - gap : '0;
    end else begin
      nominal_sum = code_sum(nominal_ref, '0, 1'b0, entry.read);
      if ($signed(nominal_sum) < $signed(10'(NOMINAL_MIN))) begin
        codes.nominal = NOMINAL_MIN;
        clamped = 1'b1;
      end else if ($signed(nominal_sum) > $signed(10'(NOMINAL_MAX))) begin
        codes.nominal = NOMINAL_MAX;
        clamped = 1'b1;
      end else begin
        codes.nominal = nominal_sum[REF_W-1:0];
      end
      pv_raw = code_sat(code_sum(nominal_ref, pv_offset, 1'b0, entry.pv));
      ev_raw = code_sat(code_sum(nominal_ref, ev_offset, 1'b1, entry.ev));
      if (pv_raw < codes.nominal + REF_W'(PV_GAP_MIN)) begin
        codes.pv = codes.nominal + REF_W'(PV_GAP_MIN);
        clamped  = 1'b1;
      end else begin
        codes.pv = pv_raw;
      end
      if (ev_raw > codes.nominal - REF_W'(EV_GAP_MIN)) begin
        codes.ev = codes.nominal - REF_W'(EV_GAP_MIN);
        clamped  = 1'b1;
      end else begin
        codes.ev = ev_raw;
      end
      codes.blank = codes.nominal - ((codes.nominal - codes.ev) >> 1);
    end
    return codes;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Configuration as one bank sees it. The code fields are replaced by the
  // bank's effective codes when its trims are applied, so every unit that
  // forms nominal, verify and blank-check codes from them needs no change.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic cfg_t bank_cfg(input cfg_t cfg, input eff_codes_t codes);
    cfg_t result;
    result = cfg;
    if (codes.trimmed) begin
      result.nominal_ref = codes.nominal;
      result.pv_offset   = codes.pv - codes.nominal;
      result.ev_offset   = codes.nominal - codes.ev;
    end
    return result;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // Table rules: rising bounds, and every band keeps the code order with the
  // reset values of the code registers.
  /* verilator lint_off UNUSEDSIGNAL */
  function automatic logic trim_table_ok(input trim_table_t table_in);
    logic       ok;
    logic       clamped;
    eff_codes_t codes;
    ok = 1'b1;
    codes = '0;
    for (int band = 0; band < BANDS - 2; band++) begin
      if (table_in[band].bound >= table_in[band+1].bound) ok = 1'b0;
    end
    for (int band = 0; band < BANDS; band++) begin
      codes = eff_codes(NOMINAL_REF_RESET, PV_OFFSET_RESET, EV_OFFSET_RESET, 1'b1, table_in[band],
                        clamped);
      if (clamped || codes.nominal == '0) ok = 1'b0;
    end
    return ok;
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  // trim area word: {type, sequence, table, reserved, CRC}, the first line on top
  function automatic logic [TRIM_WORD_W-33:0] trim_body(input logic [SEQ_W-1:0] seq,
                                                        input trim_table_t table_in);
    logic [TRIM_WORD_W-33:0] body;
    body = '0;
    body[TRIM_WORD_W-33-:4] = TRIM_TYPE;
    body[TRIM_WORD_W-37-:SEQ_W] = seq;
    for (int band = 0; band < BANDS; band++) begin
      body[TRIM_TABLE_LSB-32+TRIM_ENTRY_W*band+:TRIM_ENTRY_W] = {
        table_in[band].bound, table_in[band].read, table_in[band].pv, table_in[band].ev, 1'b0
      };
    end
    return body;
  endfunction

  // ---------------------------------------------------------------------------
  // Address helpers
  // ---------------------------------------------------------------------------
  function automatic logic [PSECT_W-1:0] spare_psect(input logic [SPARE_W-1:0] spare);
    return PSECT_W'(PSECT_SPARE_BASE) + PSECT_W'(spare);
  endfunction

endpackage
