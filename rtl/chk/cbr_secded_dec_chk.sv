// =============================================================================
// cbr_secded_dec_chk.sv : SECDED decoder assertions and bind
// =============================================================================

module cbr_secded_dec_chk
  import cbr_pkg::*;
#(
    parameter int unsigned TAG_W = 4
) (
    input logic clk,
    input logic rst_n,

    input logic in_valid,
    input logic s1_single,
    input logic s1_double,

    input logic                  out_valid,
    input codeword_t             out_flip,
    input logic                  out_single,
    input logic                  out_double,
    input logic      [TAG_W-1:0] out_tag
);

  a_s1_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) in_valid |-> !(s1_single && s1_double))
  else $error("stage 1 flags both single and double");

  a_out_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> !(out_single && out_double))
  else $error("stage 2 flags both single and double");

  a_flip_onehot :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid |-> (out_single ? $onehot(
      out_flip
  ) : (out_flip == '0)))
  else $error("flip mask is not one bit for a single error or zero otherwise");

  a_valid_follows :
  assert property (@(posedge clk) disable iff (!rst_n) out_valid == ($past(
      in_valid
  ) && $past(
      rst_n
  )))
  else $error("out_valid does not follow in_valid");

  a_control_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({out_valid, out_tag}))
  else $error("decoder valid or tag unknown after reset");

endmodule

bind cbr_secded_dec cbr_secded_dec_chk #(
    .TAG_W(TAG_W)
) u_secded_dec_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .in_valid  (in_valid),
    .s1_single (s1_single),
    .s1_double (s1_double),
    .out_valid (out_valid),
    .out_flip  (out_flip),
    .out_single(out_single),
    .out_double(out_double),
    .out_tag   (out_tag)
);
