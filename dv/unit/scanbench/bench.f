rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/if/cbr_macro_if.sv
rtl/if/cbr_bank_if.sv
rtl/if/cbr_host_if.sv
rtl/if/cbr_pe_if.sv
rtl/if/cbr_cam_if.sv
rtl/if/cbr_bist_if.sv
rtl/ecc/cbr_secded_enc.sv
rtl/ecc/cbr_bch_enc.sv
rtl/ecc/cbr_secded_dec.sv
rtl/bank/cbr_pe_engine.sv
rtl/bank/cbr_sense_ref.sv
rtl/bank/cbr_macro_seq.sv
rtl/bank/cbr_bank_arb.sv
rtl/ecc/cbr_bch_dec.sv
rtl/bank/cbr_bank.sv
rtl/lib/cbr_ram_sp.sv
rtl/bist/cbr_failbit_stats.sv
rtl/bist/cbr_bist_search.sv
rtl/bist/cbr_margin_bist.sv
rtl/chk/cbr_sense_ref_chk.sv
rtl/chk/cbr_macro_seq_chk.sv
rtl/chk/cbr_bank_arb_chk.sv
rtl/chk/cbr_bch_dec_chk.sv
rtl/chk/cbr_pe_engine_chk.sv
rtl/chk/cbr_failbit_stats_chk.sv
rtl/chk/cbr_margin_bist_chk.sv
dv/model/cbr_flash_model.sv
dv/ref/cbr_ref_bch.sv
dv/model/cbr_pair_read_stub.sv
dv/model/cbr_flash_scan_dpi.sv
dv/ref/cbr_ref_pkg.sv
dv/ref/cbr_ref_scan.sv
dv/unit/scanbench/cbr_scan_tb.sv
dv/model/cbr_flash_model.c
--top cbr_scan_tb
