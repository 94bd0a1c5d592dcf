// =============================================================================
// cbr_line_buffer_fv.sv : line buffer proof wrapper
// =============================================================================

module cbr_line_buffer_fv
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input lline_t       lookup_line,
    input logic   [1:0] lookup_word,
    input logic         lookup_read,
    input logic         fill,
    input lline_t       fill_line,
    input line_t        fill_data,
    input logic         invalidate
);

  localparam int unsigned ENTRIES = 2;

  // ---------------------------------------------------------------------------
  // Reset in the first cycle
  // ---------------------------------------------------------------------------
  logic init_q = 1'b1;

  always_ff @(posedge clk) init_q <= 1'b0;

  always_comb begin
    if (init_q) assume (!rst_n);
  end

  // ---------------------------------------------------------------------------
  // Unit under proof, touched on a hit as the host port does
  // ---------------------------------------------------------------------------
  logic        lookup_hit;
  logic        lookup_entry;
  logic [31:0] lookup_data;
  logic        touch;

  assign touch = lookup_read & lookup_hit;

  cbr_line_buffer u_buffer (
      .clk         (clk),
      .rst_n       (rst_n),
      .lookup_line (lookup_line),
      .lookup_word (lookup_word),
      .lookup_hit  (lookup_hit),
      .lookup_entry(lookup_entry),
      .lookup_data (lookup_data),
      .touch       (touch),
      .touch_entry (lookup_entry),
      .fill        (fill),
      .fill_line   (fill_line),
      .fill_data   (fill_data),
      .invalidate  (invalidate)
  );

  // ---------------------------------------------------------------------------
  // Reference buffer
  // ---------------------------------------------------------------------------
  logic   [ENTRIES-1:0] model_valid;
  lline_t [ENTRIES-1:0] model_tag;
  logic                 model_lru;
  logic                 model_victim;
  logic   [ENTRIES-1:0] model_match;
  logic                 model_hit;
  logic                 model_entry;

  always_comb begin
    if (!model_valid[0]) model_victim = 1'b0;
    else if (!model_valid[1]) model_victim = 1'b1;
    else model_victim = model_lru;
  end

  for (genvar e = 0; e < ENTRIES; e++) begin : g_model_match
    assign model_match[e] = model_valid[e] & (model_tag[e] == lookup_line);
  end

  assign model_hit   = |model_match;
  assign model_entry = model_match[1];

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      model_valid <= '0;
    end else if (fill) begin
      model_valid[model_victim] <= 1'b1;
      model_tag[model_victim]   <= fill_line;
      model_lru                 <= !model_victim;
    end else if (touch) begin
      model_lru <= !model_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Host port rules
  // ---------------------------------------------------------------------------
  // A fill brings a line that missed in its address phase, and the port has
  // one transfer at a time, so the line is not in the buffer. A fill ends a
  // data phase and a touch needs an address phase, so they never meet.
  always_comb begin
    if (fill) begin
      assume (!(model_valid[0] && model_tag[0] == fill_line));
      assume (!(model_valid[1] && model_tag[1] == fill_line));
      assume (!lookup_read);
    end
  end

  // ---------------------------------------------------------------------------
  // Most recent use and previous cycle
  // ---------------------------------------------------------------------------
  logic recent_valid_q;
  logic recent_entry_q;
  logic invalidate_q;
  logic rst_q;

  always_ff @(posedge clk) begin
    rst_q        <= rst_n;
    invalidate_q <= invalidate;
    if (!rst_n || invalidate) begin
      recent_valid_q <= 1'b0;
    end else if (fill) begin
      recent_valid_q <= 1'b1;
      recent_entry_q <= model_victim;
    end else if (touch) begin
      recent_valid_q <= 1'b1;
      recent_entry_q <= lookup_entry;
    end
  end

  // ---------------------------------------------------------------------------
  // Assertions
  // ---------------------------------------------------------------------------
  always_comb begin
    if (rst_n) begin
      a_no_hit_on_invalidate : assert (!(lookup_hit && invalidate));

      a_no_hit_on_filled_entry : assert (!(lookup_hit && fill && lookup_entry == model_victim));

      a_hit_matches_model :
      assert (lookup_hit == (model_hit && !invalidate && !(fill && model_entry == model_victim)));

      a_entry_matches_model : assert (!lookup_hit || lookup_entry == model_entry);

      a_victim_not_recent : assert (!recent_valid_q || u_buffer.victim != recent_entry_q);

      a_victim_matches_model : assert (u_buffer.victim == model_victim);
    end

    if (rst_n && rst_q && invalidate_q) begin
      a_empty_after_invalidate : assert (u_buffer.valid_q == '0);
    end

    // state tracking for the induction step
    if (rst_n) begin
      a_valid_tracks : assert (u_buffer.valid_q == model_valid);
    end
    if (rst_n && model_valid[0]) begin
      a_tag_0_tracks : assert (u_buffer.tag_q[0] == model_tag[0]);
    end
    if (rst_n && model_valid[1]) begin
      a_tag_1_tracks : assert (u_buffer.tag_q[1] == model_tag[1]);
    end
    if (rst_n && &model_valid) begin
      a_lru_tracks : assert (u_buffer.lru_q == model_lru);

      a_tags_unique : assert (model_tag[0] != model_tag[1]);
    end
  end

  logic unused_data;
  assign unused_data = ^{lookup_word, lookup_data};

endmodule
