// =============================================================================
// cbr_line_buffer_props.sv : line buffer proved properties for simulation
// =============================================================================

module cbr_line_buffer_props
  import cbr_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic [1:0] valid_q,
    input logic       victim,
    input logic       lookup_hit,
    input logic       lookup_entry,
    input logic       touch,
    input logic       fill,
    input logic       invalidate
);

  // reference replacement state
  logic [1:0] model_valid_q;
  logic       model_lru_q;
  logic       model_victim;

  assign model_victim = !model_valid_q[0] ? 1'b0 : !model_valid_q[1] ? 1'b1 : model_lru_q;

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      model_valid_q <= '0;
    end else if (fill) begin
      model_valid_q[model_victim] <= 1'b1;
      model_lru_q                 <= !model_victim;
    end else if (touch) begin
      model_lru_q <= !lookup_entry;
    end
  end

  // entry used last by a hit or a fill, forgotten on invalidation
  logic recent_valid_q;
  logic recent_entry_q;

  always_ff @(posedge clk) begin
    if (!rst_n || invalidate) begin
      recent_valid_q <= 1'b0;
    end else if (fill) begin
      recent_valid_q <= 1'b1;
      recent_entry_q <= victim;
    end else if (touch) begin
      recent_valid_q <= 1'b1;
      recent_entry_q <= lookup_entry;
    end
  end

  p_no_hit_on_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n) invalidate |-> !lookup_hit)
  else $error("line buffer hit in an invalidation cycle");

  p_no_hit_on_filled_entry :
  assert property (@(posedge clk) disable iff (!rst_n) fill && lookup_hit |-> lookup_entry != victim)
  else $error("line buffer hit on the entry being filled");

  p_empty_after_invalidate :
  assert property (@(posedge clk) disable iff (!rst_n) invalidate |=> valid_q == '0)
  else $error("line buffer entry valid after an invalidation");

  p_victim_not_recent :
  assert property (@(posedge clk) disable iff (!rst_n) recent_valid_q |-> victim != recent_entry_q)
  else $error("line buffer victim is the most recently used entry");

  p_victim_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) victim == model_victim)
  else $error("line buffer victim is not the invalid or least recent entry");

  p_valid_matches_model :
  assert property (@(posedge clk) disable iff (!rst_n) valid_q == model_valid_q)
  else $error("line buffer valid bits differ from the reference");

endmodule

bind cbr_line_buffer cbr_line_buffer_props u_line_buffer_props (
    .clk         (clk),
    .rst_n       (rst_n),
    .valid_q     (valid_q),
    .victim      (victim),
    .lookup_hit  (lookup_hit),
    .lookup_entry(lookup_entry),
    .touch       (touch),
    .fill        (fill),
    .invalidate  (invalidate)
);
