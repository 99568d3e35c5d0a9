# ============================================================================
# signoff.tcl : Corner slacks, size and open nets of the routed unit
# ============================================================================

set report [open $::env(REPORTS_DIR)/6_signoff.rpt w]
set block  [ord::get_db_block]
set dbu    [$block getDbUnitsPerMicron]

# Slack per corner
puts $report "\[slack\]"
foreach corner $::env(LAYOUT_CORNERS) {
  puts $report [format "%-4s setup %10.2f hold %10.2f" $corner \
    [worst_slack -max -corner $corner] [worst_slack -min -corner $corner]]
}

# Source latency of the port clock in the mode of each corner
puts $report "\[port_clock\]"
foreach corner $::env(LAYOUT_CORNERS) {
  set constraints $::env(RESULTS_DIR)/6_final_$corner.sdc
  write_sdc -mode $corner $constraints
  set latency [dict create early - late -]
  set file [open $constraints r]
  foreach line [split [read $file] "\n"] {
    if { ![regexp {^set_clock_latency -source (-early |-late )?([0-9.]+) \[get_clocks \{clk_io\}\]} \
        $line -> side value] } {
      continue
    }
    foreach edge {early late} {
      if { $side eq "" || [string trim $side] eq "-$edge" } {
        dict set latency $edge $value
      }
    }
  }
  close $file
  puts $report [format "%-4s early %10s late %10s" $corner \
    [dict get $latency early] [dict get $latency late]]
}

# Cells and area
set cells 0
set area  0.0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { [$master isFiller] || [string match "*TAPCELL*" [$master getName]] } {
    continue
  }
  incr cells
  set area [expr { $area + double([$master getWidth]) * [$master getHeight] / ($dbu * $dbu) }]
}
set core      [$block getCoreArea]
set core_area [expr { double([$core dx]) * [$core dy] / ($dbu * $dbu) }]

puts $report "\[size\]"
puts $report [format "cells %d" $cells]
puts $report [format "area %.1f" $area]
puts $report [format "core %.1f" $core_area]
puts $report [format "utilization %.1f" [expr { 100.0 * $area / $core_area }]]

# Nets without wires
set unrouted 0
foreach net [$block getNets] {
  if { [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set pins [expr { [llength [$net getITerms]] + [llength [$net getBTerms]] }]
  if { $pins > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}

puts $report "\[routing\]"
puts $report [format "unrouted %d" $unrouted]
puts $report [format "wiring_faults %d" [check_wiring]]

close $report
