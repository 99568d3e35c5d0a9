# ============================================================================
# sit_fv_sched.sby : Dispatch order, ownership and progress proofs
# ============================================================================

[tasks]
order
progress

[options]
mode prove
order: depth 20
progress: depth 20

[engines]
abc pdr

[script]
order: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=0 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_sched.sv
progress: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_sched.sv
# The late test, the slot gate and the stop-time compare are replaced by
# free values, so ordering and ownership hold whatever the times are.
order: cutpoint w:u_sched.late w:u_sched.gate_open w:u_sched.stop_hit
progress: cutpoint w:u_sched.late w:u_sched.stop_hit
prep -top sit_fv_sched
flatten
memory_map
opt -full
techmap
opt -fast
opt_clean -purge

[files]
../../rtl/sit_pkg.sv
../../rtl/common/sit_fifo.sv
../../rtl/common/sit_ram_1r1w.sv
../../rtl/sit_sched_prepare.sv
../../rtl/sit_sched.sv
sit_fv_sched.sv
