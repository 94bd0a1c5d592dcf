// =============================================================================
// cbr_ahb_port_chk.sv : AHB slave and bank handshake assertions
// =============================================================================

module cbr_ahb_port_chk
  import cbr_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // AHB5
    input logic        hsel,
    input logic        hready,
    input logic        nonseq_or_seq,
    input logic        hwrite,
    input logic        hreadyout,
    input logic        hresp,
    input logic [31:0] hrdata,
    input logic        hexokay,

    // banks
    input logic [NUM_BANKS-1:0] fast_ok,
    input logic [NUM_BANKS-1:0] fast_strobe,
    input logic [NUM_BANKS-1:0] req_valid,
    input logic [NUM_BANKS-1:0] req_ready,
    input logic [NUM_BANKS-1:0] req_error,
    input logic [NUM_BANKS-1:0] flag_valid,
    input logic [NUM_BANKS-1:0] flag_single,
    input logic [NUM_BANKS-1:0] flag_double,
    input logic [NUM_BANKS-1:0][CORR_BITS_W-1:0] flag_bits,
    input logic [NUM_BANKS-1:0] data_valid,
    input logic [NUM_BANKS-1:0] invalidate,

    // line buffers
    input logic [NUM_BANKS-1:0] buffer_hit,
    input logic [NUM_BANKS-1:0] fill
);

  logic taken;

  assign taken = hsel & hready & nonseq_or_seq;

  // ---------------------------------------------------------------------------
  // AHB responses
  // ---------------------------------------------------------------------------
  a_error_second_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hresp && !hreadyout |=> hresp && hreadyout);

  a_error_first_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) hresp && hreadyout |-> $past(
      hresp && !hreadyout
  ));

  a_idle_okay :
  assert property (@(posedge clk) disable iff (!rst_n) hreadyout && !taken |=> hreadyout && !hresp);

  a_write_error :
  assert property (@(posedge clk) disable iff (!rst_n) hreadyout && taken && hwrite |=> hresp && !hreadyout);

  a_hexokay_low :
  assert property (@(posedge clk) disable iff (!rst_n) !hexokay);

  a_outputs_known :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown({hreadyout, hresp, hexokay}));

  a_rdata_known :
  assert property (@(posedge clk) disable iff (!rst_n) hreadyout && !hresp |-> !$isunknown(hrdata));

  // HREADY on the bus is this slave's own while its data phase waits
  a_bus_waits_with_slave :
  assert property (@(posedge clk) disable iff (!rst_n) !hreadyout |-> !hready);

  // ---------------------------------------------------------------------------
  // Bank requests
  // ---------------------------------------------------------------------------
  logic [NUM_BANKS-1:0] outstanding_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding_q <= '0;
    end else begin
      outstanding_q <= (outstanding_q | fast_strobe | (req_valid & req_ready)) & ~data_valid
                     & ~req_error;
    end
  end

  for (genvar bank = 0; bank < NUM_BANKS; bank++) begin : g_bank
    a_strobe_needs_fast_ok :
    assert property (@(posedge clk) disable iff (!rst_n) fast_strobe[bank] |-> fast_ok[bank]);

    a_one_outstanding :
    assert property (@(posedge clk) disable iff (!rst_n)
        fast_strobe[bank] || req_valid[bank] |-> !outstanding_q[bank]);

    a_no_strobe_while_held :
    assert property (@(posedge clk) disable iff (!rst_n) fast_strobe[bank] |-> !(|req_valid));

    a_held_until_ready :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[bank] && !req_ready[bank] && !req_error[bank] |=> req_valid[bank]);

    a_error_ends_hold :
    assert property (@(posedge clk) disable iff (!rst_n)
        req_valid[bank] && req_error[bank] |=> !req_valid[bank] && hresp && !hreadyout);

    a_error_not_with_issue :
    assert property (@(posedge clk) disable iff (!rst_n) !(req_ready[bank] && req_error[bank]));

    a_flags_expected :
    assert property (@(posedge clk) disable iff (!rst_n) flag_valid[bank] |-> outstanding_q[bank]);

    a_one_flag :
    assert property (@(posedge clk) disable iff (!rst_n)
        flag_valid[bank] |-> !(flag_single[bank] && flag_double[bank]));

    a_data_after_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        data_valid[bank] |-> outstanding_q[bank] && $past(
        flag_valid[bank]
    ));

    // a pair read ended by a settle time-out between its two strobes
    a_error_ends_read :
    assert property (@(posedge clk) disable iff (!rst_n)
        outstanding_q[bank] && req_error[bank] |=> hresp && !hreadyout);

    a_bits_match_flags :
    assert property (@(posedge clk) disable iff (!rst_n)
        flag_valid[bank] |-> (flag_bits[bank] != '0) == flag_single[bank]);

    a_fill_correctable :
    assert property (@(posedge clk) disable iff (!rst_n) fill[bank] |-> !$past(flag_double[bank]));

    a_no_hit_on_invalidate :
    assert property (@(posedge clk) disable iff (!rst_n) buffer_hit[bank] |-> !invalidate[bank]);

    a_no_fill_on_invalidate :
    assert property (@(posedge clk) disable iff (!rst_n) fill[bank] |-> !invalidate[bank]);

    a_fill_with_data :
    assert property (@(posedge clk) disable iff (!rst_n) fill[bank] |-> data_valid[bank]);
  end

endmodule

bind cbr_ahb_port cbr_ahb_port_chk u_ahb_port_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .hsel         (hsel),
    .hready       (hready),
    .nonseq_or_seq(htrans[1]),
    .hwrite       (hwrite),
    .hreadyout    (hreadyout),
    .hresp        (hresp),
    .hrdata       (hrdata),
    .hexokay      (hexokay),
    .fast_ok      (fast_ok),
    .fast_strobe  (fast_strobe),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_error    (req_error),
    .flag_valid   (flag_valid),
    .flag_single  (flag_single),
    .flag_double  (flag_double),
    .flag_bits    (flag_bits),
    .data_valid   (data_valid),
    .invalidate   (invalidate),
    .buffer_hit   (buffer_hit),
    .fill         (fill)
);
