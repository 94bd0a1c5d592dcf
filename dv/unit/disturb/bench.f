rtl/pkg/cbr_pkg.sv
rtl/if/cbr_macro_if.sv
rtl/if/cbr_disturb_if.sv
rtl/lib/cbr_ram_1r1w.sv
rtl/disturb/cbr_disturb.sv
rtl/chk/cbr_disturb_chk.sv
dv/unit/disturb/cbr_disturb_tb.sv
--top cbr_disturb_tb
+SEED=1
