// =============================================================================
// cbr_ram_1r1w.sv : one-read one-write RAM wrapper, registered write
// =============================================================================

module cbr_ram_1r1w #(
    parameter  int unsigned WORDS  = 256,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = $clog2(WORDS)
) (
    input  logic              clk,
    input  logic              rst_n,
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

  // ---------------------------------------------------------------------------
  // Write register
  // ---------------------------------------------------------------------------
  // A write reaches the array one cycle after its request, so that every
  // write pin of a macro is driven by a flop of its own. A read in the cycle
  // in which a write reaches the array gives X for that word.
  logic              write_q;
  logic [ADDR_W-1:0] write_addr_q;
  logic [ WIDTH-1:0] write_data_q;

  always_ff @(posedge clk) begin
    if (!rst_n) write_q <= 1'b0;
    else write_q <= we;
  end

  always_ff @(posedge clk) begin
    write_addr_q <= waddr;
    write_data_q <= wdata;
  end

`ifdef CBR_FAKERAM
  if (MACRO_PAIR_FIT) begin : g_macro_pair
    // -------------------------------------------------------------------------
    // One 128 x 64 platform register file, two words a row
    // -------------------------------------------------------------------------
    localparam int unsigned ROW_W = ADDR_W - 1;
    localparam int unsigned ROW_WIDTH = 2 * WIDTH;

    logic [ROW_WIDTH-1:0] row_rdata;
    logic                 half_select;

    // The write mask keeps the other word of the row. Its bits are kept as
    // flops of their own, because synthesis would join the equal ones into
    // one flop that drives 32 macro pins, far over its load.
    (* keep *) logic [ROW_WIDTH-1:0] row_mask_q;

    always_ff @(posedge clk) begin
      row_mask_q <= waddr[0] ? {{WIDTH{1'b1}}, {WIDTH{1'b0}}} : {{WIDTH{1'b0}}, {WIDTH{1'b1}}};
    end

    fakeregfile_128x64 u_macro (
        .rclk     (clk),
        .ren_in   (re),
        .raddr_in (raddr[ADDR_W-1:1]),
        .rdata_out(row_rdata),
        .wclk     (clk),
        .wen_in   (write_q),
        .waddr_in (write_addr_q[ADDR_W-1:1]),
        .wdata_in ({write_data_q, write_data_q}),
        .wmask_in (row_mask_q)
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

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= (write_q && write_addr_q == raddr) ? 'x : memory[raddr];
      end
      if (write_q) memory[write_addr_q] <= write_data_q;
    end
  end

endmodule
