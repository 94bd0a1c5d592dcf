# =============================================================================
# cbr_jtag_bridge.sby : register bridge request crossing proof
# =============================================================================

[options]
mode bmc
depth 56
multiclock on

[engines]
smtbmc yices

[script]
read_slang --top cbr_jtag_bridge_fv cbr_pkg.sv cbr_tdr_if.sv cbr_regbus_if.sv cbr_sync.sv cbr_reset_sync.sv cbr_jtag_bridge_tck.sv cbr_jtag_bridge_sys.sv cbr_jtag_bridge.sv cbr_jtag_bridge_fv.sv
prep -top cbr_jtag_bridge_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/if/cbr_tdr_if.sv
../rtl/if/cbr_regbus_if.sv
../rtl/lib/cbr_sync.sv
../rtl/lib/cbr_reset_sync.sv
../rtl/jtag/cbr_jtag_bridge_tck.sv
../rtl/jtag/cbr_jtag_bridge_sys.sv
../rtl/jtag/cbr_jtag_bridge.sv
cbr_jtag_bridge_fv.sv
