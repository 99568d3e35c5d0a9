# ============================================================================
# sit.sdc : Clock and port constraints, 533 MHz
# ============================================================================

set clock_period 1876
set input_max    [expr {0.30 * $clock_period}]
set input_min    20
set output_max   [expr {0.30 * $clock_period}]
set output_min   20

create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# Data ports only; the reset is not buffered before placement
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_property $port name] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_max  -clock clk $data_inputs
set_input_delay  -min $input_min  -clock clk $data_inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]
