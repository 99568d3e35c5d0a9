# ============================================================================
# synth.tcl : gatesyn script with path and unit reports
# ============================================================================

# Arguments are key=value words, lists separated by spaces
array set opt {paths 20 defines {} parameters {} dont_use {} threads 1 units {} keep {}}
foreach word $argv {
  set split [string first = $word]
  if {$split < 1} {
    error "synth.tcl: expected key=value, got '$word'"
  }
  set opt([string range $word 0 [expr {$split - 1}]]) [string range $word [expr {$split + 1}] end]
}
foreach key {top netlist reports sdc filelist libs} {
  if {![info exists opt($key)] || $opt($key) eq ""} {
    error "synth.tcl: $key= is missing"
  }
}
file mkdir $opt(reports)

# ----------------------------------------------------------------------------
# Sources from the file list
# ----------------------------------------------------------------------------

set sources {}
set list_file [open $opt(filelist) r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "#*" $line] || [string match "//*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

# ----------------------------------------------------------------------------
# Libraries, design and constraints
# ----------------------------------------------------------------------------

set_thread_count $opt(threads)
foreach lib $opt(libs) {
  read_liberty $lib
}
foreach pattern $opt(dont_use) {
  set_dont_use -quiet $pattern
}
set_design_rules -same_polarity

set rtl_options [list -top $opt(top)]
foreach define $opt(defines) {
  lappend rtl_options -define $define
}
foreach parameter $opt(parameters) {
  lappend rtl_options -parameter $parameter
}
read_rtl {*}$rtl_options {*}$sources

# Kept modules are built once, with the ports of the text
if {[llength $opt(keep)] > 0} {
  set_keep_hierarchy -ports {*}$opt(keep)
}
read_sdc $opt(sdc)

synthesize
write_netlist $opt(netlist)

# ----------------------------------------------------------------------------
# Reports
# ----------------------------------------------------------------------------

set dir $opt(reports)
report_results > $dir/results.txt
report_estimate -path_count 4 > $dir/estimate.txt
report_checks -path_count $opt(paths) > $dir/paths.txt
report_checks -path_count 500 -format end > $dir/ends.txt
report_check_types > $dir/check_types.txt
report_cell_usage > $dir/cells.txt

# Cells, registers and area of each unit, summed over its instances. Cells
# of kept modules are named with a slash after their instance.
set register_total [dict create]
foreach unit $opt(units) {
  dict set register_total $unit 0
}
foreach register [all_registers -cells] {
  set name [get_full_name $register]
  foreach unit $opt(units) {
    if {[string match $unit* $name]} {
      dict incr register_total $unit
      break
    }
  }
}
# Totals of the whole, from the last block of the cell report
set usage_file [open $dir/cells.txt r]
set usage [read $usage_file]
close $usage_file
set cells_left 0
set area_left  0.0
set hierarchy  [string first "=== design hierarchy ===" $usage]
if {$hierarchy < 0} {
  set hierarchy [string last "===" $usage]
}
regexp {\n\s*([0-9]+)\s+([0-9.]+)\s+cells} [string range $usage $hierarchy end] -> cells_left area_left

set area_out [open $dir/areas.txt w]
puts $area_out [format "%-12s %10s %10s %14s" Unit Cells Registers "Area (um2)"]
puts $area_out [format "%-12s %10d %10d %14.1f" total $cells_left \
  [llength [all_registers -cells]] $area_left]
foreach unit $opt(units) {
  set cells [get_cells -quiet $unit*]
  set area 0.0
  foreach cell $cells {
    set area [expr {$area + [get_property $cell area]}]
  }
  puts $area_out [format "%-12s %10d %10d %14.1f" $unit [llength $cells] \
    [dict get $register_total $unit] $area]
  set cells_left [expr {$cells_left - [llength $cells]}]
  set area_left  [expr {$area_left - $area}]
  unset cells
}
puts $area_out [format "%-12s %10d %10s %14.1f" rest $cells_left - $area_left]
close $area_out

# Worst endpoints inside each unit, as the whole-design list is taken by
# the few nets that repair will buffer. The ends go by pattern, because a
# list of the cells of sixteen kept engines outgrows the memory of a run.
set unit_file $dir/units.txt
set units_out [open $unit_file w]
close $units_out
foreach unit $opt(units) {
  if {[dict get $register_total $unit] == 0} {
    continue
  }
  report_checks -to $unit* -path_count 20 -format end >> $unit_file
  report_checks -to $unit* -path_count 3 >> $unit_file
}
