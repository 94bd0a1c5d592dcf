# =============================================================================
# cbr_top.sdc : clocks and port delays of the subsystem
# =============================================================================

# -----------------------------------------------------------------------------
# Clocks
# -----------------------------------------------------------------------------
# times in picoseconds
set clk_period 2353
set tck_period 20000

create_clock -name clk -period $clk_period [get_ports clk]
create_clock -name tck -period $tck_period [get_ports tck]

# skew and jitter before the clock trees exist
set_clock_uncertainty -setup 100 [get_clocks {clk tck}]
set_clock_uncertainty -hold  20  [get_clocks {clk tck}]

# -----------------------------------------------------------------------------
# Register bridge crossing
# -----------------------------------------------------------------------------
# clk and tck are asynchronous. The bridge moves its request and reply words
# as bundled data beside a toggle that passes two synchronizer stages, so each
# word must settle within one system clock period to be stable when the
# toggle is seen. The maximum delay ignores clock latency because the two
# trees are unrelated, which makes it a datapath-only bound.
set_max_delay -ignore_clock_latency -from [get_clocks clk] -to [get_clocks tck] $clk_period
set_max_delay -ignore_clock_latency -from [get_clocks tck] -to [get_clocks clk] $clk_period

# Hold is not checked across the domains. A synchronizer input may change at
# any time, and a word is sampled only after the synchronized toggle moved.
set_false_path -hold -from [get_clocks clk] -to [get_clocks tck]
set_false_path -hold -from [get_clocks tck] -to [get_clocks clk]

# -----------------------------------------------------------------------------
# System ports
# -----------------------------------------------------------------------------
# Input and output budgets of the surrounding fabric, on the rising edge of
# clk. rst_n is released synchronously to clk, as HRESETn is, and drives
# synchronous resets directly, so it is timed like any other input.
set sys_inputs [list rst_n \
                  hsel haddr* htrans* hsize* hburst* hprot* hwrite hwdata* \
                  hmastlock hnonsec hexcl hmaster* hready \
                  psel penable paddr* pwrite pwdata* pstrb* pprot* \
                  fm_rdata* fm_settle_done* fm_hv_ready* \
                  temp_code* temp_valid]
set sys_outputs [list hreadyout hresp hrdata* hexokay \
                   pready prdata* pslverr \
                   fm_rd_strobe* fm_addr* fm_ref_code* fm_hv_req* fm_hv_mode* \
                   fm_prog_en* fm_prog_mask* fm_erase_en* irq bank_ready*]

set_input_delay  -clock clk -max [expr {0.40 * $clk_period}] [get_ports $sys_inputs]
set_input_delay  -clock clk -min 50                          [get_ports $sys_inputs]
set_output_delay -clock clk -max [expr {0.40 * $clk_period}] [get_ports $sys_outputs]
set_output_delay -clock clk -min 0                           [get_ports $sys_outputs]

# -----------------------------------------------------------------------------
# JTAG ports
# -----------------------------------------------------------------------------
# tms and tdi come from a device that launches on the falling edge of tck and
# are sampled on the rising edge. tdo and tdo_en leave falling-edge flops and
# are sampled by the next device on the rising edge. Each of these paths
# therefore has half a tck period, less its budget.
set_input_delay  -clock tck -clock_fall -max 3000 [get_ports {tms tdi}]
set_input_delay  -clock tck -clock_fall -min 500  [get_ports {tms tdi}]
set_output_delay -clock tck -max 3000             [get_ports {tdo tdo_en}]
set_output_delay -clock tck -min 0                [get_ports {tdo tdo_en}]

# trst_n is asserted at any time and released through the reset synchronizer
# of the TCK domain, whose stages absorb its timing. Its delays are given for
# completeness and its paths are not timed.
set_input_delay -clock tck -max 3000 [get_ports trst_n]
set_input_delay -clock tck -min 500  [get_ports trst_n]
set_false_path -from [get_ports trst_n]

# -----------------------------------------------------------------------------
# Loads
# -----------------------------------------------------------------------------
set_load 2.0 [all_outputs]
