// =============================================================================
// cbr_top_plan_cov.sv : test plan cover points at the top ports
// =============================================================================

module cbr_top_plan_cov (
    input logic clk,
    input logic rst_n,

    input logic ahb_request,
    input logic apb_setup
);

  logic rst_n_q;

  always_ff @(posedge clk) rst_n_q <= rst_n;

  c_ahb_first_cycle :
  cover property (@(posedge clk) rst_n && !rst_n_q && ahb_request);
  c_apb_first_cycle :
  cover property (@(posedge clk) rst_n && !rst_n_q && apb_setup);

endmodule

bind cbr_top cbr_top_plan_cov u_top_plan_cov (
    .clk        (clk),
    .rst_n      (rst_n),
    .ahb_request(hsel && htrans[1] && hready),
    .apb_setup  (psel && !penable)
);
