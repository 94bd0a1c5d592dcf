# =============================================================================
# cbr_top.sdc : clocks and port delays of the subsystem
# =============================================================================

# clocks, in picoseconds
set clk_period 2353
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# Margin for clock skew and jitter before the clock tree exists
set_clock_uncertainty -setup 100 [get_clocks clk]
set_clock_uncertainty -hold 20 [get_clocks clk]

# The two domains meet only in the register bridge, at synchronizer inputs and
# at buses held stable for two edges of the receiving clock. Each crossing is
# bounded by one clk period instead of a clock relation, and hold is not
# checked across.
set_max_delay $clk_period -from [get_clocks clk] -to [get_clocks tck]
set_max_delay $clk_period -from [get_clocks tck] -to [get_clocks clk]
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

# system ports, budget of the surrounding fabric
set sys_inputs [list hsel haddr* htrans* hsize* hburst* hprot* hwrite hwdata* \
                  hmastlock hnonsec hexcl hmaster* hready \
                  psel penable paddr* pwrite pwdata* pstrb* pprot* \
                  fm_rdata* fm_settle_done* fm_hv_ready* rst_n]
set sys_outputs [list hreadyout hresp hrdata* hexokay pready prdata* pslverr \
                   fm_rd_strobe* fm_addr* fm_ref_code* fm_hv_req* fm_hv_mode* \
                   fm_prog_en* fm_prog_mask* fm_erase_en* irq bank_ready*]

set_input_delay  -clock clk -max [expr {0.40 * $clk_period}] [get_ports $sys_inputs]
set_input_delay  -clock clk -min 50                          [get_ports $sys_inputs]
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] [get_ports $sys_outputs]
set_output_delay -clock clk -min 0                           [get_ports $sys_outputs]

# JTAG ports
set_input_delay  -clock tck -max [expr {0.30 * $tck_period}] [get_ports {tms tdi}]
set_input_delay  -clock tck -min 100                         [get_ports {tms tdi}]
set_output_delay -clock tck -max [expr {0.30 * $tck_period}] [get_ports {tdo tdo_en}]
set_output_delay -clock tck -min 0                           [get_ports {tdo tdo_en}]

# trst_n is asynchronous and enters through its own reset synchronizer.
set_false_path -from [get_ports trst_n]

set_load 2.0 [all_outputs]
