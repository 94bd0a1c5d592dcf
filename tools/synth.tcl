# =============================================================================
# synth.tcl : gatesyn script for the full-size subsystem
# =============================================================================
#
# Run as: gatesyn tools/synth.tcl -top T -f LIST -sdc SDC -libs {..}
#                 -clocks {..} -dont_use {..} -out DIR [-threads N]
#                 [-macro_libs {..}] [-defines {..}]

# -----------------------------------------------------------------------------
# Arguments
# -----------------------------------------------------------------------------
array set opt {-threads 1 -dont_use {} -macro_libs {} -defines {}}
if {[llength $argv] % 2 != 0} {
  error "synth.tcl: arguments come in option and value pairs"
}
array set opt $argv
foreach key {-top -f -sdc -libs -clocks -out} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    error "synth.tcl: $key is missing"
  }
}
set out $opt(-out)

# -----------------------------------------------------------------------------
# File list
# -----------------------------------------------------------------------------
# The list holds plain source paths only. Any option in it is refused, so that
# nothing in the list is read differently by the simulator and synthesis.
set sources {}
set list_file [open $opt(-f)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  if {[string match "-*" $line] || [string match "+*" $line]} {
    error "synth.tcl: option '$line' in $opt(-f) is not supported"
  }
  if {![file exists $line]} {
    error "synth.tcl: source $line of $opt(-f) does not exist"
  }
  lappend sources $line
}
close $list_file

# -----------------------------------------------------------------------------
# Libraries and design
# -----------------------------------------------------------------------------
# Macro libraries come last because the first library sets the time unit.
foreach lib [concat $opt(-libs) $opt(-macro_libs)] {
  read_liberty $lib
}
if {[llength $opt(-dont_use)] > 0} {
  set_dont_use $opt(-dont_use)
}

foreach define $opt(-defines) {
  read_rtl -define $define
}
read_rtl -top $opt(-top) $sources
set_reset_inputs {rst_n trst_n}
set_design_rules -same_polarity
set_thread_count $opt(-threads)
read_sdc $opt(-sdc)

# -----------------------------------------------------------------------------
# Synthesis
# -----------------------------------------------------------------------------
# The stages guide the equivalence checker and leave the netlist as it is.
file delete -force $out/stages
synthesize -stages $out/stages

write_netlist $out/$opt(-top).v
write_reference -findings $out/ref.findings $out/ref.v

# -----------------------------------------------------------------------------
# Reports
# -----------------------------------------------------------------------------
set all_ends 1000000

report_results > $out/results.rpt
report_estimate -path_count 4 > $out/estimate.rpt
report_cell_usage > $out/cells.rpt
report_check_types > $out/design_rules.rpt

foreach name $opt(-clocks) {
  report_checks -to [get_clocks $name] -path_count $all_ends -format end > $out/ends_$name.rpt
}
report_checks -path_count $all_ends -format end > $out/ends_all.rpt
report_checks -path_count 10 > $out/paths.rpt
