rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_trim_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/pkg/cbr_bch_pkg.sv
rtl/if/cbr_macro_if.sv
rtl/if/cbr_bank_if.sv
rtl/if/cbr_host_if.sv
rtl/if/cbr_cam_if.sv
rtl/if/cbr_cam_upd_if.sv
rtl/if/cbr_pe_if.sv
rtl/if/cbr_hostlog_if.sv
rtl/if/cbr_rec_if.sv
rtl/if/cbr_bist_if.sv
rtl/if/cbr_repair_if.sv
rtl/if/cbr_regbus_if.sv
rtl/if/cbr_patrol_if.sv
rtl/if/cbr_tdr_if.sv
rtl/if/cbr_trim_if.sv
rtl/if/cbr_trim_reg_if.sv
rtl/if/cbr_disturb_if.sv
rtl/ecc/cbr_secded_enc.sv
rtl/ecc/cbr_secded_dec.sv
rtl/ecc/cbr_bch_enc.sv
rtl/ecc/cbr_bch_dec.sv
rtl/ecc/cbr_crc32.sv
rtl/lib/cbr_ram_sp.sv
rtl/lib/cbr_ram_1r1w.sv
rtl/lib/cbr_sync.sv
rtl/lib/cbr_reset_sync.sv
rtl/host/cbr_remap_cam.sv
rtl/host/cbr_line_buffer.sv
rtl/host/cbr_ahb_port.sv
rtl/bank/cbr_macro_seq.sv
rtl/bank/cbr_sense_ref.sv
rtl/bank/cbr_bank_arb.sv
rtl/bank/cbr_pe_engine.sv
rtl/bank/cbr_bank.sv
rtl/disturb/cbr_disturb.sv
rtl/rec/cbr_rec_log_scan.sv
rtl/rec/cbr_rec_trim_scan.sv
rtl/rec/cbr_rec_writer.sv
rtl/rec/cbr_record_store.sv
rtl/bist/cbr_failbit_stats.sv
rtl/bist/cbr_bist_search.sv
rtl/bist/cbr_margin_bist.sv
rtl/repair/cbr_repair_copy.sv
rtl/repair/cbr_repair_readback.sv
rtl/repair/cbr_repair_events.sv
rtl/repair/cbr_repair_plan.sv
rtl/repair/cbr_repair_ports.sv
rtl/repair/cbr_repair.sv
rtl/regs/cbr_reg_pe.sv
rtl/regs/cbr_reg_raw.sv
rtl/regs/cbr_reg_rec.sv
rtl/regs/cbr_reg_cmd.sv
rtl/regs/cbr_reg_scan.sv
rtl/regs/cbr_reg_repair.sv
rtl/regs/cbr_reg_trim.sv
rtl/regs/cbr_reg_disturb.sv
rtl/patrol/cbr_patrol.sv
rtl/trim/cbr_trim_bank.sv
rtl/trim/cbr_temp_trim.sv
rtl/jtag/cbr_tap.sv
rtl/jtag/cbr_jtag_bridge_tck.sv
rtl/jtag/cbr_jtag_bridge_sys.sv
rtl/jtag/cbr_jtag_bridge.sv
rtl/regs/cbr_reg_port.sv
rtl/regs/cbr_reg_cfg.sv
rtl/regs/cbr_reg_irq.sv
rtl/regs/cbr_apb_regs.sv
rtl/top/cbr_top.sv
