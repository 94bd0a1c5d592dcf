dv/model/cbr_flash_model.sv
dv/ref/cbr_ref_bch.sv
dv/ref/cbr_ref_pkg.sv
dv/ref/cbr_ref_trim.sv
dv/model/cbr_flash_scan_dpi.sv
dv/ref/cbr_ref_bch.sv
dv/ref/cbr_ref_scan.sv
dv/ref/cbr_ref_patrol.sv
dv/tb/cbr_regs_pkg.sv
dv/ref/cbr_ref_disturb.sv
dv/ref/cbr_ref_jtag.sv
dv/bfm/cbr_ahb_bfm.sv
dv/bfm/cbr_apb_bfm.sv
dv/bfm/cbr_jtag_bfm.sv
dv/tb/cbr_tb.sv
