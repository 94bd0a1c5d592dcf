// =============================================================================
// cbr_line_buffer_chk.sv : line buffer tag and fill assertions
// =============================================================================

module cbr_line_buffer_chk
  import cbr_pkg::*;
(
    input logic         clk,
    input logic         rst_n,
    input logic   [1:0] valid_q,
    input lline_t [1:0] tag_q,
    input logic         victim,
    input logic         lookup_hit,
    input logic         lookup_entry,
    input logic         touch,
    input logic         fill,
    input logic         invalidate
);

  a_tags_unique :
  assert property (@(posedge clk) disable iff (!rst_n) &valid_q |-> tag_q[0] != tag_q[1]);

  a_no_hit_on_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n) lookup_hit |-> !invalidate);

  a_no_hit_on_fill :
  assert property (@(posedge clk) disable iff (!rst_n)
      lookup_hit && fill |-> lookup_entry != victim);

  a_touch_on_hit :
  assert property (@(posedge clk) disable iff (!rst_n) touch |-> lookup_hit);

  a_fill_not_with_touch :
  assert property (@(posedge clk) disable iff (!rst_n) !(fill && touch));

endmodule

bind cbr_line_buffer cbr_line_buffer_chk u_line_buffer_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_q     (valid_q),
    .tag_q       (tag_q),
    .victim      (victim),
    .lookup_hit  (lookup_hit),
    .lookup_entry(lookup_entry),
    .touch       (touch),
    .fill        (fill),
    .invalidate  (invalidate)
);
