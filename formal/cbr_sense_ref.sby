# =============================================================================
# cbr_sense_ref.sby : settle flag and reference code proofs
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top cbr_sense_ref_fv cbr_pkg.sv cbr_sense_ref.sv cbr_sense_ref_fv.sv
prep -top cbr_sense_ref_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/bank/cbr_sense_ref.sv
cbr_sense_ref_fv.sv
