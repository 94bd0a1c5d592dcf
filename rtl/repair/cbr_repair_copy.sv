// =============================================================================
// cbr_repair_copy.sv : source line prefetch for the relocation copy
// =============================================================================

module cbr_repair_copy
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // copy control
    input logic               run,
    input logic               pair_mode,
    input logic [PSECT_W-1:0] source,
    input ref_t               nominal_ref,

    // source reads, one bank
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

    // oldest line or pair not yet taken
    output logic  head_valid,
    output line_t head_data,
    output line_t head_data_hi,
    output logic  head_ones,
    output logic  head_double,
    output logic  head_error,
    input  logic  pop,

    output logic quiet
);

  // ---------------------------------------------------------------------------
  // Sizes
  // ---------------------------------------------------------------------------
  // Four lines cover the read latency of the bank several times over, so the
  // program side finds its next line waiting whenever the bank had a free slot.
  localparam int unsigned DEPTH = 4;
  localparam int unsigned PTR_W = $clog2(DEPTH);
  localparam int unsigned COUNT_W = $clog2(DEPTH + 1);
  localparam logic [LINE_W-1:0] LAST_LINE = LINE_W'(LINES - 1);
  localparam logic [LINE_W-1:0] LAST_PAIR = LINE_W'(LINES - 2);

  typedef struct packed {
    logic  ones;
    logic  double_error;
    logic  error;
    line_t data;
    line_t data_hi;
  } entry_t;

  // ---------------------------------------------------------------------------
  // State
  // ---------------------------------------------------------------------------
  logic                   active_q;
  logic   [   LINE_W-1:0] issue_line_q;
  logic                   issue_end_q;
  logic                   req_valid_q;
  maddr_t                 req_addr_q;
  ref_t                   req_ref_q;
  logic                   req_pair_q;
  logic   [  COUNT_W-1:0] inflight_q;
  logic   [  COUNT_W-1:0] count_q;
  logic   [    PTR_W-1:0] write_ptr_q;
  logic   [    PTR_W-1:0] read_ptr_q;
  entry_t [    DEPTH-1:0] fifo_q;

  logic                   req_accept;
  logic                   push;
  logic                   take;
  logic   [COUNT_W+1-1:0] used;
  logic                   issue;
  entry_t                 incoming;
  logic   [   LINE_W-1:0] line_step;
  logic   [   LINE_W-1:0] last_issue;

  // ---------------------------------------------------------------------------
  // Credit and issue
  // ---------------------------------------------------------------------------
  assign req_accept = req_valid_q & req_ready;
  assign push = rsp_valid & active_q;
  assign take = pop & head_valid;

  // a pending request already holds its slot
  assign used = (COUNT_W + 1)'(count_q) + (COUNT_W + 1)'(inflight_q) + (COUNT_W + 1)'(req_valid_q);

  // a pair is read as one request at its even line
  assign line_step = pair_mode ? LINE_W'(2) : LINE_W'(1);
  assign last_issue = pair_mode ? LAST_PAIR : LAST_LINE;

  assign issue      = active_q & run & ~issue_end_q & (~req_valid_q | req_ready) &
                      (used < (COUNT_W + 1)'(DEPTH));

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      active_q     <= 1'b0;
      issue_line_q <= '0;
      issue_end_q  <= 1'b0;
      req_valid_q  <= 1'b0;
      req_addr_q   <= '0;
      req_ref_q    <= '0;
      req_pair_q   <= 1'b0;
    end else begin
      if (req_accept) req_valid_q <= 1'b0;

      // A request already raised stays up until the bank takes it, even when
      // the copy is stopped, and its answer is then dropped.
      if (!run) begin
        active_q     <= 1'b0;
        issue_line_q <= '0;
        issue_end_q  <= 1'b0;
      end else if (!active_q) begin
        active_q <= quiet;
      end else if (issue) begin
        req_valid_q  <= 1'b1;
        req_addr_q   <= '{psect: source, line: issue_line_q};
        req_ref_q    <= nominal_ref;
        req_pair_q   <= pair_mode;
        issue_line_q <= issue_line_q + line_step;
        issue_end_q  <= issue_line_q == last_issue;
      end
    end
  end

  // ---------------------------------------------------------------------------
  // Reads in flight
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      inflight_q <= '0;
    end else begin
      inflight_q <= inflight_q + COUNT_W'(req_accept) - COUNT_W'(rsp_valid);
    end
  end

  assign quiet = ~req_valid_q & (inflight_q == '0);

  // ---------------------------------------------------------------------------
  // Line FIFO
  // ---------------------------------------------------------------------------
  // the second line of a single-line answer is ignored
  assign incoming = '{
          ones: &rsp_data & (~pair_mode | &rsp_data_hi),
          double_error: rsp_double,
          error: rsp_status != RSP_OK,
          data: rsp_data,
          data_hi: rsp_data_hi
      };

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else if (!active_q) begin
      count_q     <= '0;
      write_ptr_q <= '0;
      read_ptr_q  <= '0;
    end else begin
      count_q <= count_q + COUNT_W'(push) - COUNT_W'(take);
      if (push) write_ptr_q <= write_ptr_q + PTR_W'(1);
      if (take) read_ptr_q <= read_ptr_q + PTR_W'(1);
    end
  end

  // entries are read only under count_q, so they need no reset
  always_ff @(posedge clk) begin
    if (push) fifo_q[write_ptr_q] <= incoming;
  end

  assign head_valid   = active_q & (count_q != '0);
  assign head_data    = fifo_q[read_ptr_q].data;
  assign head_data_hi = fifo_q[read_ptr_q].data_hi;
  assign head_ones    = fifo_q[read_ptr_q].ones;
  assign head_double  = fifo_q[read_ptr_q].double_error;
  assign head_error   = fifo_q[read_ptr_q].error;

  // ---------------------------------------------------------------------------
  // Request outputs
  // ---------------------------------------------------------------------------
  assign req_valid    = req_valid_q;
  assign req_addr     = req_addr_q;
  assign req_ref      = req_ref_q;
  assign req_pair     = req_pair_q;

endmodule
