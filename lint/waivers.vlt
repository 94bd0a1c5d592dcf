// =============================================================================
// waivers.vlt : lint waivers of the shipped build
// =============================================================================
`verilator_config

// The package keeps the whole array geometry for the later units and the
// testbench, so some constants are not yet read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cbr_pkg.sv"

// The test access port is a later unit. Its inputs are reserved at the top.
lint_off -rule UNUSEDSIGNAL -file "*rtl/top/cbr_top.sv" -match "*Signal is not used: 't*"

// The abort strobe keeps the name the scan specification gives it. Verilator
// renames the symbol in any C++ it writes, so the clash is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/if/cbr_bist_if.sv" -match "*'abort'*"
lint_off -rule SYMRSVDWORD -file "*rtl/if/cbr_patrol_if.sv" -match "*'abort'*"
