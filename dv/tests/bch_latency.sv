// =============================================================================
// bch_latency.sv : host hit and miss lengths at RD_WAIT 11 and 3
// =============================================================================

module cbr_test;
  localparam int SETTINGS = 2;

  int  read_waits[SETTINGS] = '{11, 3};
  real access_ns [SETTINGS] = '{25.0, 6.0};

  `include "bch_latency_steps.svh"

  initial begin
    cbr_tb.begin_test("bch_latency");
    run_settings("bch_latency");
    cbr_tb.finish();
  end

endmodule
