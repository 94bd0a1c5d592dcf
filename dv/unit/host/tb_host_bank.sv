// =============================================================================
// tb_host_bank.sv : bank side of the host interface for the bench
// =============================================================================

module tb_host_bank
  import cbr_pkg::*;
  import tb_host_pkg::*;
#(
    parameter int unsigned BANK = 0
) (
    input logic clk,
    input logic rst_n,

    cbr_host_if.bank host,

    input int unsigned rd_wait,
    input logic        ready,
    input logic        busy,
    input logic        slow,
    input logic        settle_fail,
    input logic        invalidate
);

  logic                          issue_ok_q;
  logic                          inflight_q;
  int unsigned                   age_q;
  line_t                         data_q;
  err_e                          error_q;
  logic        [     SYND_W-1:0] syndrome_q;
  logic        [CORR_BITS_W-1:0] bits_q;
  logic        [     SYND_W-1:0] s3_q;
  logic                          issue;
  maddr_t                        issue_addr;
  logic                          last_cycle;

  // A held read is taken only while the stub could also take a fast one.
  // The slow input models a bank off the nominal code: no fast path, held
  // reads still served.
  assign host.ready         = ready;
  assign host.req_ready     = host.req_valid & issue_ok_q;
  // a held read that is not taken ends by settle time-out while settle_fail
  assign host.req_error     = host.req_valid & ~issue_ok_q & settle_fail;
  assign host.invalidate    = invalidate;

  assign issue              = host.fast_strobe | (host.req_valid & host.req_ready);
  assign issue_addr         = host.fast_strobe ? host.fast_addr : host.req_addr;
  assign last_cycle         = inflight_q && age_q == rd_wait + 2;

  // flags and data at the fixed offsets after the issue cycle
  assign host.flag_valid    = inflight_q && age_q == rd_wait + 1;
  assign host.flag_single   = host.flag_valid ? error_q == ERR_SINGLE : 1'bx;
  assign host.flag_double   = host.flag_valid ? error_q == ERR_DOUBLE : 1'bx;
  assign host.flag_syndrome = host.flag_valid ? (error_q == ERR_NONE ? '0 : syndrome_q) : 'x;
  assign host.flag_bits     = host.flag_valid ? (error_q == ERR_SINGLE ? bits_q : '0) : 'x;
  assign host.flag_s3       = host.flag_valid ? (error_q == ERR_DOUBLE ? s3_q : '0) : 'x;
  assign host.data_valid    = last_cycle;
  assign host.data          = last_cycle ? data_q : 'x;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      host.fast_ok <= 1'b0;
      issue_ok_q   <= 1'b0;
      inflight_q   <= 1'b0;
      age_q        <= 0;
      data_q       <= '0;
      error_q      <= ERR_NONE;
      syndrome_q   <= '0;
      bits_q       <= '0;
      s3_q         <= '0;
    end else begin
      if (host.fast_strobe && !host.fast_ok) begin
        $error("bank %0d: fast_strobe without fast_ok", BANK);
      end
      if (issue && inflight_q && !last_cycle) begin
        $error("bank %0d: second read issued while one is in flight", BANK);
      end

      if (issue) begin
        int unsigned key;
        key = line_key(BANK, 32'(issue_addr.psect), 32'(issue_addr.line));
        inflight_q <= 1'b1;
        age_q      <= 1;
        error_q    <= error_of(key);
        syndrome_q <= syndrome_of(key);
        bits_q     <= bits_of(key);
        s3_q       <= s3_of(key);
        data_q     <= content(BANK, 32'(issue_addr.psect), 32'(issue_addr.line));
        if (error_of(key) == ERR_DOUBLE) begin
          data_q <= ~content(BANK, 32'(issue_addr.psect), 32'(issue_addr.line));
        end
      end else if (last_cycle) begin
        inflight_q <= 1'b0;
      end else if (inflight_q) begin
        age_q <= age_q + 1;
      end

      issue_ok_q   <= ready & !busy & !issue & (!inflight_q | last_cycle);
      host.fast_ok <= ready & !busy & !slow & !issue & (!inflight_q | last_cycle);
    end
  end

endmodule
