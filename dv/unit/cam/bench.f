rtl/pkg/cbr_pkg.sv
rtl/pkg/cbr_ecc_pkg.sv
rtl/if/cbr_cam_if.sv
rtl/if/cbr_cam_upd_if.sv
rtl/host/cbr_remap_cam.sv
rtl/chk/cbr_remap_cam_chk.sv
dv/unit/cam/tb_remap_cam.sv
--top tb_remap_cam
+SEED=1
