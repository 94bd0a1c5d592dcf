# =============================================================================
# pnr_check.tcl : routing, DRC and corner timing of the final layout
# =============================================================================

# Run through the flow's run target, which sets the result folders and the
# libraries of both corners.

set results $::env(RESULTS_DIR)
set logs    $::env(LOG_DIR)
set reports $::env(REPORTS_DIR)
set clocks  {clk tck}
set corners {WC BC}
set macro_counts {fakeram_256x128 2 fakeregfile_128x64 2}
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
# RAM macros
# -----------------------------------------------------------------------------
# The halo is a placement blockage of the flow and is not kept on the
# instance, so it is checked as a clear ring around each macro.
set block [ord::get_db_block]
set dbu   [[ord::get_db_tech] getDbUnitsPerMicron]
set halo_x [expr {round([lindex $::env(MACRO_PLACE_HALO) 0] * $dbu)}]
set halo_y [expr {round([lindex $::env(MACRO_PLACE_HALO) 1] * $dbu)}]

set macros {}
foreach {macro_master macro_count} $macro_counts {
  set found 0
  foreach inst [$block getInsts] {
    if {[[$inst getMaster] getName] eq $macro_master} {
      lappend macros $inst
      incr found
    }
  }
  puts [format "%-44s %s" "$macro_master macros" $found]
  if {$found != $macro_count} {
    fault "$found $macro_master macros, expected $macro_count"
  }
}

foreach macro $macros {
  set status [$macro getPlacementStatus]
  if {$status ni {PLACED FIRM LOCKED COVER}} {
    fault "macro [$macro getName] is $status"
  }
  set box [$macro getBBox]
  set x0 [expr {[$box xMin] - $halo_x}]
  set y0 [expr {[$box yMin] - $halo_y}]
  set x1 [expr {[$box xMax] + $halo_x}]
  set y1 [expr {[$box yMax] + $halo_y}]
  set inside 0
  foreach inst [$block getInsts] {
    if {$inst eq $macro || [[$inst getMaster] isBlock]} continue
    set cell [$inst getBBox]
    if {[$cell xMax] > $x0 && [$cell xMin] < $x1 && [$cell yMax] > $y0 && [$cell yMin] < $y1} {
      incr inside
    }
  }
  puts [format "%-44s %s at (%.2f %.2f), %s cells in halo" "macro [$macro getName]" $status \
          [expr {double([$box xMin]) / $dbu}] [expr {double([$box yMin]) / $dbu}] $inside]
  if {$inside != 0} {
    fault "$inside cells inside the halo of [$macro getName]"
  }
}

# -----------------------------------------------------------------------------
# Port delays
# -----------------------------------------------------------------------------
# Every port but the clocks needs a minimum and a maximum delay in the
# constraints that the flow wrote out.
set sdc_text [read_text $results/6_final.sdc]
array set port_delay {}
foreach {line kind bound name} [regexp -all -inline -line \
    {^set_(input|output)_delay .*-(min|max) .*\[get_ports \{([^\}]+)\}\]$} $sdc_text] {
  set port_delay($name,$bound) 1
}
set ports 0
set missing 0
foreach term [$block getBTerms] {
  if {[$term getSigType] in {POWER GROUND}} continue
  set name [$term getName]
  if {$name in $clocks} continue
  incr ports
  foreach bound {min max} {
    if {![info exists port_delay($name,$bound)]} {
      incr missing
      if {$missing <= 10} {
        fault "port $name has no $bound delay"
      }
    }
  }
}
puts [format "%-44s %s of %s ports" "missing port delays" $missing $ports]
if {$missing > 10} {
  fault "[expr {$missing - 10}] further port delays are missing"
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

puts [format "%-44s %9s %9s" "worst slack (ps)" setup hold]
foreach corner $corners {
  foreach clock $clocks {
    set slack(max) ""
    set slack(min) ""
    foreach delay {max min} {
      set paths [find_timing_paths -path_delay $delay -corner $corner \
                   -to [get_clocks $clock] -group_path_count 1 -sort_by_slack]
      if {[llength $paths] == 0} continue
      set slack($delay) [get_property [lindex $paths 0] slack]
    }
    foreach delay {max min} {
      if {$slack($delay) eq ""} {
        set shown($delay) "no path"
      } else {
        set shown($delay) [format %.2f $slack($delay)]
      }
    }
    puts [format "%-44s %9s %9s" "  $clock at $corner" $shown(max) $shown(min)]
    if {$slack(max) ne "" && $slack(max) < 0} {
      fault "setup slack $slack(max) on $clock at $corner"
    }
    if {$slack(min) ne "" && $slack(min) < 0} {
      fault "hold slack $slack(min) on $clock at $corner"
    }
  }
  set setup [worst_slack -max -corner $corner]
  set hold  [worst_slack -min -corner $corner]
  puts [format "%-44s %9.2f %9.2f" "  all at $corner" $setup $hold]
  if {$setup < 0} {
    fault "setup slack $setup at $corner"
  }
  if {$hold < 0} {
    fault "hold slack $hold at $corner"
  }
}

# -----------------------------------------------------------------------------
# Size
# -----------------------------------------------------------------------------
set cells 0
set cell_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master getType] in {CORE_SPACER CORE_WELLTAP}} continue
  if {[string match "FILLER*" [$master getName]] || [string match "DECAP*" [$master getName]]} {
    continue
  }
  incr cells
  set cell_area [expr {$cell_area + double([$master getWidth]) * [$master getHeight]}]
}
set die [$block getDieArea]
puts [format "%-44s %s" "cells without fill, decap and taps" $cells]
puts [format "%-44s %.1f" "their area (um2)" [expr {$cell_area / $dbu / $dbu}]]
puts [format "%-44s %.1f x %.1f" "die (um)" [expr {double([$die dx]) / $dbu}] \
        [expr {double([$die dy]) / $dbu}]]

# -----------------------------------------------------------------------------
# Verdict
# -----------------------------------------------------------------------------
if {[llength $faults] != 0} {
  puts "pnr check: FAIL ([llength $faults] faults)"
  exit 1
}
puts "pnr check: PASS"
