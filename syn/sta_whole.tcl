# ============================================================================
# sta_whole.tcl : Whole-netlist timing across the kept block borders
# ============================================================================

# Settings
proc setting {name {default ""}} {
  if {[info exists ::env($name)] && $::env($name) ne ""} {
    return $::env($name)
  }
  if {$default eq ""} {
    error "sta_whole.tcl: $name is not set"
  }
  return $default
}

set step       [setting STA_STEP]
set libraries  [setting STA_LIBS]
set netlists   [setting STA_NETLISTS]
set sdc_file   [setting STA_SDC]
set rc_file    [setting STA_WIRE_RC_FILE]
set reports    [setting STA_REPORTS]
set top        [setting STA_TOP sit_top]
set blocks     [setting STA_BLOCKS sit_tse]
set block      [setting STA_BLOCK [lindex $blocks 0]]

# Kept blocks timed through a model; the others are linked from the
# netlists, whole or as their border logic
set models     [setting STA_MODELS $blocks]
set path_count [setting STA_PATHS 20]
set threads    [setting STA_THREADS 2]

# Roots of the reset tree, a port of the block and cells of the top
set reset_port  [setting STA_RESET_PORT rst_n]
set reset_cells [setting STA_RESET_CELLS u_rst_sync.*]

# Wire capacitance per sink of a net in fF, 0 for pin loads alone
set wire_per_sink [setting STA_WIRE_PER_SINK 0]

if {$step ni {block top}} {
  error "sta_whole.tcl: STA_STEP must be block or top, not $step"
}
# Each kept block writes its own model and tables, read by the top step
set inputs [concat $libraries $netlists [list $sdc_file $rc_file]]
if {$step eq "top"} {
  foreach kept $models {
    lappend inputs $reports/$kept.lib $reports/${kept}_inner.txt
  }
}
foreach file $inputs {
  if {![file readable $file]} {
    error "sta_whole.tcl: cannot read $file"
  }
}
file mkdir $reports

# ----------------------------------------------------------------------------
# Wire model
# ----------------------------------------------------------------------------

# Signal wire values of the layout platform, taken from its RC script
set rc_channel [open $rc_file r]
set rc_text    [read $rc_channel]
close $rc_channel
if {![regexp {set_wire_rc\s+-signal\s+-resistance\s+(\S+)\s+-capacitance\s+(\S+)} \
        $rc_text -> wire_resistance wire_capacitance]} {
  error "sta_whole.tcl: no signal wire values in $rc_file"
}

# The ASAP7 libraries hold no wire load, so one is written here. A net of n
# sinks gets n times the capacitance per sink, and the resistance of the
# wire length that this capacitance stands for, in the units of the cell
# libraries (kohm, fF).
set sink_length  [expr {$wire_per_sink / $wire_capacitance}]
if {$step eq "block"} {
  set wire_library $reports/wire_estimate_$block.lib
} else {
  set wire_library $reports/wire_estimate_top.lib
}
set wire_out [open $wire_library w]
puts $wire_out "library (sit_wire_estimate) {"
puts $wire_out "  delay_model : table_lookup;"
puts $wire_out "  time_unit : \"1ps\";"
puts $wire_out "  voltage_unit : \"1V\";"
puts $wire_out "  current_unit : \"1mA\";"
puts $wire_out "  pulling_resistance_unit : \"1kohm\";"
puts $wire_out "  capacitive_load_unit (1, ff);"
puts $wire_out "  wire_load (\"sit_fanout\") {"
puts $wire_out "    capacitance : $wire_capacitance;"
puts $wire_out "    resistance : $wire_resistance;"
puts $wire_out "    slope : $sink_length;"
foreach fanout {1 2 4 8 16 32 64 128 256} {
  puts $wire_out "    fanout_length ($fanout, [expr {$fanout * $sink_length}]);"
}
puts $wire_out "  }"
puts $wire_out "}"
close $wire_out

# ----------------------------------------------------------------------------
# Libraries, netlist and constraints
# ----------------------------------------------------------------------------

# The timing model of each kept block is read ahead of the netlist, so that
# it stands in for the netlist module of the same name. The whole netlist
# linked flat took more than 18 GB.
sta::set_thread_count $threads

foreach library $libraries {
  read_liberty $library
}
read_liberty $wire_library
if {$step eq "top"} {
  foreach kept $models {
    read_liberty $reports/$kept.lib
  }
}

foreach netlist $netlists {
  read_verilog $netlist
}
if {$step eq "block"} {
  link_design -no_black_boxes $block
} else {
  link_design -no_black_boxes $top
}
read_sdc $sdc_file

set_wire_load_mode top
set_wire_load_model -name sit_fanout -library sit_wire_estimate

# The reset net is left unbuffered until layout (36,749 fF on one inverter
# of the top), and set_ideal_network does not change delays in OpenSTA.
# The paths from the reset are therefore taken out, and neither timed nor
# reported here.
if {$step eq "block"} {
  set reset_roots [get_ports -quiet $reset_port]
} else {
  set reset_roots [get_cells -quiet $reset_cells]
}
if {[llength $reset_roots] == 0} {
  error "sta_whole.tcl: no reset root in $step"
}
set_disable_timing $reset_roots

# ----------------------------------------------------------------------------
# Path tables
# ----------------------------------------------------------------------------

set fields {input_pins fanout cap slew}

# Block instance that holds a pin, or top
set block_names {}
proc owner {pin} {
  set name [get_full_name $pin]
  foreach block_name $::block_names {
    if {[string first "$block_name/" $name] == 0} {
      return $block_name
    }
  }
  return $::step
}

# One row a path: slack, cells, start and end with their owners
proc path_rows {path_ends} {
  set rows {}
  foreach path_end $path_ends {
    set start [get_property $path_end startpoint]
    set end   [get_property $path_end endpoint]
    set cells {}
    foreach point [get_property $path_end points] {
      set pin [get_property $point pin]
      if {[get_property $pin is_port]} {
        continue
      }
      set cell [get_full_name [get_cells -of_objects $pin]]
      if {[lsearch -exact $cells $cell] < 0} {
        lappend cells $cell
      }
    }
    lappend rows [list [get_property $path_end slack] [llength $cells] \
      [owner $start] [owner $end] [get_full_name $start] [get_full_name $end]]
  }
  return $rows
}

proc write_rows {file title rows} {
  set out [open $file w]
  puts $out $title
  puts $out [format "%-4s %10s %6s  %-20s %-20s %s" No. "Slack (ps)" Cells From To "Start / end"]
  set number 0
  foreach row [lsort -real -index 0 $rows] {
    incr number
    lassign $row slack cells from to start end
    puts $out [format "%-4d %10.1f %6d  %-20s %-20s %s" $number $slack $cells $from $to $start]
    puts $out [format "%-4s %10s %6s  %-20s %-20s %s" "" "" "" "" "" $end]
  }
  close $out
}

proc read_rows {file} {
  set rows {}
  set in [open $file r]
  foreach line [split [read $in] "\n"] {
    if {[regexp {^\d+\s+(-?[0-9.]+)\s+(\d+)\s+(\S+)\s+(\S+)\s+(\S+)$} $line -> slack cells from to start]} {
      set pending [list $slack $cells $from $to $start]
    } elseif {[info exists pending] && [regexp {^\s+(\S+)$} $line -> end]} {
      lappend rows [concat $pending [list $end]]
      unset pending
    }
  }
  close $in
  return $rows
}

# Rows of the latest paths. Each search frees the path ends of the one
# before, so they are read into rows at once.
proc worst_paths {args} {
  path_rows [find_timing_paths -path_delay max -group_path_count $::path_count \
    -endpoint_path_count 1 -sort_by_slack {*}$args]
}

# Setup checks by clock
set data_groups {}
foreach clock [all_clocks] {
  lappend data_groups [get_property $clock name]
}

# ----------------------------------------------------------------------------
# Kept block alone
# ----------------------------------------------------------------------------

# The block's own paths between registers are the same in every place. Its
# port paths are reported here for the cells inside the border, and are
# timed across the border in the top step, through the model.
if {$step eq "block"} {
  # The model leaves out port delays, so the changes below do not touch it.
  # It is written first, so that a report that outgrows the memory cannot
  # take it along.
  write_timing_model -library_name ${block}_model $reports/$block.lib

  # The port delays are taken off for the paths between registers, so that
  # no filter of all registers is needed. Such a filter over the half million
  # registers of the K-best unit took more than 14 GB.
  unset_input_delay [all_inputs]
  unset_output_delay [all_outputs]
  set inner [worst_paths -path_group $data_groups]
  write_rows $reports/${block}_inner.txt "Latest paths inside $block" $inner
  report_checks -path_delay max -path_group $data_groups \
    -group_path_count $path_count -endpoint_path_count 1 -fields $fields -digits 1 \
    > $reports/${block}_inner_paths.txt

  # Input delays as constrained, output delays dropped, so that the tables
  # give the time from the clock to each output pin
  read_sdc $sdc_file
  set_output_delay 0 -clock [lindex $data_groups 0] [all_outputs]
  set ports_out [worst_paths -to [all_outputs] -path_group $data_groups]
  set ports_in  [worst_paths -from [all_inputs] -path_group $data_groups]
  write_rows $reports/${block}_ports.txt "Latest port paths of $block" \
    [concat $ports_out $ports_in]
  report_checks -path_delay max -to [all_outputs] -path_group $data_groups \
    -group_path_count $path_count -endpoint_path_count 1 -fields $fields -digits 1 \
    > $reports/${block}_port_paths.txt
  report_checks -path_delay max -from [all_inputs] -path_group $data_groups \
    -group_path_count $path_count -endpoint_path_count 1 -fields $fields -digits 1 \
    >> $reports/${block}_port_paths.txt
  exit 0
}

# ----------------------------------------------------------------------------
# Whole design
# ----------------------------------------------------------------------------

set kept_cells {}
set summary_blocks {}
foreach kept $blocks {
  set places [get_cells -filter "ref_name == $kept"]
  if {[llength $places] == 0} {
    error "sta_whole.tcl: no instance of $kept in $top"
  }
  dict set kept_cells $kept $places
  foreach cell $places {
    lappend block_names [get_full_name $cell]
  }
  if {$kept in $models} {
    set form "timing model"
  } else {
    set form "netlist"
  }
  lappend summary_blocks [format "%-19s %s, %d places, %s" "kept block" $kept \
    [llength $places] $form]
}

# Border pins of a block, by direction
proc border_pins {kept direction} {
  get_pins -of_objects [dict get $::kept_cells $kept] -filter "direction == $direction"
}
set border_out {}
set border_in  {}
set model_in   {}
set netlist_in {}
foreach kept $blocks {
  set pins_in [border_pins $kept input]
  lappend border_out {*}[border_pins $kept output]
  lappend border_in {*}$pins_in
  if {$kept in $models} {
    lappend model_in {*}$pins_in
  } else {
    lappend netlist_in {*}$pins_in
  }
}

set summary [open $reports/summary.txt w]
puts $summary "top                 $top"
puts $summary [join $summary_blocks "\n"]
puts $summary "border pins         [llength $border_out] out, [llength $border_in] in"
puts $summary "wire per sink       $wire_per_sink fF, [format %.3f $sink_length] um"
puts $summary "wire capacitance    $wire_capacitance fF/um"
puts $summary "wire resistance     $wire_resistance kohm/um"
close $summary
report_worst_slack -max -digits 1 >> $reports/summary.txt
report_tns -digits 1 >> $reports/summary.txt

# Paths that leave a block place or end at one. A path that ends at a
# model ends at its input pin, so those inputs are taken as ends. A path
# into a linked netlist is taken through its input pin to its register.
proc crossing_rows {pins_out pins_model pins_netlist count} {
  set rows {}
  foreach {filter pins} [list -through $pins_out -to $pins_model -through $pins_netlist] {
    if {[llength $pins] > 0} {
      lappend rows {*}[worst_paths $filter $pins -path_group $::data_groups \
        -group_path_count $count]
    }
  }
  return [lsort -real -index 0 $rows]
}

# Worst slack at each port of each block, over its bits and places
set clock_ports {}
foreach clock [all_clocks] {
  foreach source [get_property $clock sources] {
    lappend clock_ports [get_full_name $source]
  }
}
set port_pins [dict create]
foreach pin [concat $border_out $border_in] {
  set port [regsub {\[[0-9]+\]$} [regsub {^.*/} [get_full_name $pin] ""] ""]
  if {$port in $clock_ports || $port eq $reset_port} {
    continue
  }
  set kept [get_property [get_cells -of_objects $pin] ref_name]
  dict lappend port_pins [list $kept $port [get_property $pin direction]] $pin
}
set ports_out [open $reports/border_ports.txt w]
puts $ports_out "Worst slack at each port of the kept blocks"
puts $ports_out [format "%-10s %-16s %-9s %10s  %s" Block Port Direction "Slack (ps)" "Start / end"]
set port_paths [open $reports/border_port_paths.txt w]
close $port_paths
foreach key [lsort [dict keys $port_pins]] {
  lassign $key kept port direction
  set pins [dict get $port_pins $key]
  if {$direction eq "output"} {
    set filter -through
  } elseif {$kept in $models} {
    set filter -to
  } else {
    set filter -through
  }
  set rows [worst_paths $filter $pins -path_group $data_groups -group_path_count 1]
  if {[llength $rows] == 0} {
    puts $ports_out [format "%-10s %-16s %-9s %10s" $kept $port $direction "no path"]
    continue
  }
  lassign [lindex $rows 0] slack cells from to start end
  puts $ports_out [format "%-10s %-16s %-9s %10.1f  %s" $kept $port $direction $slack $start]
  puts $ports_out [format "%-10s %-16s %-9s %10s  %s" "" "" "" "" $end]
  report_checks -path_delay max $filter $pins -path_group $data_groups -fields $fields \
    -digits 1 >> $reports/border_port_paths.txt
}
close $ports_out

set crossing [lrange [crossing_rows $border_out $model_in $netlist_in $path_count] \
  0 [expr {$path_count - 1}]]
write_rows $reports/border.txt "Latest paths across the borders of [join $blocks {, }]" $crossing

# The same for each block apart
foreach kept $blocks {
  set kept_in [border_pins $kept input]
  if {$kept in $models} {
    set rows [crossing_rows [border_pins $kept output] $kept_in {} $path_count]
  } else {
    set rows [crossing_rows [border_pins $kept output] {} $kept_in $path_count]
  }
  write_rows $reports/border_$kept.txt "Latest paths across the border of $kept" \
    [lrange $rows 0 [expr {$path_count - 1}]]
}

# The same, one row for each pair of start and end that the places share
proc place_free {name} {
  foreach block_name $::block_names {
    if {[string first "$block_name/" $name] == 0} {
      set kept [get_property [get_cells $block_name] ref_name]
      return "$kept*/[string range $name [expr {[string length $block_name] + 1}] end]"
    }
  }
  return $name
}
set place_count [expr {$path_count * [llength $block_names]}]
set shared {}
set seen   [dict create]
foreach row [crossing_rows $border_out $model_in $netlist_in $place_count] {
  lassign $row slack cells from to start end
  set key "[place_free $start] [place_free $end]"
  if {![dict exists $seen $key] && [dict size $seen] < $path_count} {
    dict set seen $key 1
    lappend shared $row
  }
}
write_rows $reports/border_shared.txt \
  "Latest paths across the borders, one place of each" $shared
report_checks -path_delay max -through $border_out -path_group $data_groups \
  -group_path_count $path_count -endpoint_path_count 1 -fields $fields -digits 1 \
  > $reports/border_paths.txt
foreach {filter pins} [list -to $model_in -through $netlist_in] {
  if {[llength $pins] > 0} {
    report_checks -path_delay max $filter $pins -path_group $data_groups \
      -group_path_count $path_count -endpoint_path_count 1 -fields $fields -digits 1 \
      >> $reports/border_paths.txt
  }
}

# Latest paths of the whole design, with those inside each block, which
# every place of it holds
set whole [worst_paths -path_group $data_groups]
foreach kept $models {
  foreach row [read_rows $reports/${kept}_inner.txt] {
    lassign $row slack cells from to start end
    lappend whole [list $slack $cells "${kept}*" "${kept}*" $start $end]
  }
}
write_rows $reports/whole.txt "Latest paths of $top" \
  [lrange [lsort -real -index 0 $whole] 0 [expr {$path_count - 1}]]
report_checks -path_delay max -path_group $data_groups -group_path_count $path_count \
  -endpoint_path_count 1 -fields $fields -digits 1 > $reports/whole_paths.txt

# Ends of every group, the recovery checks of the reset among them
report_checks -path_delay max -group_path_count $path_count -endpoint_path_count 1 \
  -format end -digits 1 > $reports/all_groups.txt

# Limits of the libraries, the worst pin of each and the count of pins
# over it. Nets that layout buffers show here first. The counts come after
# the report, as they crash before the limits are first checked.
report_check_types -max_slew -max_capacitance -max_fanout -digits 1 > $reports/design_rules.txt
set rules [open $reports/design_rules.txt a]
puts $rules [format "%-18s %10d" "max slew" [sta::max_slew_violation_count]]
puts $rules [format "%-18s %10d" "max capacitance" [sta::max_capacitance_violation_count]]
puts $rules [format "%-18s %10d" "max fanout" [sta::max_fanout_violation_count]]
close $rules

# ----------------------------------------------------------------------------
# Driver sizing of the latest paths
# ----------------------------------------------------------------------------

# With STA_RESIZE set, every inverter or buffer on the latest paths that
# drives more than STA_RESIZE_FANOUT pins takes the strongest cell of its
# kind, in a few rounds, and the tables are written again. This is only an
# estimate of the buffering that layout does, not a repair.
set resize_rounds [setting STA_RESIZE 0]
set resize_fanout [setting STA_RESIZE_FANOUT 16]
if {$resize_rounds > 0} {
  set resize_out [open $reports/resize.txt w]
  puts $resize_out [format "%-6s %-40s %-26s %-26s %6s" Round Instance From To Pins]
  for {set round 1} {$round <= $resize_rounds} {incr round} {
    set changes {}
    foreach path_end [find_timing_paths -path_delay max -group_path_count $path_count \
        -endpoint_path_count 1 -sort_by_slack -path_group $data_groups] {
      foreach point [get_property $path_end points] {
        set pin [get_property $point pin]
        if {[get_property $pin is_port] || [get_property $pin direction] ne "output"} {
          continue
        }
        set cell [get_cells -of_objects $pin]
        set ref [get_property $cell ref_name]
        if {[regexp {^INVx} $ref]} {
          set strong INVx13_ASAP7_75t_R
        } elseif {[regexp {^BUFx} $ref]} {
          set strong BUFx24_ASAP7_75t_R
        } else {
          continue
        }
        set loads [llength [get_pins -quiet -of_objects [get_nets -of_objects $pin] \
          -filter "direction == input"]]
        if {$ref ne $strong && $loads > $resize_fanout} {
          dict set changes [get_full_name $cell] [list $ref $strong $loads]
        }
      }
    }
    if {[dict size $changes] == 0} {
      break
    }
    dict for {name change} $changes {
      lassign $change ref strong loads
      replace_cell [get_cells $name] $strong
      puts $resize_out [format "%-6d %-40s %-26s %-26s %6d" $round $name $ref $strong $loads]
    }
  }
  close $resize_out
  report_worst_slack -max -digits 1 >> $reports/resize.txt
  report_tns -digits 1 >> $reports/resize.txt
  write_rows $reports/resize_border.txt "Latest paths across the borders after driver sizing" \
    [lrange [crossing_rows $border_out $model_in $netlist_in $path_count] \
      0 [expr {$path_count - 1}]]
  set whole [worst_paths -path_group $data_groups]
  foreach kept $models {
    foreach row [read_rows $reports/${kept}_inner.txt] {
      lassign $row slack cells from to start end
      lappend whole [list $slack $cells "${kept}*" "${kept}*" $start $end]
    }
  }
  write_rows $reports/resize_whole.txt "Latest paths of $top after driver sizing" \
    [lrange [lsort -real -index 0 $whole] 0 [expr {$path_count - 1}]]
  report_checks -path_delay max -path_group $data_groups -group_path_count $path_count \
    -endpoint_path_count 1 -fields $fields -digits 1 > $reports/resize_paths.txt
}
