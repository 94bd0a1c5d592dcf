rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_trim_pkg.sv
rtl/if/cbr_trim_if.sv
rtl/if/cbr_trim_reg_if.sv
rtl/trim/cbr_trim_bank.sv
rtl/trim/cbr_temp_trim.sv
rtl/chk/cbr_temp_trim_chk.sv
dv/unit/trim/cbr_temp_trim_tb.sv
--top cbr_temp_trim_tb
