// =============================================================================
// cbr_ram_sp.sv : single-port RAM wrapper, one-cycle read
// =============================================================================

module cbr_ram_sp #(
    parameter  int unsigned WORDS  = 512,
    parameter  int unsigned WIDTH  = 128,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              ce,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef CBR_FAKERAM
  localparam bit MACRO_FIT = (WORDS == 512) && (WIDTH == 128);
`else
  localparam bit MACRO_FIT = 1'b0;
`endif

`ifdef CBR_FAKERAM
  if (MACRO_FIT) begin : g_macro
    // -------------------------------------------------------------------------
    // Two 256 x 128 platform macros, split on the top address bit
    // -------------------------------------------------------------------------
    localparam int unsigned HALVES = 2;
    localparam int unsigned HALF_ADDR_W = ADDR_W - 1;

    logic [HALVES-1:0][WIDTH-1:0] half_rdata;
    logic                         half_select;

    for (genvar half = 0; half < HALVES; half++) begin : g_half
      fakeram_256x128 u_macro (
          .clk    (clk),
          .ce_in  (ce & (addr[ADDR_W-1] == 1'(half))),
          .we_in  (we),
          .addr_in(addr[HALF_ADDR_W-1:0]),
          .wd_in  (wdata),
          .rd_out (half_rdata[half])
      );
    end

    // read mux select follows the macro's own output register
    always_ff @(posedge clk) begin
      if (ce) half_select <= addr[ADDR_W-1];
    end

    assign rdata = half_rdata[half_select];
  end
`endif

  if (!MACRO_FIT) begin : g_array
    // -------------------------------------------------------------------------
    // Behavioral array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[WORDS];

    // Read-first like the macro: rdata after a write cycle shows the old word.
    always_ff @(posedge clk) begin
      if (ce) begin
        rdata <= memory[addr];
        if (we) memory[addr] <= wdata;
      end
    end
  end

endmodule
