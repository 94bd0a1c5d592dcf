rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/ecc/cbr_bch_enc.sv
rtl/ecc/cbr_bch_dec.sv
rtl/chk/cbr_bch_dec_chk.sv
dv/ref/cbr_ref_bch.sv
dv/unit/bch/tb_bch.sv
--top tb_bch
+SEED=1
