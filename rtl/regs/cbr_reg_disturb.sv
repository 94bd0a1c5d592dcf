// =============================================================================
// cbr_reg_disturb.sv : read-disturb counter and refresh registers
// =============================================================================

module cbr_reg_disturb
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // request, with each master's own address
    input logic                           apb_write_access,
    input logic                           bridge_write_access,
    input logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input logic [MASTERS-1:0]             master_write,
    input logic [MASTERS-1:0][       3:0] master_strb,
    input logic [       31:0]             acc_wdata,
    input logic [        3:0]             acc_strb,

    // response per master
    output logic [MASTERS-1:0]       local_hit,
    output logic [MASTERS-1:0][31:0] local_rdata,
    output logic [MASTERS-1:0]       local_error,

    // counters and queues
    cbr_disturb_if.regs disturb_0,
    cbr_disturb_if.regs disturb_1,

    // refresh commands
    output logic                         auto_refresh,
    input  logic                         refresh_busy,
    input  logic                         refresh_clear,
    input  logic                         refresh_end,
    input  logic                         refresh_ok,
    input  logic           [ BANK_W-1:0] refresh_bank,
    input  logic                         refresh_auto,
    input  repair_status_e               result_status,
    input  logic           [SPARE_W-1:0] result_spare,
    input  logic           [  SPARE_W:0] result_retired,
    input  logic           [ LINE_W-1:0] result_fail_line,
    input  logic           [LSECT_W-1:0] result_lsect,
    input  logic           [PSECT_W-1:0] result_source
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;
  localparam int unsigned ENTRIES = NUM_BANKS * REFRESH_QUEUE;
  localparam int unsigned COUNT_W = 32;

  localparam logic [5:0] DISTURB_WINDOW = 6'b101100;  // 0xB00 to 0xB3F
  localparam logic [3:0] THRESHOLD_INDEX = 4'd0;
  localparam logic [3:0] CTRL_INDEX = 4'd1;
  localparam logic [3:0] SEL_INDEX = 4'd2;
  localparam logic [3:0] COUNT_INDEX = 4'd3;
  localparam logic [3:0] QUEUE_INDEX = 4'd4;
  localparam logic [3:0] STATUS_INDEX = 4'd5;
  localparam logic [3:0] LAST_INDEX = 4'd6;
  localparam logic [3:0] TOTAL_INDEX = 4'd7;
  localparam int unsigned ENTRY_BIT = 3;  // 0xB20 to 0xB3F, four words a bank

  // field positions
  localparam int unsigned SEL_BANK_BIT = 12;
  localparam int unsigned SEL_VALID_BIT = 31;
  localparam int unsigned QUEUE_COUNT1_LSB = 4;
  localparam int unsigned STATUS_CODE_LSB = 4;
  localparam int unsigned STATUS_RETIRED_LSB = 8;
  localparam int unsigned STATUS_SPARE_LSB = 12;
  localparam int unsigned STATUS_FAIL_LINE_LSB = 16;
  localparam int unsigned LAST_SOURCE_LSB = 16;
  localparam int unsigned LAST_BANK_BIT = 28;
  localparam int unsigned LAST_AUTO_BIT = 31;
  localparam int unsigned ENTRY_VALID_BIT = 31;

  function automatic logic [31:0] merge(input logic [31:0] old, input logic [31:0] data,
                                        input logic [3:0] strb);
    logic [31:0] result;
    for (int lane = 0; lane < 4; lane++) begin
      result[8*lane+:8] = strb[lane] ? data[8*lane+:8] : old[8*lane+:8];
    end
    return result;
  endfunction

  // entries in use, from valid bits contiguous from entry 0
  function automatic logic [REFRESH_QUEUE_W-1:0] queue_count(input logic [REFRESH_QUEUE-1:0] valid);
    logic [REFRESH_QUEUE_W-1:0] count;
    count = '0;
    for (int entry = 0; entry < REFRESH_QUEUE; entry++) begin
      if (valid[entry]) count = REFRESH_QUEUE_W'(entry + 1);
    end
    return count;
  endfunction

  // ---------------------------------------------------------------------------
  // Stores per master
  // ---------------------------------------------------------------------------
  // Each master decodes its own address, so the APB select meets only the
  // last gate of each store enable. The stored words come from the shared
  // data bus. No register of the block refuses a write for its value.
  logic [MASTERS-1:0] threshold_store;
  logic [MASTERS-1:0] ctrl_store;
  logic [MASTERS-1:0] sel_store;

  for (genvar master = 0; master < MASTERS; master++) begin : g_store
    logic       write;
    logic [3:0] address_index;

    assign write = master_write[master] && master_addr[master][ADDR_W-1:6] == DISTURB_WINDOW;
    assign address_index = master_addr[master][5:2];

    assign threshold_store[master] = write && address_index == THRESHOLD_INDEX;
    assign ctrl_store[master] = write && address_index == CTRL_INDEX;
    assign sel_store[master] = write && address_index == SEL_INDEX && |master_strb[master];
  end

  logic threshold_write;
  logic ctrl_write;
  logic sel_write;

  assign threshold_write = apb_write_access ? threshold_store[APB_MASTER] :
                                              bridge_write_access && threshold_store[BRIDGE_MASTER];
  assign ctrl_write      = apb_write_access ? ctrl_store[APB_MASTER] :
                                              bridge_write_access && ctrl_store[BRIDGE_MASTER];
  assign sel_write       = apb_write_access ? sel_store[APB_MASTER] :
                                              bridge_write_access && sel_store[BRIDGE_MASTER];

  // ---------------------------------------------------------------------------
  // Threshold and automatic refresh
  // ---------------------------------------------------------------------------
  disturb_count_t        threshold;
  /* verilator lint_off UNUSEDSIGNAL */
  logic           [31:0] threshold_merged;  // only the field bits are kept
  logic           [31:0] ctrl_merged;
  logic           [31:0] sel_merged;
  /* verilator lint_on UNUSEDSIGNAL */

  assign threshold_merged = merge(32'(threshold), acc_wdata, acc_strb);
  assign ctrl_merged      = merge(32'(auto_refresh), acc_wdata, acc_strb);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      threshold    <= DISTURB_THRESHOLD_RESET;
      auto_refresh <= 1'b0;
    end else begin
      if (threshold_write) begin
        threshold <= threshold_merged[DISTURB_COUNT_W-1:0];
      end
      if (ctrl_write) begin
        auto_refresh <= ctrl_merged[0];
      end
    end
  end

  assign disturb_0.threshold = threshold;
  assign disturb_1.threshold = threshold;

  // ---------------------------------------------------------------------------
  // Counter read
  // ---------------------------------------------------------------------------
  // The request goes out in the cycle after the write, from flops. An answer
  // in that cycle belongs to an earlier request, so answers are taken only
  // from the cycle after the request. The result flops load every answer
  // while a read waits, without the write select, and VALID masks a result
  // that a later write made stale.
  logic          [PSECT_W-1:0] sel_sect;
  logic          [ BANK_W-1:0] sel_bank;
  logic                        sel_valid;
  logic                        sel_outside;
  logic                        read_request;
  logic                        read_waiting;
  disturb_word_t               read_result;
  logic          [PSECT_W-1:0] next_sect;
  logic          [ BANK_W-1:0] next_bank;
  logic                        answer_valid;
  disturb_word_t               answer_word;

  assign sel_merged = merge({19'd0, sel_bank, 3'd0, sel_sect}, acc_wdata, acc_strb);
  assign next_sect = sel_merged[PSECT_W-1:0];
  assign next_bank = sel_merged[SEL_BANK_BIT];

  assign answer_valid = sel_bank == BANK_W'(1) ? disturb_1.read_valid : disturb_0.read_valid;
  assign answer_word = sel_bank == BANK_W'(1) ? disturb_1.read_word : disturb_0.read_word;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      sel_sect     <= '0;
      sel_bank     <= '0;
      sel_valid    <= 1'b0;
      sel_outside  <= 1'b0;
      read_request <= 1'b0;
      read_waiting <= 1'b0;
      read_result  <= '0;
    end else begin
      read_request <= sel_write;
      sel_outside  <= sel_sect >= PSECT_W'(DISTURB_SECTORS);
      if (sel_write) begin
        sel_sect     <= next_sect;
        sel_bank     <= next_bank;
        sel_valid    <= 1'b0;
        read_waiting <= 1'b0;
      end else if (read_request) begin
        read_waiting <= 1'b1;
      end else if (read_waiting && answer_valid) begin
        sel_valid    <= 1'b1;
        read_waiting <= 1'b0;
      end

      if (read_waiting && answer_valid) begin
        read_result <= sel_outside ? '0 : answer_word;
      end
    end
  end

  assign disturb_0.read_req   = read_request && sel_bank == BANK_W'(0);
  assign disturb_1.read_req   = read_request && sel_bank == BANK_W'(1);
  assign disturb_0.read_psect = sel_sect;
  assign disturb_1.read_psect = sel_sect;

  // ---------------------------------------------------------------------------
  // Queue view
  // ---------------------------------------------------------------------------
  // The view is taken a cycle late, which keeps the count and the interface
  // wires off the read multiplexer.
  logic [       31:0]            queue_word;
  logic [ENTRIES-1:0][PSECT_W:0] entry_view;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      queue_word <= '0;
      entry_view <= '0;
    end else begin
      queue_word                                    <= '0;
      queue_word[REFRESH_QUEUE_W-1:0]               <= queue_count(disturb_0.queue_valid);
      queue_word[QUEUE_COUNT1_LSB+:REFRESH_QUEUE_W] <= queue_count(disturb_1.queue_valid);
      for (int entry = 0; entry < REFRESH_QUEUE; entry++) begin
        entry_view[entry] <= {disturb_0.queue_valid[entry], disturb_0.queue_psect[entry]};
        entry_view[REFRESH_QUEUE+entry] <= {
          disturb_1.queue_valid[entry], disturb_1.queue_psect[entry]
        };
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Refresh results
  // ---------------------------------------------------------------------------
  logic                         status_done;
  repair_status_e               status_code;
  logic           [  SPARE_W:0] status_retired;
  logic           [SPARE_W-1:0] status_spare;
  logic           [ LINE_W-1:0] status_fail_line;
  logic           [LSECT_W-1:0] last_sect;
  logic           [PSECT_W-1:0] last_source;
  logic           [ BANK_W-1:0] last_bank;
  logic                         last_auto;
  logic           [COUNT_W-1:0] refresh_total;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      status_done      <= 1'b0;
      status_code      <= REPAIR_OK;
      status_retired   <= '0;
      status_spare     <= '0;
      status_fail_line <= '0;
      last_sect        <= '0;
      last_source      <= '0;
      last_bank        <= '0;
      last_auto        <= 1'b0;
      refresh_total    <= '0;
    end else begin
      if (refresh_clear) begin
        status_done      <= 1'b0;
        status_code      <= REPAIR_OK;
        status_retired   <= '0;
        status_spare     <= '0;
        status_fail_line <= '0;
      end else if (refresh_end) begin
        status_done      <= 1'b1;
        status_code      <= result_status;
        status_retired   <= result_retired;
        status_spare     <= result_spare;
        status_fail_line <= result_fail_line;
      end

      if (refresh_end) begin
        last_sect   <= result_lsect;
        last_source <= result_source;
        last_bank   <= refresh_bank;
        last_auto   <= refresh_auto;
      end

      if (refresh_ok && !(&refresh_total)) begin
        refresh_total <= refresh_total + 1'b1;
      end
    end
  end

  // The results are cleared in the cycle after the issue and read as cleared
  // in that cycle, as REPAIR_STATUS does.
  logic [31:0] status_word;
  logic [31:0] last_word;

  always_comb begin
    status_word    = '0;
    status_word[0] = refresh_busy;
    if (!refresh_clear) begin
      status_word[1]                             = status_done;
      status_word[STATUS_CODE_LSB+:3]            = status_code;
      status_word[STATUS_RETIRED_LSB+:SPARE_W+1] = status_retired;
      status_word[STATUS_SPARE_LSB+:SPARE_W]     = status_spare;
      status_word[STATUS_FAIL_LINE_LSB+:LINE_W]  = status_fail_line;
    end

    last_word                           = '0;
    last_word[LSECT_W-1:0]              = last_sect;
    last_word[LAST_SOURCE_LSB+:PSECT_W] = last_source;
    last_word[LAST_BANK_BIT]            = last_bank;
    last_word[LAST_AUTO_BIT]            = last_auto;
  end

  // ---------------------------------------------------------------------------
  // Read data per master
  // ---------------------------------------------------------------------------
  for (genvar master = 0; master < MASTERS; master++) begin : g_read
    logic                       hit_window;
    logic [                3:0] address_index;
    logic [$clog2(ENTRIES)-1:0] entry;
    logic                       read_only;

    assign hit_window    = master_addr[master][ADDR_W-1:6] == DISTURB_WINDOW;
    assign address_index = master_addr[master][5:2];
    assign entry         = address_index[$clog2(ENTRIES)-1:0];

    // every word of the window is mapped
    always_comb begin
      local_hit[master]   = hit_window;
      local_rdata[master] = '0;
      read_only           = 1'b1;
      if (hit_window) begin
        if (address_index[ENTRY_BIT]) begin
          local_rdata[master][PSECT_W-1:0]    = entry_view[entry][PSECT_W-1:0];
          local_rdata[master][ENTRY_VALID_BIT] = entry_view[entry][PSECT_W];
        end else begin
          case (address_index[2:0])
            THRESHOLD_INDEX[2:0]: begin
              local_rdata[master][DISTURB_COUNT_W-1:0] = threshold;
              read_only                                = 1'b0;
            end
            CTRL_INDEX[2:0]: begin
              local_rdata[master][0] = auto_refresh;
              read_only              = 1'b0;
            end
            SEL_INDEX[2:0]: begin
              local_rdata[master][PSECT_W-1:0]   = sel_sect;
              local_rdata[master][SEL_BANK_BIT]  = sel_bank;
              local_rdata[master][SEL_VALID_BIT] = sel_valid;
              read_only                          = 1'b0;
            end
            COUNT_INDEX[2:0]:  local_rdata[master] = sel_valid ? read_result : '0;
            QUEUE_INDEX[2:0]:  local_rdata[master] = queue_word;
            STATUS_INDEX[2:0]: local_rdata[master] = status_word;
            LAST_INDEX[2:0]:   local_rdata[master] = last_word;
            TOTAL_INDEX[2:0]:  local_rdata[master] = refresh_total;
          endcase
        end
      end
    end

    assign local_error[master] = local_hit[master] && master_write[master] && read_only;
  end

endmodule
