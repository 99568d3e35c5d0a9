# ============================================================================
# sit_same_qrd.ys : Optimized netlist of the QR unit
# ============================================================================
# run.sh fills in the folders and runs this script once on the unchanged RTL
# and once on the faulted copy. The unit is taken whole at its default size
# and kept in its hierarchy, because flattening the eight row processors
# makes the optimization take several times longer.

read_slang --top sit_qrd @RTL@/sit_pkg.sv @RTL@/common/sit_fifo.sv @RTL@/sit_qrd_rsqrt_rom.sv @RTL@/sit_qrd_row.sv @RTL@/sit_qrd_sort.sv @RTL@/sit_qrd.sv
prep -top sit_qrd
chformal -remove
opt -full
opt_clean -purge
write_verilog -noattr @OUT@
