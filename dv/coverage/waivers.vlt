// =============================================================================
// waivers.vlt : Verilator warnings of the testbench in coverage builds
// =============================================================================
`verilator_config

// check_eq takes a 256-bit argument so one task compares any field, and every
// call in the bench and the tests widens a narrower value into it.
lint_off -rule WIDTHEXPAND -file "*dv/tb/cbr_tb.sv"
lint_off -rule WIDTHEXPAND -file "*dv/tests/*"

// The macro model waits a delay computed at run time.
lint_off -rule ZERODLY -file "*dv/model/cbr_flash_model.sv"
