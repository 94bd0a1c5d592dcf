// =============================================================================
// bch_latency_low.sv : host hit and miss lengths at RD_WAIT 0 and 1
// =============================================================================

module cbr_test;
  localparam int SETTINGS = 2;

  int  read_waits[SETTINGS] = '{0, 1};
  real access_ns [SETTINGS] = '{1.0, 1.0};

  `include "bch_latency_steps.svh"

  initial begin
    cbr_tb.begin_test("bch_latency_low");
    run_settings("bch_latency_low");
    cbr_tb.finish();
  end

endmodule
