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

    // request, with each master's own address and write flag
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
  // Master selection
  // ---------------------------------------------------------------------------
  // APB requests in its setup phase, so the registered response is on the bus
  // in the access phase. The bridge gets the port in cycles without an APB
  // setup phase. APB has at most one setup phase in two cycles, so a waiting
  // bridge request is taken in the next one.
  logic bridge_take;
  logic bridge_responding;

  assign apb_access                  = psel && !penable;
  assign bridge_access               = rst_n && bridge.req_valid;
  assign bridge_take                 = bridge_access && !apb_access;
  assign bridge.req_ready            = bridge_take;

  assign acc_valid                   = apb_access || bridge_access;

  // Write stores select the master with their own terms, which keeps their
  // load off the APB select of the reads.
  assign apb_write_access            = apb_access && pwrite;
  assign bridge_write_access         = bridge_take && bridge.req_write;
  assign acc_write                   = apb_access ? pwrite : bridge.req_write;

  // each master's view
  assign master_addr[APB_MASTER]     = paddr;
  assign master_addr[BRIDGE_MASTER]  = bridge.req_addr;
  assign master_write[APB_MASTER]    = pwrite;
  assign master_write[BRIDGE_MASTER] = bridge.req_write;
  assign master_wdata[APB_MASTER]    = pwdata;
  assign master_wdata[BRIDGE_MASTER] = bridge.req_wdata;
  assign master_strb[APB_MASTER]     = pwrite ? pstrb : 4'b0000;
  assign master_strb[BRIDGE_MASTER]  = {4{bridge.req_write}};

  // The key is compared on each master's data before the multiplexer.
  assign master_key[APB_MASTER]      = pwrite && pstrb == 4'b1111 && pwdata == TEST_KEY;
  assign master_key[BRIDGE_MASTER]   = bridge.req_write && bridge.req_wdata == TEST_KEY;

  // ---------------------------------------------------------------------------
  // Address and data multiplexers
  // ---------------------------------------------------------------------------
  // The APB select arrives late and drives every copy of the address and the
  // data. Each copy takes it with a different term, because synthesis merges
  // copies of one function into a single net with too much load. The window
  // bits and the index bits of a unit's copy take separate terms to halve
  // that load again. The terms differ only in cycles where no master holds
  // the port.
  localparam int unsigned INDEX_MSB = 5;

  logic [ADDR_W-1:2] bridge_addr;

  assign bridge_addr = bridge.req_addr;

  logic cmd_from_bridge;
  logic cmd_index_from_bridge;
  logic scan_from_bridge;
  logic scan_index_from_bridge;
  logic repair_from_bridge;
  logic repair_index_from_bridge;
  logic patrol_from_bridge;
  logic patrol_index_from_bridge;
  logic trim_from_bridge;
  logic data_from_bridge;

  assign cmd_from_bridge = !apb_access && (bridge.req_valid || !bridge.req_write);
  assign cmd_index_from_bridge = !apb_access && (bridge.req_valid || !pwrite);
  assign scan_from_bridge = !apb_access && bridge.req_valid;
  assign scan_index_from_bridge = !apb_access && (bridge.req_valid || pwrite);
  assign repair_from_bridge = !apb_access && (bridge.req_valid || bridge_responding);
  assign repair_index_from_bridge = !apb_access && (bridge.req_valid || psel);
  assign patrol_from_bridge = !apb_access && (bridge.req_valid || !bridge_responding);
  assign patrol_index_from_bridge = !apb_access && (bridge.req_valid || !psel);
  assign trim_from_bridge         = !apb_access &&
                                    (bridge.req_valid || (bridge.req_write && bridge_responding));
  assign data_from_bridge = !apb_access && (bridge.req_valid || bridge.req_write);

  assign cmd_addr[ADDR_W-1:INDEX_MSB+1]    = cmd_from_bridge ?
      bridge_addr[ADDR_W-1:INDEX_MSB+1] : paddr[ADDR_W-1:INDEX_MSB+1];
  assign cmd_addr[INDEX_MSB:2]             = cmd_index_from_bridge ?
      bridge_addr[INDEX_MSB:2] : paddr[INDEX_MSB:2];
  assign scan_addr[ADDR_W-1:INDEX_MSB+1]   = scan_from_bridge ?
      bridge_addr[ADDR_W-1:INDEX_MSB+1] : paddr[ADDR_W-1:INDEX_MSB+1];
  assign scan_addr[INDEX_MSB:2]            = scan_index_from_bridge ?
      bridge_addr[INDEX_MSB:2] : paddr[INDEX_MSB:2];
  assign repair_addr[ADDR_W-1:INDEX_MSB+1] = repair_from_bridge ?
      bridge_addr[ADDR_W-1:INDEX_MSB+1] : paddr[ADDR_W-1:INDEX_MSB+1];
  assign repair_addr[INDEX_MSB:2]          = repair_index_from_bridge ?
      bridge_addr[INDEX_MSB:2] : paddr[INDEX_MSB:2];
  assign patrol_addr[ADDR_W-1:INDEX_MSB+1] = patrol_from_bridge ?
      bridge_addr[ADDR_W-1:INDEX_MSB+1] : paddr[ADDR_W-1:INDEX_MSB+1];
  assign patrol_addr[INDEX_MSB:2]          = patrol_index_from_bridge ?
      bridge_addr[INDEX_MSB:2] : paddr[INDEX_MSB:2];
  assign trim_addr = trim_from_bridge ? bridge.req_addr : paddr;
  assign acc_wdata = data_from_bridge ? bridge.req_wdata : pwdata;
  assign acc_strb = data_from_bridge ? {4{bridge.req_write}} : (pwrite ? pstrb : 4'b0000);

  // ---------------------------------------------------------------------------
  // Response per master
  // ---------------------------------------------------------------------------
  // The units give a hit and an error for each master's own request, so the
  // APB select meets only the response flops. The patrol decodes the address
  // copy of the master that holds the port, and its terms are part of both.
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
      pready  <= 1'b1;
      pslverr <= apb_access && master_error[APB_MASTER];
      if (apb_access && !pwrite) begin
        response_rdata <= master_rdata[APB_MASTER];
        response_error <= master_error[APB_MASTER];
      end
    end
  end

  // Step log words are zero outside the cycle after a log read. The cycle
  // after a bridge take is never an APB access phase, and its log word is
  // kept off PRDATA. A refused read shows 0 until the next read, as the
  // bridge response does.
  assign prdata = response_error ? '0 : response_rdata | (bridge_responding ? '0 : log_rdata);

  // ---------------------------------------------------------------------------
  // Bridge response
  // ---------------------------------------------------------------------------
  logic [31:0] bridge_rdata;
  logic        bridge_error;

  // The bridge reads the response only with rsp_valid, so the bridge view is
  // taken in every cycle and the late APB select stays off these flops.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      bridge_responding <= 1'b0;
      bridge_rdata      <= '0;
      bridge_error      <= 1'b0;
    end else begin
      bridge_responding <= bridge_take;
      bridge_rdata      <= bridge.req_write ? '0 : master_rdata[BRIDGE_MASTER];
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
