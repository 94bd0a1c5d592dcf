# =============================================================================
# cbr_pe_engine.sby : program mask and pulse limit proofs
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc boolector

[script]
read_slang --top cbr_pe_engine_fv cbr_pkg.sv cbr_ecc_pkg.sv cbr_bch_pkg.sv cbr_pe_if.sv cbr_bank_if.sv cbr_secded_enc.sv cbr_bch_enc.sv cbr_pe_engine.sv cbr_pe_engine_fv.sv
prep -top cbr_pe_engine_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/pkg/cbr_ecc_pkg.sv
../rtl/pkg/cbr_bch_pkg.sv
../rtl/if/cbr_pe_if.sv
../rtl/if/cbr_bank_if.sv
../rtl/ecc/cbr_secded_enc.sv
../rtl/ecc/cbr_bch_enc.sv
../rtl/bank/cbr_pe_engine.sv
cbr_pe_engine_fv.sv
