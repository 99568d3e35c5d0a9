# ============================================================================
# reset_delay.tcl : Reset port delays once the reset is buffered
# ============================================================================

# The reset comes from the top-level synchronizer flop, so it gets the port
# delays of the data inputs. It is left untimed until placement has buffered
# its fan-out, which would otherwise miss recovery by far.
set reset_clock  [get_clocks clk_io]
set reset_period [get_property $reset_clock period]

set_input_delay -max [expr {0.30 * $reset_period}] -clock $reset_clock [get_ports rst_n]
set_input_delay -min 20 -clock $reset_clock [get_ports rst_n]

# Modes of the corners, which take these delays with the rest
source [file join [file dirname [info script]] scenes.tcl]
