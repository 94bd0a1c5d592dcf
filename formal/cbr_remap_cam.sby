# =============================================================================
# cbr_remap_cam.sby : remap CAM uniqueness, swap and lookup proofs
# =============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang --top cbr_remap_cam_fv cbr_pkg.sv cbr_cam_if.sv cbr_cam_upd_if.sv cbr_remap_cam.sv cbr_remap_cam_fv.sv
prep -top cbr_remap_cam_fv

[files]
../rtl/pkg/cbr_pkg.sv
../rtl/if/cbr_cam_if.sv
../rtl/if/cbr_cam_upd_if.sv
../rtl/host/cbr_remap_cam.sv
cbr_remap_cam_fv.sv
