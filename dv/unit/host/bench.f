rtl/pkg/cbr_pkg.sv
rtl/if/cbr_cam_if.sv
rtl/if/cbr_host_if.sv
rtl/if/cbr_hostlog_if.sv
rtl/host/cbr_line_buffer.sv
rtl/host/cbr_ahb_port.sv
rtl/chk/cbr_line_buffer_chk.sv
rtl/chk/cbr_ahb_port_chk.sv
dv/unit/host/tb_host_pkg.sv
dv/unit/host/tb_host_cam.sv
dv/unit/host/tb_host_bank.sv
dv/unit/host/tb_host.sv
