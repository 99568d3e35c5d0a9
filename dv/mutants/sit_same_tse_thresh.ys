# ============================================================================
# sit_same_tse_thresh.ys : Optimized netlist of the engine threshold unit
# ============================================================================
# run.sh fills in the folders and runs this script once on the unchanged RTL
# and once on the faulted copy. The unit is taken alone at its default size.

read_slang --top sit_tse_thresh @RTL@/sit_pkg.sv @RTL@/sit_tse_thresh.sv
prep -top sit_tse_thresh
flatten
chformal -remove
opt -full
opt_clean -purge
write_verilog -noattr @OUT@
