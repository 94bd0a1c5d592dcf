// =============================================================================
// cbr_reg_cfg.sv : identity, test mode, configuration and CAM view
// =============================================================================

module cbr_reg_cfg
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W   = 12,
    parameter int unsigned STATUS_W = 12,
    parameter int unsigned MASTERS  = 2
) (
    input logic clk,
    input logic rst_n,

    // request, with each master's own address and write flag
    input logic                           apb_access,
    input logic                           bridge_access,
    input logic                           apb_write_access,
    input logic                           bridge_write_access,
    input logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input logic [MASTERS-1:0]             master_write,
    input logic [MASTERS-1:0]             master_key,
    input logic [MASTERS-1:0][      31:0] master_wdata,
    input logic [MASTERS-1:0][       3:0] master_strb,
    input logic [       31:0]             acc_wdata,
    input logic [        3:0]             acc_strb,

    // response per master
    output logic [MASTERS-1:0]       local_hit,
    output logic [MASTERS-1:0][31:0] local_rdata,
    output logic [MASTERS-1:0]       local_error,

    // registers
    output cfg_t                                cfg,
    output logic [    MASTERS-1:0]              nominal_write,
    output logic [    MASTERS-1:0]              pv_offset_write,
    output logic [    MASTERS-1:0]              ev_offset_write,
    output logic                                test_mode,
    output logic                                test_lock,
    input  logic [   STATUS_W-1:0]              status_word,
    input  logic [CAM_ENTRIES-1:0]              cam_act_valid,
    input  logic [CAM_ENTRIES-1:0][LSECT_W-1:0] cam_act_lsect
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;
  localparam logic [31:0] ID_VALUE = 32'hC0BA_0001;

  localparam logic [6:0] GLOBAL_WINDOW = 7'b0000000;  // 0x000 to 0x01f
  localparam logic [2:0] ID_INDEX = 3'd0;
  localparam logic [2:0] STATUS_INDEX = 3'd1;
  localparam logic [2:0] TEST_CTRL_INDEX = 3'd2;
  localparam logic [2:0] TEST_LOCK_INDEX = 3'd3;

  localparam logic [5:0] CFG_WINDOW = 6'b000001;  // 0x040 to 0x07f
  localparam int unsigned CFG_REGS = 14;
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

  localparam logic [5:0] CAM_WINDOW = 6'b010000;  // 0x400 to 0x43f
  localparam int unsigned CAM_VALID_BIT = 31;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Decode per master
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0]               global_window;
  logic [MASTERS-1:0][         2:0] global_index;
  logic [MASTERS-1:0]               cfg_hit;
  logic [MASTERS-1:0][         3:0] cfg_index;
  logic [MASTERS-1:0][CFG_REGS-1:0] cfg_onehot;
  logic [MASTERS-1:0]               cam_window;
  logic [MASTERS-1:0][         3:0] cam_index;
  logic [MASTERS-1:0]               key_written;
  logic [MASTERS-1:0]               key_refused;
  logic [MASTERS-1:0]               ctrl_store;
  logic [MASTERS-1:0]               lock_store;

  for (genvar master = 0; master < MASTERS; master++) begin : g_decode
    logic [ADDR_W-1:2] addr;
    logic              test_ctrl;

    assign addr = master_addr[master];
    assign global_window[master] = addr[11:5] == GLOBAL_WINDOW;
    assign global_index[master] = addr[4:2];
    assign cfg_index[master] = addr[5:2];
    assign cfg_hit[master] = addr[11:6] == CFG_WINDOW && addr[5:2] <= CFG_ERASE_MAX_PULSES_INDEX;
    assign cam_window[master] = addr[11:6] == CAM_WINDOW;
    assign cam_index[master] = addr[5:2];

    for (genvar index = 0; index < CFG_REGS; index++) begin : g_onehot
      assign cfg_onehot[master][index] = addr[5:2] == 4'(index);
    end

    assign test_ctrl = global_window[master] && global_index[master] == TEST_CTRL_INDEX;
    assign key_written[master] = master_write[master] && test_ctrl && master_key[master];
    assign key_refused[master] = key_written[master] && test_lock;
    assign ctrl_store[master] = master_write[master] && test_ctrl && !key_refused[master];
    assign lock_store[master]  = master_write[master] && global_window[master] &&
                                 global_index[master] == TEST_LOCK_INDEX;
  end

  // ---------------------------------------------------------------------------
  // Write selection
  // ---------------------------------------------------------------------------
  // Each master's decode is complete before the APB select picks one, so the
  // select meets only the last gate of every write enable.
  logic bridge_store;
  logic cfg_window_hit;
  logic key_accepted;

  assign bridge_store   = bridge_access && master_write[BRIDGE_MASTER];
  assign cfg_window_hit = apb_access ? cfg_hit[APB_MASTER] : cfg_hit[BRIDGE_MASTER];
  assign key_accepted   = apb_access ? key_written[APB_MASTER] : key_written[BRIDGE_MASTER];

  logic                acc_store;
  logic                cfg_write;
  logic [CFG_REGS-1:0] cfg_selected;

  assign acc_store    = apb_access ? master_write[APB_MASTER] : bridge_store;
  assign cfg_write    = acc_store && cfg_window_hit;
  assign cfg_selected = apb_access ? cfg_onehot[APB_MASTER] : cfg_onehot[BRIDGE_MASTER];

  logic ctrl_write;
  logic lock_write;

  assign ctrl_write = apb_access ? ctrl_store[APB_MASTER] :
                                   bridge_access && ctrl_store[BRIDGE_MASTER];
  assign lock_write = apb_access ? lock_store[APB_MASTER] :
                                   bridge_access && lock_store[BRIDGE_MASTER];

  // ---------------------------------------------------------------------------
  // Test mode and lock
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      test_mode <= 1'b0;
      test_lock <= 1'b0;
    end else begin
      if (ctrl_write && |acc_strb) begin
        test_mode <= key_accepted;
      end
      if (lock_write && acc_strb[0] && acc_wdata[0]) begin
        test_lock <= 1'b1;
        test_mode <= 1'b0;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reference code writes
  // ---------------------------------------------------------------------------
  // Each master decodes and merges its own request, and the APB select meets
  // only the write terms. The trim unit takes the write selects alone and
  // merges each master's data itself, which keeps the late select off its
  // adders.
  logic [MASTERS-1:0][2:0] code_store;
  ref_t [MASTERS-1:0][2:0] code_merged;
  ref_t [        2:0]      code_old;

  assign code_old[0] = cfg.nominal_ref;
  assign code_old[1] = cfg.pv_offset;
  assign code_old[2] = cfg.ev_offset;

  // The code registers compare the whole address on their own, apart from
  // the shared window decode and its load.
  for (genvar master = 0; master < MASTERS; master++) begin : g_code
    logic [ADDR_W-1:2] addr;

    assign addr = master_addr[master];
    assign code_store[master][0] = master_write[master] &&
                                   addr == {CFG_WINDOW, CFG_NOMINAL_REF_INDEX};
    assign code_store[master][1] = master_write[master] &&
                                   addr == {CFG_WINDOW, CFG_PV_OFFSET_INDEX};
    assign code_store[master][2] = master_write[master] &&
                                   addr == {CFG_WINDOW, CFG_EV_OFFSET_INDEX};

    for (genvar code = 0; code < 3; code++) begin : g_merge
      assign code_merged[master][code] = REF_W'(merge(
          32'(code_old[code]), master_wdata[master], master_strb[master]
      ));
    end
  end

  // Each master's next value is ready before the APB write term, which then
  // picks one of them in the last gate.
  logic [2:0] apb_write;
  logic [2:0] bridge_write;
  ref_t [2:0] apb_next;
  ref_t [2:0] bridge_next;
  ref_t [2:0] code_next;

  for (genvar code = 0; code < 3; code++) begin : g_next
    assign apb_write[code] = apb_write_access && code_store[APB_MASTER][code];
    assign bridge_write[code] = bridge_write_access && code_store[BRIDGE_MASTER][code];
    assign apb_next[code] = code_store[APB_MASTER][code] ? code_merged[APB_MASTER][code] :
        code_old[code];
    assign bridge_next[code] = (bridge_write_access && code_store[BRIDGE_MASTER][code]) ?
        code_merged[BRIDGE_MASTER][code] : code_old[code];
    assign code_next[code] = apb_write_access ? apb_next[code] : bridge_next[code];
  end

  // A bridge write is taken only in a cycle without an APB access.
  assign nominal_write[APB_MASTER]      = apb_write[0];
  assign nominal_write[BRIDGE_MASTER]   = bridge_write[0];
  assign pv_offset_write[APB_MASTER]    = apb_write[1];
  assign pv_offset_write[BRIDGE_MASTER] = bridge_write[1];
  assign ev_offset_write[APB_MASTER]    = apb_write[2];
  assign ev_offset_write[BRIDGE_MASTER] = bridge_write[2];

  // ---------------------------------------------------------------------------
  // Configuration
  // ---------------------------------------------------------------------------
  // Each field is merged with its own old value, so the store data does not
  // wait for the read multiplexer. The reference codes load their next values.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      cfg <= CFG_RESET;
    end else begin
      cfg.nominal_ref <= code_next[0];
      cfg.pv_offset   <= code_next[1];
      cfg.ev_offset   <= code_next[2];
      if (cfg_write) begin
        if (cfg_selected[CFG_RD_WAIT_INDEX]) begin
          cfg.rd_wait <= RD_WAIT_W'(merge(32'(cfg.rd_wait), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_SETTLE_MIN_INDEX]) begin
          cfg.settle_min <= SETTLE_W'(merge(32'(cfg.settle_min), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_SETTLE_TIMEOUT_INDEX]) begin
          cfg.settle_timeout <= TIMEOUT_W'(merge(32'(cfg.settle_timeout), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_HV_TIMEOUT_INDEX]) begin
          cfg.hv_timeout <= TIMEOUT_W'(merge(32'(cfg.hv_timeout), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_SUSPEND_CYCLES_INDEX]) begin
          cfg.suspend_cycles <= SUSPEND_W'(merge(32'(cfg.suspend_cycles), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_RESUME_MIN_INDEX]) begin
          cfg.resume_min <= PULSE_W'(merge(32'(cfg.resume_min), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_PREEMPT_LIMIT_INDEX]) begin
          cfg.preempt_limit <= PREEMPT_W'(merge(32'(cfg.preempt_limit), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_PROG_PULSE_INDEX]) begin
          cfg.prog_pulse <= PULSE_W'(merge(32'(cfg.prog_pulse), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_ERASE_PULSE_INDEX]) begin
          cfg.erase_pulse <= PULSE_W'(merge(32'(cfg.erase_pulse), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_PROG_MAX_PULSES_INDEX]) begin
          cfg.prog_max_pulses <= PULSE_CNT_W'(merge(32'(cfg.prog_max_pulses), acc_wdata, acc_strb));
        end
        if (cfg_selected[CFG_ERASE_MAX_PULSES_INDEX]) begin
          cfg.erase_max_pulses <=
              PULSE_CNT_W'(merge(32'(cfg.erase_max_pulses), acc_wdata, acc_strb));
        end
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Read data per master
  // ---------------------------------------------------------------------------
  for (genvar master = 0; master < MASTERS; master++) begin : g_read
    logic        read_only;
    logic [31:0] cfg_word;

    always_comb begin
      cfg_word = '0;
      case (cfg_index[master])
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

    always_comb begin
      local_hit[master]   = 1'b0;
      local_rdata[master] = '0;
      read_only           = 1'b0;

      if (global_window[master]) begin
        local_hit[master] = 1'b1;
        case (global_index[master])
          ID_INDEX: begin
            local_rdata[master] = ID_VALUE;
            read_only           = 1'b1;
          end
          STATUS_INDEX: begin
            local_rdata[master][STATUS_W-1:0] = status_word;
            read_only                         = 1'b1;
          end
          TEST_CTRL_INDEX: local_rdata[master][0] = test_mode;
          TEST_LOCK_INDEX: local_rdata[master][0] = test_lock;
          default:         local_hit[master] = 1'b0;
        endcase
      end

      if (cfg_hit[master]) begin
        local_hit[master]   = 1'b1;
        local_rdata[master] = cfg_word;
      end

      if (cam_window[master]) begin
        local_hit[master]                  = 1'b1;
        read_only                          = 1'b1;
        local_rdata[master][LSECT_W-1:0]   = cam_act_lsect[cam_index[master]];
        local_rdata[master][CAM_VALID_BIT] = cam_act_valid[cam_index[master]];
      end
    end

    assign local_error[master] = (master_write[master] && read_only) || key_refused[master];
  end

endmodule
