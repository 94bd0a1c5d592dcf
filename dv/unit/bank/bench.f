rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/if/cbr_macro_if.sv
rtl/if/cbr_bank_if.sv
rtl/if/cbr_host_if.sv
rtl/if/cbr_pe_if.sv
rtl/ecc/cbr_secded_enc.sv
rtl/ecc/cbr_bch_enc.sv
rtl/ecc/cbr_secded_dec.sv
rtl/ecc/cbr_bch_dec.sv
rtl/bank/cbr_pe_engine.sv
rtl/bank/cbr_sense_ref.sv
rtl/bank/cbr_macro_seq.sv
rtl/bank/cbr_bank_arb.sv
rtl/bank/cbr_bank.sv
rtl/chk/cbr_sense_ref_chk.sv
rtl/chk/cbr_macro_seq_chk.sv
rtl/chk/cbr_bank_arb_chk.sv
rtl/chk/cbr_pe_engine_chk.sv
rtl/chk/cbr_bch_dec_chk.sv
dv/ref/cbr_ref_bch.sv
dv/unit/bank/cbr_bank_tb_pkg.sv
dv/unit/bank/cbr_bank_macro_stub.sv
dv/unit/bank/cbr_bank_client_bfm.sv
dv/unit/bank/cbr_bank_tb.sv
--top cbr_bank_tb
