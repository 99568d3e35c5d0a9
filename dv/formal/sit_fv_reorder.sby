# ============================================================================
# sit_fv_reorder.sby : Reorder buffer order, delivery, drops and timing
# ============================================================================

[tasks]
prove
bmc
cover
drop drop_env
drop_prove drop_env
drop_cover drop_env

[options]
prove: mode prove
drop_prove: mode prove
bmc: mode bmc
bmc: depth 22
drop: mode bmc
drop: depth 27
cover: mode cover
cover: depth 20
drop_cover: mode cover
drop_cover: depth 27

[engines]
prove: abc pdr
drop_prove: abc pdr
bmc: abc bmc3
drop: abc bmc3
cover: smtbmc yices
drop_cover: smtbmc yices

[script]
~drop_env: read_slang -D FORMAL --top sit_fv_reorder sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_reorder.sv sit_fv_start.sv sit_fv_reorder.sv
# The drop tasks use a slack of one, the shortest cadence and lead, and the
# result of W only, so that a drop and the beat after it fall within depth 27
drop_env: read_slang -D FORMAL --top sit_fv_reorder -G ROB_SLACK=1 -G DROP_ENV=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_reorder.sv sit_fv_start.sv sit_fv_reorder.sv
prep -top sit_fv_reorder
# Map to single-bit cells before the cleanup, so that the unread bits of
# wide registers and memories leave the model instead of the whole word
# staying in it.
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
../../rtl/sit_reorder.sv
sit_fv_start.sv
sit_fv_reorder.sv
