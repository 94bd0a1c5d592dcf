rtl/pkg/cbr_pkg.sv
rtl/if/cbr_regbus_if.sv
rtl/if/cbr_tdr_if.sv
rtl/lib/cbr_sync.sv
rtl/lib/cbr_reset_sync.sv
rtl/jtag/cbr_tap.sv
rtl/jtag/cbr_jtag_bridge_tck.sv
rtl/jtag/cbr_jtag_bridge_sys.sv
rtl/jtag/cbr_jtag_bridge.sv
rtl/chk/cbr_tap_chk.sv
rtl/chk/cbr_jtag_bridge_chk.sv
formal/sva/cbr_jtag_bridge_props.sv
dv/unit/jtag/cbr_jtag_tb.sv
--top cbr_jtag_tb
+SEED=1
