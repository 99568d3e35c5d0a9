# ============================================================================
# sit_pnr.sdc : Clock and port constraints of a unit layout, 533 MHz
# ============================================================================

set clock_period 1876
set input_max    [expr {0.30 * $clock_period}]
set input_min    20
set output_max   [expr {0.30 * $clock_period}]
set output_min   20

create_clock -name clk -period $clock_period [get_ports clk]

# The ports face registers of the neighbouring units, which sit on the same
# tree. Their delays are given against a virtual clock that the router
# aligns with the tree after clock tree synthesis, because against the ideal
# clock every port path would lose the whole insertion delay.
create_clock -name clk_io -period $clock_period

# Jitter takes from setup only. Hold keeps a small margin for the spread
# between the tree estimate and the routed tree, because 50 ps of hold
# uncertainty buffered nearly every register of the engine.
set_clock_uncertainty -setup 50 [get_clocks {clk clk_io}]
set_clock_uncertainty -hold  10 [get_clocks {clk clk_io}]

# Data ports only; the reset is not buffered before placement
set data_inputs {}
foreach port [all_inputs -no_clocks] {
  if {[get_property $port name] ne "rst_n"} {
    lappend data_inputs $port
  }
}

set_input_delay  -max $input_max  -clock clk_io $data_inputs
set_input_delay  -min $input_min  -clock clk_io $data_inputs
set_output_delay -max $output_max -clock clk_io [all_outputs]
set_output_delay -min $output_min -clock clk_io [all_outputs]
