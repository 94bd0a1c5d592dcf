// =============================================================================
// fakeregfile_128x64.sv : simulation model of the 128 x 64 register file
// =============================================================================

module fakeregfile_128x64 (
    input  logic        rclk,
    input  logic        ren_in,
    input  logic [ 6:0] raddr_in,
    output logic [63:0] rdata_out,
    input  logic        wclk,
    input  logic        wen_in,
    input  logic [ 6:0] waddr_in,
    input  logic [63:0] wdata_in,
    input  logic [63:0] wmask_in
);

  localparam int unsigned ROWS = 128;

  logic [63:0] memory[ROWS];

  // Bits written in the cycle of their read come out as X.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        rdata_out[bit_index] <= (wen_in && waddr_in == raddr_in && wmask_in[bit_index])
                              ? 1'bx : memory[raddr_in][bit_index];
      end
    end
  end

  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int bit_index = 0; bit_index < 64; bit_index++) begin
        if (wmask_in[bit_index]) memory[waddr_in][bit_index] <= wdata_in[bit_index];
      end
    end
  end

endmodule
