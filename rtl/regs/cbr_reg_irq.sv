// =============================================================================
// cbr_reg_irq.sv : interrupts and host ECC and settle logs
// =============================================================================

module cbr_reg_irq
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W  = 12,
    parameter int unsigned IRQ_W   = 16,
    parameter int unsigned MASTERS = 2
) (
    input logic clk,
    input logic rst_n,

    // request, with each master's own address and write flag
    input logic                           apb_access,
    input logic                           bridge_access,
    input logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    input logic [MASTERS-1:0]             master_write,
    input logic [       31:0]             acc_wdata,
    input logic [        3:0]             acc_strb,

    // response per master
    output logic [MASTERS-1:0]       local_hit,
    output logic [MASTERS-1:0][31:0] local_rdata,
    output logic [MASTERS-1:0]       local_error,

    // events and the IRQ_RAW clear
           cbr_hostlog_if.regs             hostlog,
    input  logic               [IRQ_W-1:0] irq_event,
    output logic               [IRQ_W-1:0] irq_clear,

    output logic irq
);

  // ---------------------------------------------------------------------------
  // Address map
  // ---------------------------------------------------------------------------
  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;

  localparam logic [6:0] GLOBAL_WINDOW = 7'b0000000;  // 0x000 to 0x01f
  localparam logic [2:0] IRQ_RAW_INDEX = 3'd4;
  localparam logic [2:0] IRQ_EN_INDEX = 3'd5;
  localparam logic [2:0] IRQ_STATUS_INDEX = 3'd6;

  localparam logic [6:0] ECC_WINDOW = 7'b0000100;  // 0x080 to 0x09f
  localparam logic [2:0] ECC_CORR_COUNT_INDEX = 3'd0;
  localparam logic [2:0] ECC_CORR_ADDR_INDEX = 3'd1;
  localparam logic [2:0] ECC_UNCORR_COUNT_INDEX = 3'd2;
  localparam logic [2:0] ECC_UNCORR_ADDR_INDEX = 3'd3;
  localparam logic [2:0] ECC_UNCORR_SYND_INDEX = 3'd4;
  localparam logic [2:0] SETTLE_ERR_COUNT_INDEX = 3'd5;
  localparam logic [2:0] SETTLE_ERR_ADDR_INDEX = 3'd6;

  localparam int unsigned ECC_COUNT_W = 16;
  localparam int unsigned CORR_BITS_LSB = 24;
  localparam int unsigned UNCORR_S3_LSB = 9;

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
  // IRQ_RAW, IRQ_EN and the counters have no refusal, so their writes leave
  // out the error tree.
  logic [MASTERS-1:0]      global_window;
  logic [MASTERS-1:0][2:0] global_index;
  logic [MASTERS-1:0]      ecc_window;
  logic [MASTERS-1:0][2:0] ecc_index;
  logic [MASTERS-1:0]      raw_store;
  logic [MASTERS-1:0]      en_store;
  logic [MASTERS-1:0][2:0] clear_store;

  for (genvar master = 0; master < MASTERS; master++) begin : g_decode
    logic [ADDR_W-1:2] addr;
    logic              ecc_write;

    assign addr = master_addr[master];
    assign global_window[master] = addr[11:5] == GLOBAL_WINDOW;
    assign global_index[master] = addr[4:2];
    assign ecc_window[master] = addr[11:5] == ECC_WINDOW;
    assign ecc_index[master] = addr[4:2];

    assign raw_store[master] = master_write[master] && global_window[master] &&
                               global_index[master] == IRQ_RAW_INDEX;
    assign en_store[master] = master_write[master] && global_window[master] &&
                              global_index[master] == IRQ_EN_INDEX;

    assign ecc_write = master_write[master] && ecc_window[master];
    assign clear_store[master][0] = ecc_write && ecc_index[master] == ECC_CORR_COUNT_INDEX;
    assign clear_store[master][1] = ecc_write && ecc_index[master] == ECC_UNCORR_COUNT_INDEX;
    assign clear_store[master][2] = ecc_write && ecc_index[master] == SETTLE_ERR_COUNT_INDEX;
  end

  // ---------------------------------------------------------------------------
  // Write selection
  // ---------------------------------------------------------------------------
  logic       irq_raw_write;
  logic       irq_en_write;
  logic [2:0] count_clear;

  assign irq_raw_write = apb_access ? raw_store[APB_MASTER] : bridge_access && raw_store[BRIDGE_MASTER];
  assign irq_en_write  = apb_access ? en_store[APB_MASTER] : bridge_access && en_store[BRIDGE_MASTER];
  assign count_clear   = {3{|acc_strb}} & (apb_access ? clear_store[APB_MASTER] :
                                                       {3{bridge_access}} & clear_store[BRIDGE_MASTER]);

  // ---------------------------------------------------------------------------
  // Host ECC and settle logs
  // ---------------------------------------------------------------------------
  logic [ECC_COUNT_W-1:0] corr_count;
  logic [    HADDR_W-1:0] corr_addr;
  logic [ECC_COUNT_W-1:0] uncorr_count;
  logic [    HADDR_W-1:0] uncorr_addr;
  logic [     SYND_W-1:0] uncorr_syndrome;
  logic [CORR_BITS_W-1:0] corr_bits;
  logic [     SYND_W-1:0] uncorr_s3;
  logic [ECC_COUNT_W-1:0] settle_count;
  logic [    HADDR_W-1:0] settle_addr;
  logic                   corr_clear;
  logic                   uncorr_clear;
  logic                   settle_clear;

  assign corr_clear   = count_clear[0];
  assign uncorr_clear = count_clear[1];
  assign settle_clear = count_clear[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      corr_count      <= '0;
      corr_addr       <= '0;
      uncorr_count    <= '0;
      uncorr_addr     <= '0;
      uncorr_syndrome <= '0;
      corr_bits       <= '0;
      uncorr_s3       <= '0;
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
        corr_bits <= hostlog.corr_bits;
      end

      if (uncorr_clear) begin
        uncorr_count <= ECC_COUNT_W'(hostlog.uncorr_event);
      end else if (hostlog.uncorr_event && !(&uncorr_count)) begin
        uncorr_count <= uncorr_count + 1'b1;
      end
      if (hostlog.uncorr_event) begin
        uncorr_addr     <= hostlog.uncorr_addr;
        uncorr_syndrome <= hostlog.uncorr_syndrome;
        uncorr_s3       <= hostlog.uncorr_s3;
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
  // The merged words are full bus words, and only the bits of each field are kept.
  /* verilator lint_off UNUSEDSIGNAL */
  logic [     31:0] irq_en_merged;
  logic [     31:0] irq_clear_word;
  /* verilator lint_on UNUSEDSIGNAL */
  logic [IRQ_W-1:0] irq_raw;
  logic [IRQ_W-1:0] irq_en;
  logic [IRQ_W-1:0] irq_raw_next;
  logic [IRQ_W-1:0] irq_en_next;

  assign irq_clear_word = merge('0, acc_wdata, acc_strb);
  assign irq_clear      = irq_raw_write ? irq_clear_word[IRQ_W-1:0] : '0;
  assign irq_en_merged  = merge(32'(irq_en), acc_wdata, acc_strb);

  // an event in the cycle of its clear is kept
  assign irq_raw_next   = (irq_raw & ~irq_clear) | irq_event;
  assign irq_en_next    = irq_en_write ? irq_en_merged[IRQ_W-1:0] : irq_en;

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
  // Read data per master
  // ---------------------------------------------------------------------------
  for (genvar master = 0; master < MASTERS; master++) begin : g_read
    logic read_only;

    always_comb begin
      local_hit[master]   = 1'b0;
      local_rdata[master] = '0;
      read_only           = 1'b0;

      if (global_window[master]) begin
        local_hit[master] = 1'b1;
        case (global_index[master])
          IRQ_RAW_INDEX: local_rdata[master][IRQ_W-1:0] = irq_raw;
          IRQ_EN_INDEX:  local_rdata[master][IRQ_W-1:0] = irq_en;
          IRQ_STATUS_INDEX: begin
            local_rdata[master][IRQ_W-1:0] = irq_raw & irq_en;
            read_only                      = 1'b1;
          end
          default:       local_hit[master] = 1'b0;
        endcase
      end

      if (ecc_window[master]) begin
        local_hit[master] = 1'b1;
        read_only         = 1'b1;
        case (ecc_index[master])
          ECC_CORR_COUNT_INDEX: begin
            local_rdata[master][ECC_COUNT_W-1:0] = corr_count;
            read_only                            = 1'b0;
          end
          ECC_CORR_ADDR_INDEX: begin
            local_rdata[master][HADDR_W-1:0]                = corr_addr;
            local_rdata[master][CORR_BITS_LSB+:CORR_BITS_W] = corr_bits;
          end
          ECC_UNCORR_COUNT_INDEX: begin
            local_rdata[master][ECC_COUNT_W-1:0] = uncorr_count;
            read_only                            = 1'b0;
          end
          ECC_UNCORR_ADDR_INDEX: local_rdata[master][HADDR_W-1:0] = uncorr_addr;
          ECC_UNCORR_SYND_INDEX: begin
            local_rdata[master][SYND_W-1:0]            = uncorr_syndrome;
            local_rdata[master][UNCORR_S3_LSB+:SYND_W] = uncorr_s3;
          end
          SETTLE_ERR_COUNT_INDEX: begin
            local_rdata[master][ECC_COUNT_W-1:0] = settle_count;
            read_only                            = 1'b0;
          end
          SETTLE_ERR_ADDR_INDEX: local_rdata[master][HADDR_W-1:0] = settle_addr;
          default:               local_hit[master] = 1'b0;
        endcase
      end
    end

    assign local_error[master] = master_write[master] && read_only;
  end

endmodule
