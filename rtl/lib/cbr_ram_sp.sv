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
  localparam bit MACRO_FIT = (WORDS == 256) && (WIDTH == 128);
`else
  localparam bit MACRO_FIT = 1'b0;
`endif

`ifdef CBR_FAKERAM
  if (MACRO_FIT) begin : g_macro
    // -------------------------------------------------------------------------
    // One 256 x 128 platform macro
    // -------------------------------------------------------------------------
    fakeram_256x128 u_macro (
        .clk    (clk),
        .ce_in  (ce),
        .we_in  (we),
        .addr_in(addr),
        .wd_in  (wdata),
        .rd_out (rdata)
    );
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
