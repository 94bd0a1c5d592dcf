// =============================================================================
// cbr_repair_readback.sv : refresh read-back of a copied sector
// =============================================================================

module cbr_repair_readback
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // read-back control
    input logic               run,
    input logic               pair_mode,
    input logic [PSECT_W-1:0] dest,
    input logic [PSECT_W-1:0] source,
    input ref_t               nominal_ref,

    // destination and source reads, one bank
    output logic      req_valid,
    input  logic      req_ready,
    output maddr_t    req_addr,
    output ref_t      req_ref,
    output logic      req_pair,
    input  logic      rsp_valid,
    input  bank_rsp_e rsp_status,
    input  line_t     rsp_data,
    input  line_t     rsp_data_hi,
    input  logic      rsp_double,

    // result, held while run stays high
    output logic              done,
    output logic              dest_bad,
    output logic              source_double,
    output logic              error,
    output logic [LINE_W-1:0] fail_line,

    output logic quiet
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Answers are compared as they arrive, so the credit only bounds the reads
  // in flight and needs no buffer behind it.
  localparam int unsigned DEPTH = 4;
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [LINE_W-1:0] LAST_LINE = LINE_W'(LINES - 1);
  localparam logic [LINE_W-1:0] LAST_PAIR = LINE_W'(LINES - 2);

  // ---------------------------------------------------------------------------
  // Issue, destination and source line in turn
  // ---------------------------------------------------------------------------
  logic                 active_q;
  logic                 stop_q;
  logic   [ LINE_W-1:0] issue_line_q;
  logic                 issue_source_q;
  logic                 issue_end_q;
  logic                 req_valid_q;
  maddr_t               req_addr_q;
  ref_t                 req_ref_q;
  logic                 req_pair_q;
  logic   [COUNT_W-1:0] inflight_q;

  logic                 req_accept;
  logic                 issue;
  logic   [  COUNT_W:0] used;
  logic   [ LINE_W-1:0] line_step;
  logic   [ LINE_W-1:0] last_line;

  // a pair is read and compared as one unit at its even line
  assign line_step = pair_mode ? LINE_W'(2) : LINE_W'(1);
  assign last_line = pair_mode ? LAST_PAIR : LAST_LINE;

  assign req_accept = req_valid_q & req_ready;
  assign used = (COUNT_W + 1)'(inflight_q) + (COUNT_W + 1)'(req_valid_q);
  assign issue      = active_q & run & ~stop_q & ~issue_end_q & (~req_valid_q | req_ready) &
                      (used < (COUNT_W + 1)'(DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q       <= 1'b0;
      issue_line_q   <= '0;
      issue_source_q <= 1'b0;
      issue_end_q    <= 1'b0;
      req_valid_q    <= 1'b0;
      req_addr_q     <= '0;
      req_ref_q      <= '0;
      req_pair_q     <= 1'b0;
    end else begin
      if (req_accept) req_valid_q <= 1'b0;

      // a raised request stays up until taken, and its answer is dropped
      if (!run) begin
        active_q       <= 1'b0;
        issue_line_q   <= '0;
        issue_source_q <= 1'b0;
        issue_end_q    <= 1'b0;
      end else if (!active_q) begin
        active_q <= quiet;
      end else if (issue) begin
        req_valid_q    <= 1'b1;
        req_addr_q     <= '{psect: issue_source_q ? source : dest, line: issue_line_q};
        req_ref_q      <= nominal_ref;
        req_pair_q     <= pair_mode;
        issue_source_q <= ~issue_source_q;
        if (issue_source_q) begin
          issue_line_q <= issue_line_q + line_step;
          issue_end_q  <= issue_line_q == last_line;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(req_accept) - COUNT_W'(rsp_valid);
    end
  end

  assign quiet = ~req_valid_q & (inflight_q == '0);

  // ---------------------------------------------------------------------------
  // Answers in pairs
  // ---------------------------------------------------------------------------
  logic               take;
  logic               rsp_source_q;
  line_t              dest_data_q;
  line_t              dest_data_hi_q;
  logic               data_differs;
  logic               dest_double_q;
  logic               dest_error_q;

  logic               pair_valid_q;
  logic               pair_error_q;
  logic               pair_source_double_q;
  logic               pair_dest_bad_q;
  logic  [LINE_W-1:0] pair_line_q;
  logic  [LINE_W-1:0] rsp_line_q;

  assign take = rsp_valid & active_q & ~stop_q;
  assign data_differs = (dest_data_q != rsp_data) | (pair_mode & (dest_data_hi_q != rsp_data_hi));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      rsp_source_q         <= 1'b0;
      rsp_line_q           <= '0;
      dest_double_q        <= 1'b0;
      dest_error_q         <= 1'b0;
      pair_valid_q         <= 1'b0;
      pair_error_q         <= 1'b0;
      pair_source_double_q <= 1'b0;
      pair_dest_bad_q      <= 1'b0;
      pair_line_q          <= '0;
    end else if (!active_q) begin
      rsp_source_q <= 1'b0;
      rsp_line_q   <= '0;
      pair_valid_q <= 1'b0;
    end else begin
      pair_valid_q <= 1'b0;
      if (take) begin
        rsp_source_q <= ~rsp_source_q;
        if (!rsp_source_q) begin
          dest_double_q <= rsp_double;
          dest_error_q  <= rsp_status != RSP_OK;
        end else begin
          pair_valid_q         <= 1'b1;
          pair_error_q         <= dest_error_q | (rsp_status != RSP_OK);
          pair_source_double_q <= rsp_double;
          pair_dest_bad_q      <= dest_double_q | data_differs;
          pair_line_q          <= rsp_line_q;
          rsp_line_q           <= rsp_line_q + line_step;
        end
      end
    end
  end

  // destination data is read only under the pair flags
  always_ff @(posedge clk) begin
    if (take && !rsp_source_q) begin
      dest_data_q    <= rsp_data;
      dest_data_hi_q <= rsp_data_hi;
    end
  end

  // ---------------------------------------------------------------------------
  // Result
  // ---------------------------------------------------------------------------
  logic              done_q;
  logic              dest_bad_q;
  logic              source_double_q;
  logic              error_q;
  logic [LINE_W-1:0] fail_line_q;
  logic              pair_fails;

  assign pair_fails = pair_error_q | pair_source_double_q | pair_dest_bad_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stop_q          <= 1'b0;
      done_q          <= 1'b0;
      dest_bad_q      <= 1'b0;
      source_double_q <= 1'b0;
      error_q         <= 1'b0;
      fail_line_q     <= '0;
    end else if (!active_q) begin
      stop_q          <= 1'b0;
      done_q          <= 1'b0;
      dest_bad_q      <= 1'b0;
      source_double_q <= 1'b0;
      error_q         <= 1'b0;
      fail_line_q     <= '0;
    end else if (pair_valid_q && !done_q) begin
      // a time-out outranks a source double error, which outranks the destination
      if (pair_fails) begin
        stop_q          <= 1'b1;
        done_q          <= 1'b1;
        error_q         <= pair_error_q;
        source_double_q <= ~pair_error_q & pair_source_double_q;
        dest_bad_q      <= ~pair_error_q & ~pair_source_double_q;
        fail_line_q     <= pair_line_q;
      end else if (pair_line_q == last_line) begin
        done_q <= 1'b1;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Outputs
  // ---------------------------------------------------------------------------
  assign req_valid     = req_valid_q;
  assign req_addr      = req_addr_q;
  assign req_ref       = req_ref_q;
  assign req_pair      = req_pair_q;
  assign done          = done_q;
  assign dest_bad      = dest_bad_q;
  assign source_double = source_double_q;
  assign error         = error_q;
  assign fail_line     = fail_line_q;

endmodule
