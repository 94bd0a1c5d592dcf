rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/ecc/cbr_secded_enc.sv
rtl/ecc/cbr_secded_dec.sv
rtl/chk/cbr_secded_dec_chk.sv
dv/unit/ecc/tb_secded.sv
--top tb_secded
+SEED=1
