// =============================================================================
// fakeram7_256x32.sv : simulation model of the 256 x 32 RAM macro
// =============================================================================

module fakeram7_256x32 (
    output logic [31:0] rd_out,
    input  logic [ 7:0] addr_in,
    input  logic        we_in,
    input  logic [31:0] wd_in,
    input  logic        clk,
    input  logic        ce_in
);

  localparam int unsigned WORDS = 256;

  logic [31:0] memory[WORDS];

  always_ff @(posedge clk) begin
    if (ce_in) begin
      rd_out <= memory[addr_in];
      if (we_in) memory[addr_in] <= wd_in;
    end
  end

endmodule
