// =============================================================================
// cbr_ram_1r1w.sv : one-read one-write RAM wrapper, one-cycle read
// =============================================================================

module cbr_ram_1r1w #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef CBR_FAKERAM
  localparam bit MACRO_PAIR_FIT = (WORDS == 256) && (WIDTH == 32);
`else
  localparam bit MACRO_PAIR_FIT = 1'b0;
`endif

`ifdef CBR_FAKERAM
  if (MACRO_PAIR_FIT) begin : g_macro_pair
    // -------------------------------------------------------------------------
    // One 128 x 64 platform register file, two words a row
    // -------------------------------------------------------------------------
    localparam int unsigned ROW_W = ADDR_W - 1;
    localparam int unsigned ROW_WIDTH = 2 * WIDTH;

    logic [ROW_WIDTH-1:0] row_rdata;
    logic [ROW_WIDTH-1:0] row_mask;
    logic                 half_select;

    // The write mask keeps the other word of the row.
    assign row_mask = waddr[0] ? {{WIDTH{1'b1}}, {WIDTH{1'b0}}} : {{WIDTH{1'b0}}, {WIDTH{1'b1}}};

    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr[ADDR_W-1:1]),
        .rdata_out(row_rdata),
        .wclk     (clk),
        .wen_in   (we),
        .waddr_in (waddr[ADDR_W-1:1]),
        .wdata_in ({wdata, wdata}),
        .wmask_in (row_mask)
    );

    // word select follows the macro's own output register
    always_ff @(posedge clk) begin
      if (re) half_select <= raddr[0];
    end

    assign rdata = half_select ? row_rdata[ROW_WIDTH-1:WIDTH] : row_rdata[WIDTH-1:0];
  end
`endif

  if (!MACRO_PAIR_FIT) begin : g_array
    // -------------------------------------------------------------------------
    // Behavioral array
    // -------------------------------------------------------------------------
    logic [WIDTH-1:0] memory[WORDS];

    // A read of the word written in the same cycle is undefined, as in the
    // macro, so the read gives X and a user must not depend on it.
    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= (we && waddr == raddr) ? 'x : memory[raddr];
      end
      if (we) memory[waddr] <= wdata;
    end
  end

endmodule
