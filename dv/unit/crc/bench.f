rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/ecc/cbr_crc32.sv
dv/unit/crc/tb_crc32.sv
--top tb_crc32
+SEED=1
