# =============================================================================
# cbr_line_buffer.sby : line buffer hit, invalidate and LRU proofs
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top cbr_line_buffer_fv cbr_pkg.sv cbr_line_buffer.sv cbr_line_buffer_fv.sv
prep -top cbr_line_buffer_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/host/cbr_line_buffer.sv
cbr_line_buffer_fv.sv
