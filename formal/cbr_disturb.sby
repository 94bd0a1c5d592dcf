# =============================================================================
# cbr_disturb.sby : disturb count, lost strobe and queue proofs
# =============================================================================

[tasks]
bmc
prove

[options]
bmc: mode bmc
bmc: depth 24
prove: mode prove

[engines]
bmc: abc bmc3
prove: abc pdr

[script]
bmc: read_slang -D CBR_FV_SMALL_DOMAIN --top cbr_disturb_fv cbr_pkg.sv cbr_macro_if.sv cbr_disturb_if.sv cbr_ram_1r1w.sv cbr_disturb.sv cbr_disturb_fv.sv
prove: read_slang --top cbr_disturb_fv cbr_pkg.sv cbr_macro_if.sv cbr_disturb_if.sv cbr_ram_1r1w.sv cbr_disturb.sv cbr_disturb_fv.sv
prep -top cbr_disturb_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/if/cbr_macro_if.sv
../rtl/if/cbr_disturb_if.sv
../rtl/lib/cbr_ram_1r1w.sv
../rtl/disturb/cbr_disturb.sv
cbr_disturb_fv.sv
