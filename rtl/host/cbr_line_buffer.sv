// =============================================================================
// cbr_line_buffer.sv : two-entry host line buffer of one bank
// =============================================================================

module cbr_line_buffer
  import cbr_pkg::*;
#(
    parameter int unsigned WORD_W = 32
) (
    input logic clk,
    input logic rst_n,

    // address-phase lookup
    input  lline_t              lookup_line,
    input  logic   [       1:0] lookup_word,
    output logic                lookup_hit,
    output logic                lookup_entry,
    output logic   [WORD_W-1:0] lookup_data,

    // recency update on a hit
    input logic touch,
    input logic touch_entry,

    // fill of the least recently used entry
    input logic   fill,
    input lline_t fill_line,
    input line_t  fill_data,

    input logic invalidate
);

  // ---------------------------------------------------------------------------
  // Entries
  // ---------------------------------------------------------------------------
  localparam int unsigned ENTRIES = 2;
  localparam int unsigned WORDS = DATA_W / WORD_W;

  logic   [ENTRIES-1:0] valid_q;
  lline_t [ENTRIES-1:0] tag_q;
  line_t  [ENTRIES-1:0] data_q;

  // index of the least recently used entry
  logic                 lru_q;
  logic                 victim;

  // invalid entries are refilled first
  always_comb begin
    if (!valid_q[0]) begin
      victim = 1'b0;
    end else if (!valid_q[1]) begin
      victim = 1'b1;
    end else begin
      victim = lru_q;
    end
  end

  // ---------------------------------------------------------------------------
  // Tag compare
  // ---------------------------------------------------------------------------
  // An entry that is invalidated or refilled in this cycle never hits, because
  // its contents change at the end of the cycle.
  logic [ENTRIES-1:0] match;

  for (genvar entry = 0; entry < ENTRIES; entry++) begin : g_match
    assign match[entry] = valid_q[entry]
        & (tag_q[entry] == lookup_line)
        & !invalidate
        & !(fill && (victim == 1'(entry)));
  end

  assign lookup_hit   = |match;
  assign lookup_entry = match[1];

  // ---------------------------------------------------------------------------
  // Word select
  // ---------------------------------------------------------------------------
  logic [WORDS-1:0][WORD_W-1:0] hit_line;

  assign hit_line    = lookup_entry ? data_q[1] : data_q[0];
  assign lookup_data = hit_line[lookup_word];

  // ---------------------------------------------------------------------------
  // Valid bits and recency
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
      lru_q   <= 1'b0;
    end else if (invalidate) begin
      valid_q <= '0;
      lru_q   <= 1'b0;
    end else if (fill) begin
      valid_q[victim] <= 1'b1;
      lru_q           <= !victim;
    end else if (touch) begin
      lru_q <= !touch_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Tags and data
  // ---------------------------------------------------------------------------
  always_ff @(posedge clk) begin
    if (fill && !invalidate) begin
      tag_q[victim]  <= fill_line;
      data_q[victim] <= fill_data;
    end
  end

endmodule
