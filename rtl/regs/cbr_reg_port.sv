// =============================================================================
// cbr_reg_port.sv : register access port for APB and the bridge
// =============================================================================

module cbr_reg_port
  import cbr_pkg::*;
#(
    parameter int unsigned ADDR_W   = 12,
    parameter int unsigned STATUS_W = 12,
    parameter int unsigned MASTERS  = 2
) (
    input logic clk,
    input logic rst_n,

    // APB4, word address
    input  logic              psel,
    input  logic              penable,
    input  logic [ADDR_W-1:2] paddr,
    input  logic              pwrite,
    input  logic [      31:0] pwdata,
    input  logic [       3:0] pstrb,
    output logic              pready,
    output logic [      31:0] prdata,
    output logic              pslverr,

    // second master
          cbr_regbus_if.regs                bridge,
    input logic              [STATUS_W-1:0] status_word,

    // registered request, seen by each master's decode
    output logic                           apb_access,
    output logic                           bridge_access,
    output logic                           apb_write_access,
    output logic                           bridge_write_access,
    output logic [MASTERS-1:0][ADDR_W-1:2] master_addr,
    output logic [MASTERS-1:0]             master_write,
    output logic [MASTERS-1:0]             master_key,
    output logic [MASTERS-1:0][      31:0] master_wdata,
    output logic [MASTERS-1:0][       3:0] master_strb,
    output logic                           acc_valid,
    output logic                           acc_write,
    output logic [       31:0]             acc_wdata,
    output logic [        3:0]             acc_strb,

    // address copies for the register units
    output logic [ADDR_W-1:2] cmd_addr,
    output logic [ADDR_W-1:2] scan_addr,
    output logic [ADDR_W-1:2] repair_addr,
    output logic [ADDR_W-1:2] patrol_addr,
    output logic [ADDR_W-1:2] trim_addr,

    // local registers, one response per master
    input logic [MASTERS-1:0]       local_hit,
    input logic [MASTERS-1:0][31:0] local_rdata,
    input logic [MASTERS-1:0]       local_error,

    // register units, hit and error per master, read data of the port holder
    input logic [MASTERS-1:0] unit_hit,
    input logic [       31:0] unit_rdata,
    input logic [MASTERS-1:0] unit_error,
    input logic [       31:0] log_rdata
);

  localparam int unsigned APB_MASTER = 0;
  localparam int unsigned BRIDGE_MASTER = 1;
  localparam logic [31:0] TEST_KEY = 32'h7E57_C0DE;

  // ---------------------------------------------------------------------------
  // Request register
  // ---------------------------------------------------------------------------
  // Every request is registered before it is decoded. An APB setup phase
  // loads it, so the request is carried out in the first access cycle. A
  // bridge request loads it at the end of any other cycle and is taken in
  // the cycle it is carried out, which keeps the one-cycle response of the
  // bridge. The key is compared on the master's own data before the flop.
  logic              apb_setup;
  logic              bridge_load;
  logic              request_valid_q;
  logic              request_bridge_q;
  logic              request_write_q;
  logic              request_key_q;
  logic [ADDR_W-1:2] request_addr_q;
  logic [      31:0] request_wdata_q;
  logic [       3:0] request_strb_q;
  logic              bridge_take;
  logic              bridge_responding;

  assign apb_setup   = psel && !penable;
  assign bridge_take = request_valid_q && request_bridge_q;
  assign bridge_load = bridge.req_valid && !bridge_take;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      request_valid_q  <= 1'b0;
      request_bridge_q <= 1'b0;
      request_write_q  <= 1'b0;
      request_key_q    <= 1'b0;
      request_addr_q   <= '0;
      request_wdata_q  <= '0;
      request_strb_q   <= '0;
    end else if (apb_setup) begin
      request_valid_q  <= 1'b1;
      request_bridge_q <= 1'b0;
      request_write_q  <= pwrite;
      request_key_q    <= pwrite && pstrb == 4'b1111 && pwdata == TEST_KEY;
      request_addr_q   <= paddr;
      request_wdata_q  <= pwdata;
      request_strb_q   <= pwrite ? pstrb : 4'b0000;
    end else if (bridge_load) begin
      request_valid_q  <= 1'b1;
      request_bridge_q <= 1'b1;
      request_write_q  <= bridge.req_write;
      request_key_q    <= bridge.req_write && bridge.req_wdata == TEST_KEY;
      request_addr_q   <= bridge.req_addr;
      request_wdata_q  <= bridge.req_wdata;
      request_strb_q   <= {4{bridge.req_write}};
    end else begin
      request_valid_q <= 1'b0;
    end
  end

  assign bridge.req_ready = rst_n && bridge_take;

  // ---------------------------------------------------------------------------
  // Access
  // ---------------------------------------------------------------------------
  assign apb_access          = request_valid_q && !request_bridge_q;
  assign bridge_access       = bridge_take;
  assign apb_write_access    = apb_access && request_write_q;
  assign bridge_write_access = bridge_access && request_write_q;

  assign acc_valid           = request_valid_q;
  assign acc_write           = request_write_q;
  assign acc_wdata           = request_wdata_q;
  assign acc_strb            = request_strb_q;

  for (genvar master = 0; master < MASTERS; master++) begin : g_view
    assign master_addr[master]  = request_addr_q;
    assign master_write[master] = request_write_q;
    assign master_key[master]   = request_key_q;
    assign master_wdata[master] = request_wdata_q;
    assign master_strb[master]  = request_strb_q;
  end

  assign cmd_addr    = request_addr_q;
  assign scan_addr   = request_addr_q;
  assign repair_addr = request_addr_q;
  assign patrol_addr = request_addr_q;
  assign trim_addr   = request_addr_q;

  // ---------------------------------------------------------------------------
  // Response per master
  // ---------------------------------------------------------------------------
  logic [MASTERS-1:0]       master_hit;
  logic [MASTERS-1:0][31:0] master_rdata;
  logic [MASTERS-1:0]       master_error;

  for (genvar master = 0; master < MASTERS; master++) begin : g_master
    assign master_hit[master]   = local_hit[master] || unit_hit[master];
    assign master_rdata[master] = local_rdata[master] | unit_rdata;
    assign master_error[master] = !master_hit[master] || local_error[master] || unit_error[master];
  end

  // ---------------------------------------------------------------------------
  // APB response
  // ---------------------------------------------------------------------------
  logic [31:0] response_rdata;
  logic        response_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      pready         <= 1'b0;
      response_rdata <= '0;
      response_error <= 1'b0;
      pslverr        <= 1'b0;
    end else begin
      pready  <= apb_access;
      pslverr <= apb_access && master_error[APB_MASTER];
      if (apb_access && !request_write_q) begin
        response_rdata <= master_rdata[APB_MASTER];
        response_error <= master_error[APB_MASTER];
      end
    end
  end

  // Step log words are zero outside the cycle after a log read, which is the
  // cycle with PREADY high for an APB read. A refused read shows 0 until the
  // next read, as the bridge response does.
  assign prdata = response_error ? '0 : response_rdata | (pready ? log_rdata : '0);

  // ---------------------------------------------------------------------------
  // Bridge response
  // ---------------------------------------------------------------------------
  logic [31:0] bridge_rdata;
  logic        bridge_error;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bridge_responding <= 1'b0;
      bridge_rdata      <= '0;
      bridge_error      <= 1'b0;
    end else begin
      bridge_responding <= bridge_take;
      bridge_rdata      <= request_write_q ? '0 : master_rdata[BRIDGE_MASTER];
      bridge_error      <= bridge_access && master_error[BRIDGE_MASTER];
    end
  end

  assign bridge.rsp_valid = bridge_responding;
  // A refused read returns 0. The error masks the stored word at the output,
  // which keeps the error tree off the read data flops.
  assign bridge.rsp_rdata = bridge_error ? '0 : bridge_rdata | (bridge_responding ? log_rdata : '0);
  assign bridge.rsp_error = bridge_error;
  assign bridge.status = JTAG_STATUS_W'(status_word);

endmodule
