# =============================================================================
# cbr_record_store_compact.sby : latest committed record kept by compaction proof
# =============================================================================

[options]
mode prove
depth 6

[engines]
smtbmc yices

[script]
read_slang --top cbr_record_store_compact_fv cbr_pkg.sv cbr_ecc_pkg.sv cbr_bank_if.sv cbr_pe_if.sv cbr_cam_upd_if.sv cbr_rec_if.sv cbr_trim_if.sv cbr_disturb_if.sv cbr_crc32.sv cbr_rec_log_scan.sv cbr_rec_trim_scan.sv cbr_rec_writer.sv cbr_record_store.sv cbr_record_store_compact_fv.sv
prep -top cbr_record_store_compact_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/pkg/cbr_ecc_pkg.sv
../rtl/if/cbr_bank_if.sv
../rtl/if/cbr_pe_if.sv
../rtl/if/cbr_cam_upd_if.sv
../rtl/if/cbr_rec_if.sv
../rtl/if/cbr_trim_if.sv
../rtl/if/cbr_disturb_if.sv
../rtl/ecc/cbr_crc32.sv
../rtl/rec/cbr_rec_log_scan.sv
../rtl/rec/cbr_rec_trim_scan.sv
../rtl/rec/cbr_rec_writer.sv
../rtl/rec/cbr_record_store.sv
cbr_record_store_compact_fv.sv
