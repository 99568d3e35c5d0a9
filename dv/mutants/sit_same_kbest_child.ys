# ============================================================================
# sit_same_kbest_child.ys : Optimized netlist of the K-best child unit
# ============================================================================
# run.sh fills in the folders and runs this script once on the unchanged RTL
# and once on the faulted copy. The unit is taken alone at its default size.

read_slang --top sit_kbest_child @RTL@/sit_pkg.sv @RTL@/sit_kbest_child.sv
prep -top sit_kbest_child
chformal -remove
opt -full
opt_clean -purge
write_verilog -noattr @OUT@
