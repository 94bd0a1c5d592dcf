rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/if/cbr_macro_if.sv
rtl/if/cbr_bank_if.sv
rtl/if/cbr_host_if.sv
rtl/if/cbr_cam_if.sv
rtl/if/cbr_cam_upd_if.sv
rtl/if/cbr_pe_if.sv
rtl/if/cbr_rec_if.sv
rtl/if/cbr_repair_if.sv
rtl/if/cbr_trim_if.sv
rtl/if/cbr_disturb_if.sv
rtl/ecc/cbr_secded_enc.sv
rtl/ecc/cbr_bch_enc.sv
rtl/ecc/cbr_secded_dec.sv
rtl/ecc/cbr_crc32.sv
rtl/host/cbr_remap_cam.sv
rtl/bank/cbr_pe_engine.sv
rtl/bank/cbr_sense_ref.sv
rtl/bank/cbr_macro_seq.sv
rtl/bank/cbr_bank_arb.sv
rtl/ecc/cbr_bch_dec.sv
rtl/bank/cbr_bank.sv
rtl/rec/cbr_rec_log_scan.sv
rtl/rec/cbr_rec_trim_scan.sv
rtl/rec/cbr_rec_writer.sv
rtl/rec/cbr_record_store.sv
rtl/lib/cbr_ram_sp.sv
rtl/lib/cbr_ram_1r1w.sv
rtl/disturb/cbr_disturb.sv
rtl/repair/cbr_repair_copy.sv
rtl/repair/cbr_repair_readback.sv
rtl/repair/cbr_repair_events.sv
rtl/repair/cbr_repair_plan.sv
rtl/repair/cbr_repair_ports.sv
rtl/repair/cbr_repair.sv
rtl/chk/cbr_sense_ref_chk.sv
rtl/chk/cbr_macro_seq_chk.sv
rtl/chk/cbr_bank_arb_chk.sv
rtl/chk/cbr_bch_dec_chk.sv
rtl/chk/cbr_pe_engine_chk.sv
rtl/chk/cbr_secded_dec_chk.sv
rtl/chk/cbr_remap_cam_chk.sv
rtl/chk/cbr_record_store_chk.sv
rtl/chk/cbr_repair_shadow.sv
rtl/chk/cbr_repair_chk.sv
rtl/chk/cbr_repair_record_chk.sv
rtl/chk/cbr_disturb_chk.sv
dv/model/cbr_flash_model.sv
dv/model/cbr_flash_model.c
dv/ref/cbr_ref_bch.sv
dv/ref/cbr_ref_pkg.sv
dv/ref/cbr_ref_bch.sv
dv/unit/repair/cbr_pair_bank_stub.sv
dv/unit/repair/cbr_repair_tb.sv
--top cbr_repair_tb
