formal/sva/cbr_bank_props.sv
formal/sva/cbr_jtag_bridge_props.sv
formal/sva/cbr_line_buffer_props.sv
formal/sva/cbr_pe_engine_props.sv
formal/sva/cbr_record_store_props.sv
formal/sva/cbr_remap_cam_props.sv
formal/sva/cbr_sense_ref_props.sv
rtl/chk/cbr_ahb_port_chk.sv
rtl/chk/cbr_apb_regs_chk.sv
rtl/chk/cbr_reg_trim_chk.sv
rtl/chk/cbr_bank_arb_chk.sv
rtl/chk/cbr_failbit_stats_chk.sv
rtl/chk/cbr_line_buffer_chk.sv
rtl/chk/cbr_macro_seq_chk.sv
rtl/chk/cbr_margin_bist_chk.sv
rtl/chk/cbr_patrol_chk.sv
rtl/chk/cbr_reg_scan_chk.sv
rtl/chk/cbr_pe_engine_chk.sv
rtl/chk/cbr_record_store_chk.sv
rtl/chk/cbr_remap_cam_chk.sv
rtl/chk/cbr_repair_shadow.sv
rtl/chk/cbr_repair_chk.sv
rtl/chk/cbr_repair_record_chk.sv
rtl/chk/cbr_secded_dec_chk.sv
rtl/chk/cbr_bch_dec_chk.sv
rtl/chk/cbr_sense_ref_chk.sv
rtl/chk/cbr_tap_chk.sv
rtl/chk/cbr_jtag_bridge_chk.sv
rtl/chk/cbr_temp_trim_chk.sv
rtl/chk/cbr_disturb_chk.sv
