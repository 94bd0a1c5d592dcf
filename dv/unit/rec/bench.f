rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/if/cbr_bank_if.sv
rtl/if/cbr_pe_if.sv
rtl/if/cbr_cam_upd_if.sv
rtl/if/cbr_rec_if.sv
rtl/if/cbr_trim_if.sv
rtl/if/cbr_disturb_if.sv
rtl/ecc/cbr_crc32.sv
rtl/rec/cbr_rec_log_scan.sv
rtl/rec/cbr_rec_trim_scan.sv
rtl/rec/cbr_rec_writer.sv
rtl/rec/cbr_record_store.sv
rtl/chk/cbr_record_store_chk.sv
formal/sva/cbr_record_store_props.sv
dv/unit/rec/tb_record_store.sv
--top tb_record_store
+seed=1
