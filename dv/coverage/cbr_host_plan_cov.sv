// =============================================================================
// cbr_host_plan_cov.sv : test plan cover points of the host port
// =============================================================================

module cbr_host_plan_cov
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic addr_phase,
    input logic addr_hit,
    input logic any_fast,
    input logic hwrite,
    input logic addr_remapped,
    input logic held,
    input logic held_issue,
    input logic held_remapped,
    input logic [PSECT_W-1:0] held_psect,
    input logic read_done,
    input logic double_error,
    input logic killed,
    input logic invalidate_now
);

  logic               addr_read;
  logic               held_q;
  logic [PSECT_W-1:0] held_psect_q;

  assign addr_read = addr_phase && !hwrite;

  always_ff @(posedge clk) begin
    held_q       <= held;
    held_psect_q <= held_psect;
  end

  // hits and misses, remapped and plain
  c_hit_remapped :
  cover property (@(posedge clk) disable iff (!rst_n) addr_read && addr_hit && addr_remapped);
  c_hit_plain :
  cover property (@(posedge clk) disable iff (!rst_n) addr_read && addr_hit && !addr_remapped);
  c_fast_miss_remapped :
  cover property (@(posedge clk) disable iff (!rst_n)
      addr_read && !addr_hit && any_fast && addr_remapped);
  c_fast_miss_plain :
  cover property (@(posedge clk) disable iff (!rst_n)
      addr_read && !addr_hit && any_fast && !addr_remapped);
  c_held_miss_remapped :
  cover property (@(posedge clk) disable iff (!rst_n) held_issue && held_remapped);
  c_held_miss_plain :
  cover property (@(posedge clk) disable iff (!rst_n) held_issue && !held_remapped);

  // uncorrectable misses
  c_uncorrectable_remapped :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && double_error && held_remapped);
  c_uncorrectable_plain :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && double_error && !held_remapped);

  // fill dropped and held read redirected
  c_fill_dropped :
  cover property (@(posedge clk) disable iff (!rst_n) read_done && (killed || invalidate_now));
  c_held_redirected :
  cover property (@(posedge clk) disable iff (!rst_n) held && held_q && held_psect != held_psect_q);

endmodule

bind cbr_ahb_port cbr_host_plan_cov u_host_plan_cov (
    .clk           (clk),
    .rst_n         (rst_n),
    .addr_phase    (addr_phase),
    .addr_hit      (addr_hit),
    .any_fast      (any_fast),
    .hwrite        (hwrite),
    .addr_remapped (lk_addr.hit),
    .held          (state_q == ST_HELD),
    .held_issue    (state_q == ST_HELD && sel_req_ready),
    .held_remapped (lk_held.hit),
    .held_psect    (lk_held.psect),
    .read_done     (read_done),
    .double_error  (double_q),
    .killed        (kill_q),
    .invalidate_now(sel_invalidate)
);
