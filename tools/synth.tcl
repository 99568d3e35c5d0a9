# ============================================================================
# synth.tcl : gatesyn script with the path and area reports
# ============================================================================
#
# gatesyn tools/synth.tcl key=value ...
#   top, netlist, reports, threads, sdc, filelist: one value each
#   libs, dont_use, defines, parameters: lists, separated by spaces
#   paths: endpoints in the full path report (default 20)
#   units: instance name prefixes for the reports by unit

array set opt {paths 20 defines {} parameters {} dont_use {} threads 1 units {}}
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

# Worst endpoints inside each unit, as the whole-design list is taken by
# the few nets that repair will buffer
set unit_file $dir/units.txt
set units_out [open $unit_file w]
close $units_out
foreach unit $opt(units) {
  set ends [get_cells -quiet $unit*]
  if {[llength $ends] == 0} {
    continue
  }
  report_checks -to $ends -path_count 20 -format end >> $unit_file
  report_checks -to $ends -path_count 3 >> $unit_file
}
