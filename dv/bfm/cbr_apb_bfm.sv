// =============================================================================
// cbr_apb_bfm.sv : APB4 master with byte strobes
// =============================================================================

module cbr_apb_bfm (
    input  logic        clk,
    input  logic        rst_n,
    output logic        psel,
    output logic        penable,
    output logic [11:0] paddr,
    output logic        pwrite,
    output logic [31:0] pwdata,
    output logic [ 3:0] pstrb,
    output logic [ 2:0] pprot,
    input  logic        pready,
    input  logic [31:0] prdata,
    input  logic        pslverr
);

  int wait_cycles = 0;
  int max_wait = 1000;
  bit aborted;
  int protocol_errors = 0;

  initial begin
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;
    pwrite  = 1'b0;
    pwdata  = '0;
    pstrb   = '0;
    pprot   = '0;
  end

  task automatic to_low_phase();
    if (clk !== 1'b0) @(negedge clk);
  endtask

  // One transfer: setup in the first cycle, access until pready. Returns in
  // the low phase after the access, with the bus idle.
  task automatic transfer(input logic [11:0] addr, input logic write, input logic [31:0] wdata,
                          input logic [3:0] strb, output logic [31:0] rdata, output logic slverr);
    aborted = 1'b0;
    rdata   = 'x;
    slverr  = 1'bx;
    to_low_phase();
    psel    = 1'b1;
    penable = 1'b0;
    paddr   = addr;
    pwrite  = write;
    pwdata  = write ? wdata : '0;
    pstrb   = write ? strb : '0;
    @(posedge clk);
    if (rst_n !== 1'b1) aborted = 1'b1;

    if (!aborted) begin
      @(negedge clk);
      penable     = 1'b1;
      wait_cycles = 0;
      forever begin
        @(posedge clk);
        if (rst_n !== 1'b1) begin
          aborted = 1'b1;
          break;
        end
        if (pready === 1'b1) begin
          rdata  = prdata;
          slverr = pslverr;
          break;
        end
        wait_cycles++;
        if (wait_cycles >= max_wait) begin
          $display("[%0t] APB ERROR no pready after %0d cycles", $time, max_wait);
          protocol_errors++;
          aborted = 1'b1;
          break;
        end
      end
    end

    @(negedge clk);
    psel    = 1'b0;
    penable = 1'b0;
    pwrite  = 1'b0;
    pstrb   = '0;
  endtask

  task automatic write(input logic [11:0] addr, input logic [31:0] data,
                       input logic [3:0] strb = 4'hf, output logic slverr);
    logic [31:0] unused;
    transfer(addr, 1'b1, data, strb, unused, slverr);
  endtask

  task automatic read(input logic [11:0] addr, output logic [31:0] data, output logic slverr);
    transfer(addr, 1'b0, '0, 4'h0, data, slverr);
  endtask

endmodule
