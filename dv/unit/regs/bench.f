rtl/pkg/cbr_pkg.sv
rtl/if/cbr_cam_if.sv
rtl/if/cbr_pe_if.sv
rtl/if/cbr_bank_if.sv
rtl/if/cbr_rec_if.sv
rtl/if/cbr_hostlog_if.sv
rtl/if/cbr_bist_if.sv
rtl/if/cbr_repair_if.sv
rtl/if/cbr_regbus_if.sv
rtl/if/cbr_patrol_if.sv
rtl/if/cbr_trim_reg_if.sv
rtl/if/cbr_disturb_if.sv
rtl/regs/cbr_reg_pe.sv
rtl/regs/cbr_reg_raw.sv
rtl/regs/cbr_reg_rec.sv
rtl/regs/cbr_reg_cmd.sv
rtl/regs/cbr_reg_scan.sv
rtl/regs/cbr_reg_repair.sv
rtl/regs/cbr_reg_trim.sv
rtl/regs/cbr_reg_disturb.sv
rtl/patrol/cbr_patrol.sv
rtl/regs/cbr_reg_port.sv
rtl/regs/cbr_reg_cfg.sv
rtl/regs/cbr_reg_irq.sv
rtl/regs/cbr_apb_regs.sv
rtl/chk/cbr_apb_regs_chk.sv
rtl/chk/cbr_reg_scan_chk.sv
rtl/chk/cbr_patrol_chk.sv
rtl/chk/cbr_reg_trim_chk.sv
dv/tb/cbr_regs_pkg.sv
dv/unit/regs/cbr_apb_regs_tb.sv
--top cbr_apb_regs_tb
+patrol
