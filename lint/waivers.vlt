// =============================================================================
// waivers.vlt : lint waivers of the shipped build
// =============================================================================
`verilator_config

// The package keeps the whole array geometry for the later units and the
// testbench, so some constants are not yet read by the RTL.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cbr_pkg.sv"

// The decoder latency is read only by the decoder's checker and bench, and
// the encoder alone does not read the decoder's constants.
lint_off -rule UNUSEDPARAM -file "*rtl/pkg/cbr_bch_pkg.sv"


// The abort strobe keeps the name the scan specification gives it. Verilator
// renames the symbol in any C++ it writes, so the clash is harmless.
lint_off -rule SYMRSVDWORD -file "*rtl/if/cbr_bist_if.sv" -match "*'abort'*"
lint_off -rule SYMRSVDWORD -file "*rtl/if/cbr_patrol_if.sv" -match "*'abort'*"

// The synchronized TCK reset is also read as data. The bridge gates its
// update with it and passes it to the system half through a synchronizer.
lint_off -rule SYNCASYNCNET -file "*rtl/lib/cbr_reset_sync.sv" -match "*u_tck_reset_sync.stage*"
