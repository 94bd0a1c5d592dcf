rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/if/cbr_pe_if.sv
rtl/if/cbr_bank_if.sv
rtl/ecc/cbr_secded_enc.sv
rtl/ecc/cbr_bch_enc.sv
rtl/bank/cbr_pe_engine.sv
rtl/chk/cbr_pe_engine_chk.sv
dv/ref/cbr_ref_bch.sv
dv/unit/pe/cbr_pe_bank_stub.sv
dv/unit/pe/cbr_pe_tb.sv
--top cbr_pe_tb
