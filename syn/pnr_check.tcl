# =============================================================================
# pnr_check.tcl : routing, DRC and corner timing of the final layout
# =============================================================================

# Run through the flow's run target, which sets the result folders and the
# libraries of both corners.

set results $::env(RESULTS_DIR)
set logs    $::env(LOG_DIR)
set reports $::env(REPORTS_DIR)
set clocks  {clk tck}
set faults  {}

proc fault {text} {
  global faults
  lappend faults $text
  puts "FAIL  $text"
}

proc read_text {path} {
  if {![file exists $path]} {
    fault "missing file $path"
    return ""
  }
  set handle [open $path]
  set text [read $handle]
  close $handle
  return $text
}

proc metric {path name} {
  set text [read_text $path]
  if {![regexp "\"$name\": *(\[-0-9.e+\]+)" $text -> value]} {
    fault "metric $name not found in [file tail $path]"
    return ""
  }
  return $value
}

# -----------------------------------------------------------------------------
# Router results
# -----------------------------------------------------------------------------
set route_json $logs/5_2_route.json
foreach name {detailedroute__route__drc_errors
              detailedroute__antenna__violating__nets} {
  set value [metric $route_json $name]
  if {$value eq ""} continue
  puts [format "%-44s %s" $name $value]
  if {$value != 0} {
    fault "$name is $value"
  }
}

# The router's own report lists each remaining violation.
set drc_text [read_text $reports/5_route_drc.rpt]
set drc_lines [regexp -all -line {violation type} $drc_text]
puts [format "%-44s %s" "violations in 5_route_drc.rpt" $drc_lines]
if {$drc_lines != 0} {
  fault "5_route_drc.rpt lists $drc_lines violations"
}

# -----------------------------------------------------------------------------
# Final database
# -----------------------------------------------------------------------------
define_corners WC BC
foreach lib $::env(WC_LIB_FILES) {
  read_liberty -corner WC $lib
}
foreach lib $::env(BC_LIB_FILES) {
  read_liberty -corner BC $lib
}
read_db $results/6_final.odb
read_sdc $results/6_final.sdc
read_spef $results/6_final.spef

# every signal net with two pins or more carries wires
set signal_nets 0
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} continue
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} continue
  incr signal_nets
  set wire [$net getWire]
  if {$wire eq "" || $wire eq "NULL"} {
    incr unrouted
  }
}
puts [format "%-44s %s of %s" "unrouted signal nets" $unrouted $signal_nets]
if {$unrouted != 0} {
  fault "$unrouted signal nets have no wires"
}

# -----------------------------------------------------------------------------
# Timing at both corners
# -----------------------------------------------------------------------------
foreach clock $clocks {
  set file $reports/check_ends_$clock.rpt
  report_checks -to [get_clocks $clock] -path_delay min_max -format end > $file
  if {[regexp {No paths found} [read_text $file]]} {
    fault "clock $clock has no timed path"
  }
}

foreach corner {WC BC} {
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts [format "%-44s setup %9.2f  hold %9.2f" "worst slack (ps) at $corner" $setup $hold]
  if {$setup < 0} {
    fault "setup slack $setup at $corner"
  }
  if {$hold < 0} {
    fault "hold slack $hold at $corner"
  }
}

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {[llength $faults] != 0} {
  puts "pnr check: FAIL ([llength $faults] faults)"
  exit 1
}
puts "pnr check: PASS"
