// =============================================================================
// cbr_reg_cmd.sv : command registers for program, raw read, record write
// =============================================================================

module cbr_reg_cmd
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W = 12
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
    output logic              acc_hit,
    output logic [      31:0] acc_rdata,
    output logic              acc_error,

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

    // sector under relocation
    input logic [NUM_BANKS-1:0] repair_hold,
    input logic [  LSECT_W-1:0] repair_hold_lsect
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_WORDS = DATA_W / 32;
  localparam int unsigned CODE_WORDS = (CODE_W + 31) / 32;

  localparam logic [4:0] PE_WINDOW = 5'b00010;  // 0x100 to 0x17f, 0x40 a bank
  localparam logic [3:0] PE_ADDR_INDEX = 4'd0;
  localparam logic [3:0] PE_DATA_INDEX = 4'd1;
  localparam logic [3:0] PE_CTRL_INDEX = 4'd5;
  localparam logic [3:0] PE_STATUS_INDEX = 4'd6;

  localparam logic [5:0] RAW_WINDOW = 6'b001000;  // 0x200 to 0x23f
  localparam logic [3:0] RAW_ADDR_INDEX = 4'd0;
  localparam logic [3:0] RAW_CTRL_INDEX = 4'd1;
  localparam logic [3:0] RAW_STATUS_INDEX = 4'd2;
  localparam logic [3:0] RAW_DATA_INDEX = 4'd3;
  localparam logic [3:0] RAW_CORR_INDEX = 4'd8;

  localparam logic [3:0] REC_WINDOW = 4'h3;  // 0x300 to 0x3ff, 0x80 a bank
  localparam logic [4:0] REC_STATE_INDEX = 5'd0;
  localparam logic [4:0] REC_SPARE_INDEX = 5'd1;
  localparam logic [4:0] REC_TABLE_INDEX = 5'd16;
  localparam logic [4:0] REC_CTRL_INDEX = 5'd24;
  localparam logic [4:0] REC_STATUS_INDEX = 5'd25;

  // field positions
  localparam int unsigned ADDR_SECT_LSB = 16;
  localparam int unsigned ADDR_PHYS_BIT = 31;
  localparam int unsigned RAW_BANK_BIT = 28;
  localparam int unsigned PE_START_BIT = 8;
  localparam int unsigned RAW_VOTES_LSB = 8;
  localparam int unsigned RAW_START_BIT = 16;
  localparam int unsigned SPARE_STATE_LSB = LSECT_W;
  localparam logic [1:0] VOTES_INVALID = 2'd3;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // ---------------------------------------------------------------------------
  // Interface bundles as bank arrays
  // ---------------------------------------------------------------------------
  logic         [NUM_BANKS-1:0]                  pe_cmd_ready;
  logic         [NUM_BANKS-1:0]                  pe_done;
  pe_status_e   [NUM_BANKS-1:0]                  pe_status;
  logic         [NUM_BANKS-1:0][PULSE_CNT_W-1:0] pe_pulses;

  logic         [NUM_BANKS-1:0]                  raw_req_ready;
  logic         [NUM_BANKS-1:0]                  raw_rsp_valid;
  bank_rsp_e    [NUM_BANKS-1:0]                  raw_rsp_status;
  codeword_t    [NUM_BANKS-1:0]                  raw_rsp_voted;
  line_t        [NUM_BANKS-1:0]                  raw_rsp_data;
  logic         [NUM_BANKS-1:0]                  raw_rsp_single;
  logic         [NUM_BANKS-1:0]                  raw_rsp_double;
  logic         [NUM_BANKS-1:0][     SYND_W-1:0] raw_rsp_syndrome;

  logic         [NUM_BANKS-1:0]                  rec_cmd_ready;
  logic         [NUM_BANKS-1:0]                  rec_done;
  logic         [NUM_BANKS-1:0]                  rec_committed;
  logic         [NUM_BANKS-1:0]                  rec_fail;
  logic         [NUM_BANKS-1:0]                  rec_flag_error;
  spare_table_t [NUM_BANKS-1:0]                  rec_table;
  logic         [NUM_BANKS-1:0][      SEQ_W-1:0] rec_seq;
  logic         [NUM_BANKS-1:0][       SLOT_W:0] rec_next_slot;
  logic         [NUM_BANKS-1:0]                  rec_boot_rewrite;

  logic         [NUM_BANKS-1:0]                  cmd_valid;
  pe_op_e       [NUM_BANKS-1:0]                  cmd_op;
  maddr_t       [NUM_BANKS-1:0]                  cmd_addr;
  logic         [NUM_BANKS-1:0][    PSECT_W-1:0] live_psect;
  line_t        [NUM_BANKS-1:0]                  cmd_data;
  logic         [NUM_BANKS-1:0]                  cmd_lsect_valid;
  logic         [NUM_BANKS-1:0][    LSECT_W-1:0] cmd_lsect;
  logic         [NUM_BANKS-1:0]                  pe_held;

  logic         [NUM_BANKS-1:0]                  raw_req_valid;
  maddr_t                                        raw_req_addr;
  ref_t                                          raw_req_ref;
  vote_e                                         raw_req_votes;

  logic         [NUM_BANKS-1:0]                  rec_cmd_valid;
  spare_table_t [NUM_BANKS-1:0]                  rec_write_table;

  assign bank_ready[0]        = rec_0.ready;
  assign bank_ready[1]        = rec_1.ready;
  assign engine_busy[0]       = pe_0.busy;
  assign engine_busy[1]       = pe_1.busy;
  assign rec_busy[0]          = rec_0.busy;
  assign rec_busy[1]          = rec_1.busy;

  assign pe_cmd_ready[0]      = pe_0.cmd_ready;
  assign pe_cmd_ready[1]      = pe_1.cmd_ready;
  assign pe_done[0]           = pe_0.done;
  assign pe_done[1]           = pe_1.done;
  assign pe_status[0]         = pe_0.status;
  assign pe_status[1]         = pe_1.status;
  assign pe_pulses[0]         = pe_0.pulses;
  assign pe_pulses[1]         = pe_1.pulses;

  assign pe_0.cmd_valid       = cmd_valid[0] && !rec_busy[0] && !rec_flag_error[0] && !pe_held[0];
  assign pe_0.cmd_op          = cmd_op[0];
  assign pe_0.cmd_addr        = '{psect: live_psect[0], line: cmd_addr[0].line};
  assign pe_0.cmd_data        = cmd_data[0];
  assign pe_0.cmd_lsect_valid = cmd_lsect_valid[0];
  assign pe_0.cmd_lsect       = cmd_lsect[0];
  assign pe_1.cmd_valid       = cmd_valid[1] && !rec_busy[1] && !rec_flag_error[1] && !pe_held[1];
  assign pe_1.cmd_op          = cmd_op[1];
  assign pe_1.cmd_addr        = '{psect: live_psect[1], line: cmd_addr[1].line};
  assign pe_1.cmd_data        = cmd_data[1];
  assign pe_1.cmd_lsect_valid = cmd_lsect_valid[1];
  assign pe_1.cmd_lsect       = cmd_lsect[1];

  assign raw_req_ready[0]     = raw_0.req_ready;
  assign raw_req_ready[1]     = raw_1.req_ready;
  assign raw_rsp_valid[0]     = raw_0.rsp_valid;
  assign raw_rsp_valid[1]     = raw_1.rsp_valid;
  assign raw_rsp_status[0]    = raw_0.rsp_status;
  assign raw_rsp_status[1]    = raw_1.rsp_status;
  assign raw_rsp_voted[0]     = raw_0.rsp_voted;
  assign raw_rsp_voted[1]     = raw_1.rsp_voted;
  assign raw_rsp_data[0]      = raw_0.rsp_data;
  assign raw_rsp_data[1]      = raw_1.rsp_data;
  assign raw_rsp_single[0]    = raw_0.rsp_single;
  assign raw_rsp_single[1]    = raw_1.rsp_single;
  assign raw_rsp_double[0]    = raw_0.rsp_double;
  assign raw_rsp_double[1]    = raw_1.rsp_double;
  assign raw_rsp_syndrome[0]  = raw_0.rsp_syndrome;
  assign raw_rsp_syndrome[1]  = raw_1.rsp_syndrome;

  assign raw_0.req_valid      = raw_req_valid[0];
  assign raw_0.req_op         = OP_READ;
  assign raw_0.req_addr       = raw_req_addr;
  assign raw_0.req_ref        = raw_req_ref;
  assign raw_0.req_votes      = raw_req_votes;
  assign raw_0.req_mask       = '0;
  assign raw_1.req_valid      = raw_req_valid[1];
  assign raw_1.req_op         = OP_READ;
  assign raw_1.req_addr       = raw_req_addr;
  assign raw_1.req_ref        = raw_req_ref;
  assign raw_1.req_votes      = raw_req_votes;
  assign raw_1.req_mask       = '0;

  assign rec_cmd_ready[0]     = rec_0.cmd_ready;
  assign rec_cmd_ready[1]     = rec_1.cmd_ready;
  assign rec_done[0]          = rec_0.done;
  assign rec_done[1]          = rec_1.done;
  assign rec_committed[0]     = rec_0.committed;
  assign rec_committed[1]     = rec_1.committed;
  assign rec_fail[0]          = rec_0.error;
  assign rec_fail[1]          = rec_1.error;
  assign rec_flag_error[0]    = rec_0.rec_error;
  assign rec_flag_error[1]    = rec_1.rec_error;
  assign rec_table[0]         = rec_0.table_;
  assign rec_table[1]         = rec_1.table_;
  assign rec_seq[0]           = rec_0.seq;
  assign rec_seq[1]           = rec_1.seq;
  assign rec_next_slot[0]     = rec_0.next_slot;
  assign rec_next_slot[1]     = rec_1.next_slot;
  assign rec_boot_rewrite[0]  = rec_0.boot_rewrite;
  assign rec_boot_rewrite[1]  = rec_1.boot_rewrite;

  assign rec_0.cmd_valid      = rec_cmd_valid[0];
  assign rec_0.cmd_table      = rec_write_table[0];
  assign rec_1.cmd_valid      = rec_cmd_valid[1];
  assign rec_1.cmd_table      = rec_write_table[1];

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              acc_store;
  logic              pe_window_hit;
  logic [BANK_W-1:0] pe_bank;
  logic [       3:0] pe_index;
  logic              raw_window_hit;
  logic [       3:0] raw_index;
  logic              rec_window_hit;
  logic [BANK_W-1:0] rec_bank;
  logic [       4:0] rec_index;

  assign acc_store      = acc_valid && acc_write && !acc_error;

  assign pe_window_hit  = acc_addr[11:7] == PE_WINDOW;
  assign pe_bank        = acc_addr[6];
  assign pe_index       = acc_addr[5:2];
  assign raw_window_hit = acc_addr[11:6] == RAW_WINDOW;
  assign raw_index      = acc_addr[5:2];
  assign rec_window_hit = acc_addr[11:8] == REC_WINDOW;
  assign rec_bank       = acc_addr[7];
  assign rec_index      = acc_addr[6:2];

  // ---------------------------------------------------------------------------
  // Program and erase slots
  // ---------------------------------------------------------------------------
  logic       [NUM_BANKS-1:0][     LINE_W-1:0]       pe_line;
  logic       [NUM_BANKS-1:0][    PSECT_W-1:0]       pe_sect;
  logic       [NUM_BANKS-1:0]                        pe_phys;
  logic       [NUM_BANKS-1:0][ DATA_WORDS-1:0][31:0] pe_data;
  logic       [NUM_BANKS-1:0]                        pe_op;
  logic       [NUM_BANKS-1:0]                        pe_translate;
  logic       [NUM_BANKS-1:0]                        pe_outstanding;
  logic       [NUM_BANKS-1:0]                        pe_slot_busy;
  logic       [NUM_BANKS-1:0]                        pe_slot_done;
  pe_status_e [NUM_BANKS-1:0]                        pe_last_status;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0]       pe_last_pulses;

  logic                                              pe_hit;
  logic       [         31:0]                        pe_rdata;
  logic                                              pe_read_only;
  logic                                              pe_start_request;
  logic                                              pe_refuse;
  logic       [NUM_BANKS-1:0]                        pe_start;
  logic       [NUM_BANKS-1:0]                        pe_ended;
  logic       [NUM_BANKS-1:0]                        pe_cancel;
  logic       [NUM_BANKS-1:0]                        pe_taken;

  // accessed slot
  always_comb begin
    pe_hit       = 1'b0;
    pe_rdata     = '0;
    pe_read_only = 1'b0;
    if (pe_window_hit) begin
      pe_hit = 1'b1;
      case (pe_index)
        PE_ADDR_INDEX: begin
          pe_rdata[LINE_W-1:0]             = pe_line[pe_bank];
          pe_rdata[ADDR_SECT_LSB+:PSECT_W] = pe_sect[pe_bank];
          pe_rdata[ADDR_PHYS_BIT]          = pe_phys[pe_bank];
        end
        PE_DATA_INDEX, PE_DATA_INDEX + 4'd1, PE_DATA_INDEX + 4'd2, PE_DATA_INDEX + 4'd3: begin
          pe_rdata = pe_data[pe_bank][2'(pe_index-PE_DATA_INDEX)];
        end
        PE_CTRL_INDEX: pe_rdata[0] = pe_op[pe_bank];
        PE_STATUS_INDEX: begin
          pe_rdata[0]     = pe_slot_busy[pe_bank];
          pe_rdata[1]     = pe_slot_done[pe_bank];
          pe_rdata[2]     = engine_busy[pe_bank];
          pe_rdata[6:4]   = pe_last_status[pe_bank];
          pe_rdata[23:16] = pe_last_pulses[pe_bank];
          pe_read_only    = 1'b1;
        end
        default:       pe_hit = 1'b0;
      endcase
    end
  end

  // start checks
  logic [PSECT_W-1:0] start_sect;
  logic               start_phys;

  assign start_sect = pe_sect[pe_bank];
  assign start_phys = pe_phys[pe_bank];
  assign pe_start_request = acc_valid && acc_write && pe_window_hit && pe_index == PE_CTRL_INDEX &&
                            acc_strb[1] && acc_wdata[PE_START_BIT];
  assign pe_refuse        = pe_start_request &&
                            (pe_slot_busy[pe_bank] || engine_busy[pe_bank] ||
                             !bank_ready[pe_bank] || rec_flag_error[pe_bank] ||
                             (start_phys && (!test_mode || start_sect > PSECT_W'(PSECT_LAST))) ||
                             (!start_phys && start_sect[PSECT_W-1]));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_pe
    logic        slot_write;
    logic        next_op;
    logic [31:0] addr_word;

    assign slot_write = acc_store && pe_window_hit && pe_bank == BANK_W'(bank);
    assign pe_start[bank] = pe_start_request && !acc_error && pe_bank == BANK_W'(bank);
    assign pe_ended[bank] = pe_outstanding[bank] && pe_done[bank];

    // A record error leaves a mapping that a later boot may change, so a
    // command not yet taken by the engine is dropped.
    assign pe_cancel[bank] = rec_flag_error[bank] &&
        (pe_translate[bank] || (cmd_valid[bank] && !pe_taken[bank]));

    // A user command waits while the record store is busy, so it never lands
    // between the copies of a record. A logical command also waits while its
    // sector is relocated, and the hold is checked in the cycle the engine
    // would take it because a command may already wait when the repair starts.
    assign pe_held[bank] = repair_hold[bank] && cmd_lsect_valid[bank] &&
        cmd_lsect[bank] == repair_hold_lsect;
    assign pe_taken[bank] = cmd_valid[bank] && pe_cmd_ready[bank] && !rec_busy[bank] &&
        !rec_flag_error[bank] && !pe_held[bank];
    assign pe_slot_busy[bank] = pe_translate[bank] || cmd_valid[bank] || pe_outstanding[bank];
    assign next_op = acc_strb[0] ? acc_wdata[0] : pe_op[bank];
    assign addr_word = merge(
        {pe_phys[bank], 6'd0, pe_sect[bank], 7'd0, pe_line[bank]}, acc_wdata, acc_strb
    );

    // registers
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pe_line[bank] <= '0;
        pe_sect[bank] <= '0;
        pe_phys[bank] <= 1'b0;
        pe_data[bank] <= '0;
        pe_op[bank]   <= 1'b0;
      end else if (slot_write) begin
        case (pe_index)
          PE_ADDR_INDEX: begin
            pe_line[bank] <= addr_word[LINE_W-1:0];
            pe_sect[bank] <= addr_word[ADDR_SECT_LSB+:PSECT_W];
            pe_phys[bank] <= addr_word[ADDR_PHYS_BIT];
          end
          PE_DATA_INDEX, PE_DATA_INDEX + 4'd1, PE_DATA_INDEX + 4'd2, PE_DATA_INDEX + 4'd3: begin
            pe_data[bank][2'(pe_index-PE_DATA_INDEX)] <=
                merge(pe_data[bank][2'(pe_index-PE_DATA_INDEX)], acc_wdata, acc_strb);
          end
          PE_CTRL_INDEX: pe_op[bank] <= next_op;
          default: ;
        endcase
      end
    end

    // command issue: capture at start, translate through the CAM one cycle later
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pe_translate[bank]    <= 1'b0;
        cmd_valid[bank]       <= 1'b0;
        cmd_op[bank]          <= PE_PROG;
        cmd_addr[bank]        <= '0;
        cmd_data[bank]        <= '0;
        cmd_lsect_valid[bank] <= 1'b0;
        cmd_lsect[bank]       <= '0;
        pe_outstanding[bank]  <= 1'b0;
      end else begin
        if (pe_start[bank]) begin
          pe_translate[bank]    <= 1'b1;
          cmd_op[bank]          <= next_op ? PE_ERASE : PE_PROG;
          cmd_addr[bank].psect  <= pe_sect[bank];
          cmd_addr[bank].line   <= next_op ? '0 : pe_line[bank];
          cmd_data[bank]        <= pe_data[bank];
          cmd_lsect_valid[bank] <= !pe_phys[bank];
          cmd_lsect[bank]       <= pe_sect[bank][LSECT_W-1:0];
        end

        if (pe_cancel[bank]) begin
          pe_translate[bank] <= 1'b0;
          cmd_valid[bank]    <= 1'b0;
        end else if (pe_translate[bank]) begin
          pe_translate[bank] <= 1'b0;
          cmd_valid[bank]    <= 1'b1;
        end

        if (pe_taken[bank]) begin
          cmd_valid[bank]      <= 1'b0;
          pe_outstanding[bank] <= 1'b1;
        end

        if (pe_ended[bank]) begin
          pe_outstanding[bank] <= 1'b0;
        end
      end
    end

    // result
    always_ff @(posedge clk) begin
      if (!rst_n) begin
        pe_slot_done[bank]   <= 1'b0;
        pe_last_status[bank] <= PE_OK;
        pe_last_pulses[bank] <= '0;
      end else begin
        if (pe_start[bank]) begin
          pe_slot_done[bank]   <= 1'b0;
          pe_last_status[bank] <= PE_OK;
          pe_last_pulses[bank] <= '0;
        end else if (pe_ended[bank]) begin
          pe_slot_done[bank]   <= 1'b1;
          pe_last_status[bank] <= pe_status[bank];
          pe_last_pulses[bank] <= pe_pulses[bank];
        end else if (pe_cancel[bank]) begin
          pe_slot_done[bank]   <= 1'b1;
          pe_last_status[bank] <= PE_ABORTED;
          pe_last_pulses[bank] <= '0;
        end
      end
    end

    // repair candidate
    assign pe_cand_event[bank] = pe_ended[bank] && pe_status[bank] == PE_EXHAUSTED &&
        cmd_lsect_valid[bank];
    assign pe_cand_op[bank] = cmd_op[bank];
    assign pe_active[bank] = pe_outstanding[bank] && cmd_lsect_valid[bank];
    assign pe_lsect[bank] = cmd_lsect[bank];
    assign pe_cand_line[bank] = cmd_addr[bank].line;
    assign pe_cand_data[bank] = cmd_data[bank];

    assign pe_done_event[bank] = pe_ended[bank] || pe_cancel[bank];
    assign pe_error_event[bank] = (pe_ended[bank] && pe_status[bank] != PE_OK) || pe_cancel[bank];
  end : g_pe

  // Logical commands are looked up again in every cycle until the engine takes
  // them, so a CAM swap while a command waits redirects it.
  assign lk_0.bank = BANK_W'(0);
  assign lk_0.lsect = cmd_lsect[0];
  assign lk_1.bank = BANK_W'(1);
  assign lk_1.lsect = cmd_lsect[1];

  assign live_psect[0] = cmd_lsect_valid[0] ? lk_0.psect : cmd_addr[0].psect;
  assign live_psect[1] = cmd_lsect_valid[1] ? lk_1.psect : cmd_addr[1].psect;

  // ---------------------------------------------------------------------------
  // Raw read
  // ---------------------------------------------------------------------------
  logic      [ LINE_W-1:0]       raw_line;
  logic      [PSECT_W-1:0]       raw_sect;
  logic      [ BANK_W-1:0]       raw_bank;
  ref_t                          raw_ref;
  logic      [        1:0]       raw_votes;
  logic                          raw_waiting;
  logic      [ BANK_W-1:0]       raw_active_bank;
  logic                          raw_done;
  logic                          raw_single;
  logic                          raw_double;
  bank_rsp_e                     raw_status;
  logic      [ SYND_W-1:0]       raw_syndrome;
  codeword_t                     raw_voted;
  line_t                         raw_corrected;

  logic                          raw_hit;
  logic      [       31:0]       raw_rdata;
  logic                          raw_read_only;
  logic                          raw_start_request;
  logic                          raw_refuse;
  logic                          raw_start;
  logic                          raw_ended;
  logic                          raw_write;
  logic      [       31:0]       raw_addr_word;
  /* verilator lint_off UNUSEDSIGNAL */
  logic      [       31:0]       raw_ctrl_word;  // only the field bits are kept
  /* verilator lint_on UNUSEDSIGNAL */
  logic      [        7:0][31:0] raw_voted_words;
  logic      [        3:0][31:0] raw_corrected_words;

  assign raw_busy            = |raw_req_valid || raw_waiting;
  // Word arrays of 2^n entries keep the register index inside the array
  assign raw_voted_words     = 256'(raw_voted);
  assign raw_corrected_words = raw_corrected;

  always_comb begin
    raw_hit       = 1'b0;
    raw_rdata     = '0;
    raw_read_only = 1'b1;
    if (raw_window_hit) begin
      raw_hit = 1'b1;
      if (raw_index == RAW_ADDR_INDEX) begin
        raw_rdata[LINE_W-1:0]             = raw_line;
        raw_rdata[ADDR_SECT_LSB+:PSECT_W] = raw_sect;
        raw_rdata[RAW_BANK_BIT]           = raw_bank;
        raw_read_only                     = 1'b0;
      end else if (raw_index == RAW_CTRL_INDEX) begin
        raw_rdata[REF_W-1:0]        = raw_ref;
        raw_rdata[RAW_VOTES_LSB+:2] = raw_votes;
        raw_read_only               = 1'b0;
      end else if (raw_index == RAW_STATUS_INDEX) begin
        raw_rdata[0]     = raw_busy;
        raw_rdata[1]     = raw_done;
        raw_rdata[2]     = raw_single;
        raw_rdata[3]     = raw_double;
        raw_rdata[5:4]   = raw_status;
        raw_rdata[24:16] = raw_syndrome;
      end else if (raw_index >= RAW_DATA_INDEX && raw_index < RAW_DATA_INDEX + 4'(CODE_WORDS)) begin
        raw_rdata = raw_voted_words[3'(raw_index-RAW_DATA_INDEX)];
      end else if (raw_index >= RAW_CORR_INDEX && raw_index < RAW_CORR_INDEX + 4'(DATA_WORDS)) begin
        raw_rdata = raw_corrected_words[2'(raw_index-RAW_CORR_INDEX)];
      end else begin
        raw_hit = 1'b0;
      end
    end
  end

  assign raw_addr_word = merge(
      {3'd0, raw_bank, 3'd0, raw_sect, 7'd0, raw_line}, acc_wdata, acc_strb
  );
  assign raw_ctrl_word = merge({22'd0, raw_votes, raw_ref}, acc_wdata, acc_strb);
  assign raw_start_request = acc_valid && acc_write && raw_window_hit &&
                             raw_index == RAW_CTRL_INDEX && acc_strb[2] && acc_wdata[RAW_START_BIT];
  assign raw_refuse = raw_start_request &&
                      (raw_busy || !bank_ready[raw_bank] ||
                       raw_ctrl_word[RAW_VOTES_LSB+:2] == VOTES_INVALID ||
                       raw_sect > PSECT_W'(PSECT_LAST));
  assign raw_write = acc_store && raw_window_hit;
  assign raw_start = raw_start_request && !acc_error;
  assign raw_ended = raw_waiting && raw_rsp_valid[raw_active_bank];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_line  <= '0;
      raw_sect  <= '0;
      raw_bank  <= '0;
      raw_ref   <= NOMINAL_REF_RESET;
      raw_votes <= '0;
    end else if (raw_write) begin
      if (raw_index == RAW_ADDR_INDEX) begin
        raw_line <= raw_addr_word[LINE_W-1:0];
        raw_sect <= raw_addr_word[ADDR_SECT_LSB+:PSECT_W];
        raw_bank <= raw_addr_word[RAW_BANK_BIT];
      end
      if (raw_index == RAW_CTRL_INDEX) begin
        raw_ref   <= raw_ctrl_word[REF_W-1:0];
        raw_votes <= raw_ctrl_word[RAW_VOTES_LSB+:2];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_req_valid   <= '0;
      raw_req_addr    <= '0;
      raw_req_ref     <= '0;
      raw_req_votes   <= VOTE_1;
      raw_waiting     <= 1'b0;
      raw_active_bank <= '0;
    end else begin
      if (raw_start) begin
        raw_req_valid[raw_bank] <= 1'b1;
        raw_req_addr            <= '{psect: raw_sect, line: raw_line};
        raw_req_ref             <= raw_ctrl_word[REF_W-1:0];
        raw_req_votes           <= vote_e'(raw_ctrl_word[RAW_VOTES_LSB+:2]);
        raw_active_bank         <= raw_bank;
      end

      if (|(raw_req_valid & raw_req_ready)) begin
        raw_req_valid <= '0;
        raw_waiting   <= 1'b1;
      end

      if (raw_ended) begin
        raw_waiting <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      raw_done      <= 1'b0;
      raw_single    <= 1'b0;
      raw_double    <= 1'b0;
      raw_status    <= RSP_OK;
      raw_syndrome  <= '0;
      raw_voted     <= '0;
      raw_corrected <= '0;
    end else if (raw_start) begin
      raw_done     <= 1'b0;
      raw_single   <= 1'b0;
      raw_double   <= 1'b0;
      raw_status   <= RSP_OK;
      raw_syndrome <= '0;
    end else if (raw_ended) begin
      raw_done      <= 1'b1;
      raw_single    <= raw_rsp_single[raw_active_bank];
      raw_double    <= raw_rsp_double[raw_active_bank];
      raw_status    <= raw_rsp_status[raw_active_bank];
      raw_syndrome  <= raw_rsp_syndrome[raw_active_bank];
      raw_voted     <= raw_rsp_voted[raw_active_bank];
      raw_corrected <= raw_rsp_data[raw_active_bank];
    end
  end

  // ---------------------------------------------------------------------------
  // Record store view and record write command
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] rec_outstanding;
  logic [NUM_BANKS-1:0] rec_slot_busy;
  logic [NUM_BANKS-1:0] rec_slot_done;
  logic [NUM_BANKS-1:0] rec_slot_committed;
  logic [NUM_BANKS-1:0] rec_slot_error;
  logic [NUM_BANKS-1:0] rec_flag_seen;
  logic [NUM_BANKS-1:0] rec_start;
  logic [NUM_BANKS-1:0] rec_ended;

  logic                 rec_hit;
  logic [         31:0] rec_rdata;
  logic                 rec_read_only;
  logic                 rec_test_only;
  logic                 rec_start_request;
  logic                 rec_refuse;
  logic [  SPARE_W-1:0] rec_spare;

  assign rec_spare = SPARE_W'(rec_index);

  always_comb begin
    rec_hit       = 1'b0;
    rec_rdata     = '0;
    rec_read_only = 1'b1;
    rec_test_only = 1'b0;
    if (rec_window_hit) begin
      rec_hit = 1'b1;
      if (rec_index == REC_STATE_INDEX) begin
        rec_rdata[SEQ_W-1:0] = rec_seq[rec_bank];
        rec_rdata[22:16]     = rec_next_slot[rec_bank];
        rec_rdata[24]        = rec_boot_rewrite[rec_bank];
        rec_rdata[25]        = rec_flag_error[rec_bank];
        rec_rdata[26]        = rec_busy[rec_bank];
        rec_rdata[27]        = bank_ready[rec_bank];
      end else if (rec_index >= REC_SPARE_INDEX && rec_index < REC_SPARE_INDEX + 5'(SPARES)) begin
        rec_rdata[LSECT_W-1:0] = rec_table[rec_bank][SPARE_W'(rec_index-REC_SPARE_INDEX)].lsect;
        rec_rdata[SPARE_STATE_LSB+:2] = rec_table[rec_bank][SPARE_W'(rec_index-REC_SPARE_INDEX)].state;
      end else if (rec_index >= REC_TABLE_INDEX && rec_index < REC_TABLE_INDEX + 5'(SPARES)) begin
        rec_rdata[LSECT_W-1:0]        = rec_write_table[rec_bank][rec_spare].lsect;
        rec_rdata[SPARE_STATE_LSB+:2] = rec_write_table[rec_bank][rec_spare].state;
        rec_read_only                 = 1'b0;
        rec_test_only                 = 1'b1;
      end else if (rec_index == REC_CTRL_INDEX) begin
        rec_read_only = 1'b0;
        rec_test_only = 1'b1;
      end else if (rec_index == REC_STATUS_INDEX) begin
        rec_rdata[0]  = rec_slot_busy[rec_bank];
        rec_rdata[1]  = rec_slot_done[rec_bank];
        rec_rdata[2]  = rec_slot_committed[rec_bank];
        rec_rdata[3]  = rec_slot_error[rec_bank];
        rec_test_only = 1'b1;
      end else begin
        rec_hit = 1'b0;
      end
    end
  end

  assign rec_start_request = acc_valid && acc_write && rec_window_hit &&
                             rec_index == REC_CTRL_INDEX && acc_strb[0] && acc_wdata[0];
  assign rec_refuse = acc_valid && acc_write && rec_window_hit &&
                      ((rec_start_request &&
                        (rec_slot_busy[rec_bank] || rec_busy[rec_bank] || !bank_ready[rec_bank] ||
                         repair_hold[rec_bank])) ||
                       (rec_index >= REC_TABLE_INDEX && rec_index < REC_TABLE_INDEX + 5'(SPARES) &&
                        rec_slot_busy[rec_bank]));

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_rec
    logic        table_write;
    /* verilator lint_off UNUSEDSIGNAL */
    logic [31:0] entry_word;  // only the field bits are kept
    /* verilator lint_on UNUSEDSIGNAL */

    assign table_write = acc_store && rec_window_hit && rec_bank == BANK_W'(bank) &&
                         rec_index >= REC_TABLE_INDEX && rec_index < REC_TABLE_INDEX + 5'(SPARES);
    assign entry_word = merge(
        {
          22'd0, rec_write_table[bank][rec_spare].state, rec_write_table[bank][rec_spare].lsect
        },
        acc_wdata,
        acc_strb
    );
    assign rec_start[bank] = rec_start_request && !acc_error && rec_bank == BANK_W'(bank);
    assign rec_ended[bank] = rec_outstanding[bank] && rec_done[bank];
    assign rec_slot_busy[bank] = rec_cmd_valid[bank] || rec_outstanding[bank];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rec_write_table[bank] <= '0;
      end else if (table_write) begin
        rec_write_table[bank][rec_spare].lsect <= entry_word[LSECT_W-1:0];
        rec_write_table[bank][rec_spare].state <= spare_state_e'(entry_word[SPARE_STATE_LSB+:2]);
      end
    end

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        rec_cmd_valid[bank]      <= 1'b0;
        rec_outstanding[bank]    <= 1'b0;
        rec_slot_done[bank]      <= 1'b0;
        rec_slot_committed[bank] <= 1'b0;
        rec_slot_error[bank]     <= 1'b0;
        rec_flag_seen[bank]      <= 1'b0;
      end else begin
        rec_flag_seen[bank] <= rec_flag_error[bank];

        if (rec_start[bank]) begin
          rec_cmd_valid[bank]      <= 1'b1;
          rec_slot_done[bank]      <= 1'b0;
          rec_slot_committed[bank] <= 1'b0;
          rec_slot_error[bank]     <= 1'b0;
        end

        if (rec_cmd_valid[bank] && rec_cmd_ready[bank]) begin
          rec_cmd_valid[bank]   <= 1'b0;
          rec_outstanding[bank] <= 1'b1;
        end

        if (rec_ended[bank]) begin
          rec_outstanding[bank]    <= 1'b0;
          rec_slot_done[bank]      <= 1'b1;
          rec_slot_committed[bank] <= rec_committed[bank];
          rec_slot_error[bank]     <= rec_fail[bank];
        end
      end
    end

    assign rec_done_event[bank] = rec_ended[bank];
    assign rec_error_event[bank] = (rec_ended[bank] && rec_fail[bank]) ||
                                   (rec_flag_error[bank] && !rec_flag_seen[bank]);
  end : g_rec

  // ---------------------------------------------------------------------------
  // Response
  // ---------------------------------------------------------------------------
  logic test_only;
  logic read_only;

  assign test_only = raw_window_hit || (rec_window_hit && rec_test_only);
  assign read_only = (pe_window_hit && pe_read_only) || (raw_window_hit && raw_read_only) ||
                     (rec_window_hit && rec_read_only);
  assign acc_hit = pe_hit || raw_hit || rec_hit;
  assign acc_rdata = pe_rdata | raw_rdata | rec_rdata;

  // errors are decided before any store, so a refused access changes nothing
  assign acc_error = acc_valid && acc_hit &&
                     ((test_only && !test_mode) || (acc_write && read_only) ||
                      pe_refuse || raw_refuse || rec_refuse);

endmodule
