# =============================================================================
# cbr_bank_seq.sby : bank settle, read window and grant proofs
# =============================================================================

[tasks]
safety
preempt
accept
host
host_change
bch_safety
bch_steady
bch_steady_deep
bch_host

[options]
safety: mode bmc
safety: depth 30
preempt: mode bmc
preempt: depth 24
accept: mode bmc
accept: depth 72
host: mode bmc
host: depth 40
host_change: mode bmc
host_change: depth 48
bch_safety: mode bmc
bch_safety: depth 24
bch_steady: mode bmc
bch_steady: depth 24
bch_steady_deep: mode bmc
bch_steady_deep: depth 40
bch_host: mode bmc
bch_host: depth 32

[engines]
safety: abc bmc3
preempt: smtbmc yices
accept: abc bmc3
host: abc bmc3
host_change: smtbmc yices
bch_safety: abc bmc3
bch_steady: abc bmc3
bch_steady_deep: abc bmc3
bch_host: abc bmc3

[script]
safety: read_slang --top cbr_bank_seq_fv cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bank_seq_fv.sv
preempt: read_slang --top cbr_bank_seq_fv -G PREEMPT=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bank_seq_fv.sv
accept: read_slang --top cbr_bank_seq_fv -G LIVE=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bank_seq_fv.sv
host: read_slang --top cbr_bank_seq_fv -G HOST_END=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bank_seq_fv.sv
host_change: read_slang --top cbr_bank_seq_fv -G HOST_END=1 -G HOST_CHANGE=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bank_seq_fv.sv
bch_safety: read_slang --top cbr_bank_seq_fv --unroll-limit=100000 -G BCH=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bch_dec.sv cbr_bank_seq_fv.sv
bch_steady: read_slang --top cbr_bank_seq_fv --unroll-limit=100000 -G BCH=1 -G STEADY=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bch_dec.sv cbr_bank_seq_fv.sv
bch_steady_deep: read_slang --top cbr_bank_seq_fv --unroll-limit=100000 -G BCH=1 -G STEADY=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bch_dec.sv cbr_bank_seq_fv.sv
bch_host: read_slang --top cbr_bank_seq_fv --unroll-limit=100000 -G BCH=1 -G PAIR_END=1 cbr_pkg.sv cbr_bch_pkg.sv cbr_bank_if.sv cbr_host_if.sv cbr_macro_if.sv cbr_bank_arb.sv cbr_sense_ref.sv cbr_macro_seq.sv cbr_bch_dec.sv cbr_bank_seq_fv.sv
prep -top cbr_bank_seq_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/pkg/cbr_bch_pkg.sv
../rtl/if/cbr_bank_if.sv
../rtl/if/cbr_host_if.sv
../rtl/if/cbr_macro_if.sv
../rtl/bank/cbr_bank_arb.sv
../rtl/bank/cbr_sense_ref.sv
../rtl/bank/cbr_macro_seq.sv
../rtl/ecc/cbr_bch_dec.sv
cbr_bank_seq_fv.sv
