# ============================================================================
# wc_cts.tcl : Reset delays for a clock tree timed in the WC mode alone
# ============================================================================

# The clock tree of the largest units (the K-best lane and the QR unit)
# and its repair are timed in the WC mode alone to keep the step within
# memory, so the reset delays are set here without the corner modes of
# scenes.tcl. Hold at BC is repaired after global routing.
set reset_clock  [get_clocks clk_io]
set reset_period [get_property $reset_clock period]

set_input_delay -max [expr {0.30 * $reset_period}] -clock $reset_clock [get_ports rst_n]
set_input_delay -min 20 -clock $reset_clock [get_ports rst_n]
