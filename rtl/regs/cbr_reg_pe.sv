// =============================================================================
// cbr_reg_pe.sv : program and erase command slots
// =============================================================================

module cbr_reg_pe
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
    cbr_cam_if.user  lk_0,
    cbr_cam_if.user  lk_1,
    cbr_pe_if.issuer pe_0,
    cbr_pe_if.issuer pe_1,

    // bank state and interrupt events
    input  logic [NUM_BANKS-1:0] bank_ready,
    input  logic [NUM_BANKS-1:0] rec_busy,
    input  logic [NUM_BANKS-1:0] rec_flag_error,
    output logic [NUM_BANKS-1:0] engine_busy,
    output logic [NUM_BANKS-1:0] pe_done_event,
    output logic [NUM_BANKS-1:0] pe_error_event,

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
    input logic [  LSECT_W-1:0] repair_hold_lsect
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned DATA_WORDS = DATA_W / 32;

  localparam logic [4:0] PE_WINDOW = 5'b00010;  // 0x100 to 0x17f, 0x40 a bank
  localparam logic [3:0] PE_ADDR_INDEX = 4'd0;
  localparam logic [3:0] PE_DATA_INDEX = 4'd1;
  localparam logic [3:0] PE_CTRL_INDEX = 4'd5;
  localparam logic [3:0] PE_STATUS_INDEX = 4'd6;
  localparam logic [3:0] PE_DATA_HI_INDEX = 4'd8;
  localparam logic [3:0] PE_RESULT_INDEX = 4'd12;

  // field positions
  localparam int unsigned ADDR_SECT_LSB = 16;
  localparam int unsigned ADDR_PHYS_BIT = 31;
  localparam int unsigned PE_START_BIT = 8;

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
  logic       [NUM_BANKS-1:0]                  pe_cmd_ready;
  logic       [NUM_BANKS-1:0]                  pe_done;
  pe_status_e [NUM_BANKS-1:0]                  pe_status;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0] pe_pulses;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0] pe_pulses_hi;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0] pe_unverified;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0] pe_unverified_hi;

  logic       [NUM_BANKS-1:0]                  cmd_valid;
  pe_op_e     [NUM_BANKS-1:0]                  cmd_op;
  maddr_t     [NUM_BANKS-1:0]                  cmd_addr;
  logic       [NUM_BANKS-1:0][    PSECT_W-1:0] live_psect;
  line_t      [NUM_BANKS-1:0]                  cmd_data;
  line_t      [NUM_BANKS-1:0]                  cmd_data_hi;
  logic       [NUM_BANKS-1:0]                  cmd_lsect_valid;
  logic       [NUM_BANKS-1:0][    LSECT_W-1:0] cmd_lsect;
  logic       [NUM_BANKS-1:0]                  pe_held;

  assign engine_busy[0]       = pe_0.busy;
  assign engine_busy[1]       = pe_1.busy;

  assign pe_cmd_ready[0]      = pe_0.cmd_ready;
  assign pe_cmd_ready[1]      = pe_1.cmd_ready;
  assign pe_done[0]           = pe_0.done;
  assign pe_done[1]           = pe_1.done;
  assign pe_status[0]         = pe_0.status;
  assign pe_status[1]         = pe_1.status;
  assign pe_pulses[0]         = pe_0.pulses;
  assign pe_pulses[1]         = pe_1.pulses;
  assign pe_pulses_hi[0]      = pe_0.pulses_hi;
  assign pe_pulses_hi[1]      = pe_1.pulses_hi;
  assign pe_unverified[0]     = pe_0.unverified;
  assign pe_unverified[1]     = pe_1.unverified;
  assign pe_unverified_hi[0]  = pe_0.unverified_hi;
  assign pe_unverified_hi[1]  = pe_1.unverified_hi;

  assign pe_0.cmd_valid       = cmd_valid[0] && !rec_busy[0] && !rec_flag_error[0] && !pe_held[0];
  assign pe_0.cmd_op          = cmd_op[0];
  assign pe_0.cmd_addr        = '{psect: live_psect[0], line: cmd_addr[0].line};
  assign pe_0.cmd_data        = cmd_data[0];
  assign pe_0.cmd_lsect_valid = cmd_lsect_valid[0];
  assign pe_0.cmd_lsect       = cmd_lsect[0];
  assign pe_0.cmd_data_hi     = cmd_data_hi[0];
  assign pe_1.cmd_valid       = cmd_valid[1] && !rec_busy[1] && !rec_flag_error[1] && !pe_held[1];
  assign pe_1.cmd_op          = cmd_op[1];
  assign pe_1.cmd_addr        = '{psect: live_psect[1], line: cmd_addr[1].line};
  assign pe_1.cmd_data        = cmd_data[1];
  assign pe_1.cmd_lsect_valid = cmd_lsect_valid[1];
  assign pe_1.cmd_lsect       = cmd_lsect[1];
  assign pe_1.cmd_data_hi     = cmd_data_hi[1];

  // ---------------------------------------------------------------------------
  // Decode
  // ---------------------------------------------------------------------------
  logic              acc_store;
  logic              pe_refuse;
  logic              pe_window_hit;
  logic [BANK_W-1:0] pe_bank;
  logic [       3:0] pe_index;

  // The start checks are the only refusal of a writable register here, and
  // they refuse only PE_CTRL. The stores leave out the rest of the error
  // tree, and the address and data words leave out the start checks too.
  assign acc_store     = acc_valid && acc_write && !pe_refuse;
  assign pe_window_hit = acc_addr[11:7] == PE_WINDOW;
  assign pe_bank       = acc_addr[6];
  assign pe_index      = acc_addr[5:2];

  // ---------------------------------------------------------------------------
  // Program and erase slots
  // ---------------------------------------------------------------------------
  logic       [NUM_BANKS-1:0][     LINE_W-1:0]       pe_line;
  logic       [NUM_BANKS-1:0][    PSECT_W-1:0]       pe_sect;
  logic       [NUM_BANKS-1:0]                        pe_phys;
  logic       [NUM_BANKS-1:0][ DATA_WORDS-1:0][31:0] pe_data;
  logic       [NUM_BANKS-1:0][ DATA_WORDS-1:0][31:0] pe_data_hi;
  logic       [NUM_BANKS-1:0]                        pe_op;
  logic       [NUM_BANKS-1:0]                        pe_translate;
  logic       [NUM_BANKS-1:0]                        pe_outstanding;
  logic       [NUM_BANKS-1:0]                        pe_slot_busy;
  logic       [NUM_BANKS-1:0]                        pe_slot_done;
  pe_status_e [NUM_BANKS-1:0]                        pe_last_status;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0]       pe_last_pulses;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0]       pe_last_pulses_hi;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0]       pe_last_unverified;
  logic       [NUM_BANKS-1:0][PULSE_CNT_W-1:0]       pe_last_unverified_hi;

  logic       [         31:0]                        pe_rdata;
  logic                                              pe_start_request;
  logic       [NUM_BANKS-1:0]                        pe_start;
  logic       [NUM_BANKS-1:0]                        pe_ended;
  logic       [NUM_BANKS-1:0]                        pe_cancel;
  logic       [NUM_BANKS-1:0]                        pe_taken;

  // accessed slot
  always_comb begin
    pe_rdata = '0;
    if (pe_window_hit) begin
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
        end
        PE_DATA_HI_INDEX, PE_DATA_HI_INDEX + 4'd1, PE_DATA_HI_INDEX + 4'd2, PE_DATA_HI_INDEX + 4'd3: begin
          pe_rdata = pe_data_hi[pe_bank][2'(pe_index-PE_DATA_HI_INDEX)];
        end
        PE_RESULT_INDEX: begin
          pe_rdata[31:24] = pe_last_pulses_hi[pe_bank];
          pe_rdata[23:16] = pe_last_unverified_hi[pe_bank];
          pe_rdata[7:0]   = pe_last_unverified[pe_bank];
        end
        default:       ;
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
    logic        word_write;
    logic        next_op;
    logic [31:0] addr_word;

    assign slot_write = acc_store && pe_window_hit && pe_bank == BANK_W'(bank);
    assign word_write = acc_valid && acc_write && pe_window_hit && pe_bank == BANK_W'(bank);
    assign pe_start[bank] = pe_start_request && !pe_refuse && pe_bank == BANK_W'(bank);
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
        pe_line[bank]    <= '0;
        pe_sect[bank]    <= '0;
        pe_phys[bank]    <= 1'b0;
        pe_data[bank]    <= '0;
        pe_data_hi[bank] <= '0;
        pe_op[bank]      <= 1'b0;
      end else begin
        if (slot_write && pe_index == PE_CTRL_INDEX) begin
          pe_op[bank] <= next_op;
        end
        if (word_write && pe_index == PE_ADDR_INDEX) begin
          pe_line[bank] <= addr_word[LINE_W-1:0];
          pe_sect[bank] <= addr_word[ADDR_SECT_LSB+:PSECT_W];
          pe_phys[bank] <= addr_word[ADDR_PHYS_BIT];
        end
        // each word merges with its own old value, not the read multiplexer
        for (int word = 0; word < DATA_WORDS; word++) begin
          if (word_write && pe_index == PE_DATA_INDEX + 4'(word)) begin
            pe_data[bank][word] <= merge(pe_data[bank][word], acc_wdata, acc_strb);
          end
          if (word_write && pe_index == PE_DATA_HI_INDEX + 4'(word)) begin
            pe_data_hi[bank][word] <= merge(pe_data_hi[bank][word], acc_wdata, acc_strb);
          end
        end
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
        cmd_data_hi[bank]     <= '0;
        cmd_lsect_valid[bank] <= 1'b0;
        cmd_lsect[bank]       <= '0;
        pe_outstanding[bank]  <= 1'b0;
      end else begin
        if (pe_start[bank]) begin
          pe_translate[bank] <= 1'b1;
        end

        // The command fields are only used once the slot is busy, so they
        // follow the slot registers while it is idle and any start request,
        // refused or not. This keeps the decode and the refusal logic off
        // their enables.
        if (!pe_slot_busy[bank]) begin
          cmd_addr[bank].psect  <= pe_sect[bank];
          cmd_data[bank]        <= pe_data[bank];
          cmd_data_hi[bank]     <= pe_data_hi[bank];
          cmd_lsect_valid[bank] <= !pe_phys[bank];
          cmd_lsect[bank]       <= pe_sect[bank][LSECT_W-1:0];
        end
        if (pe_start_request && pe_bank == BANK_W'(bank) && !pe_slot_busy[bank]) begin
          cmd_op[bank]        <= next_op ? PE_ERASE : PE_PROG;
          cmd_addr[bank].line <= next_op ? '0 : pe_line[bank];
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
        pe_slot_done[bank]          <= 1'b0;
        pe_last_status[bank]        <= PE_OK;
        pe_last_pulses[bank]        <= '0;
        pe_last_pulses_hi[bank]     <= '0;
        pe_last_unverified[bank]    <= '0;
        pe_last_unverified_hi[bank] <= '0;
      end else begin
        if (pe_start[bank]) begin
          pe_slot_done[bank]          <= 1'b0;
          pe_last_status[bank]        <= PE_OK;
          pe_last_pulses[bank]        <= '0;
          pe_last_pulses_hi[bank]     <= '0;
          pe_last_unverified[bank]    <= '0;
          pe_last_unverified_hi[bank] <= '0;
        end else if (pe_ended[bank]) begin
          pe_slot_done[bank]          <= 1'b1;
          pe_last_status[bank]        <= pe_status[bank];
          pe_last_pulses[bank]        <= pe_pulses[bank];
          pe_last_pulses_hi[bank]     <= pe_pulses_hi[bank];
          pe_last_unverified[bank]    <= pe_unverified[bank];
          pe_last_unverified_hi[bank] <= pe_unverified_hi[bank];
        end else if (pe_cancel[bank]) begin
          pe_slot_done[bank]          <= 1'b1;
          pe_last_status[bank]        <= PE_ABORTED;
          pe_last_pulses[bank]        <= '0;
          pe_last_pulses_hi[bank]     <= '0;
          pe_last_unverified[bank]    <= '0;
          pe_last_unverified_hi[bank] <= '0;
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
    assign pe_cand_data_hi[bank] = cmd_data_hi[bank];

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
  // Response per master
  // ---------------------------------------------------------------------------
  // Each master's hit and refusal are decoded from its own address and data,
  // so the APB select meets only the response flops of the port. The slot
  // stores use the multiplexed decode above.
  assign acc_rdata = pe_rdata;

  for (genvar master = 0; master < MASTERS; master++) begin : g_response
    logic [ADDR_W-1:2] addr;
    logic              window_hit;
    logic [BANK_W-1:0] bank;
    logic [       3:0] index;
    logic              hit;
    logic              read_only;
    logic              start_request;
    logic              refuse;

    assign addr = master_addr[master];
    assign window_hit = addr[11:7] == PE_WINDOW;
    assign bank = addr[6];
    assign index = addr[5:2];
    assign hit        = window_hit &&
                        (index == PE_ADDR_INDEX || index == PE_CTRL_INDEX || index == PE_STATUS_INDEX ||
                         (index >= PE_DATA_INDEX && index <= PE_DATA_INDEX + 4'd3) ||
                         (index >= PE_DATA_HI_INDEX && index <= PE_DATA_HI_INDEX + 4'd3) ||
                         index == PE_RESULT_INDEX);
    assign read_only = index == PE_STATUS_INDEX || index == PE_RESULT_INDEX;

    assign start_request = master_write[master] && window_hit && index == PE_CTRL_INDEX &&
                           master_strb[master][1] && master_wdata[master][PE_START_BIT];
    assign refuse        = start_request &&
                           (pe_slot_busy[bank] || engine_busy[bank] ||
                            !bank_ready[bank] || rec_flag_error[bank] ||
                            (pe_phys[bank] && (!test_mode || pe_sect[bank] > PSECT_W'(PSECT_LAST))) ||
                            (!pe_phys[bank] && pe_sect[bank][PSECT_W-1]));

    // errors are decided before any store, so a refused access changes nothing
    assign master_hit[master] = hit;
    assign master_error[master] = hit && ((master_write[master] && read_only) || refuse);
  end

endmodule
