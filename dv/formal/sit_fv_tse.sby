# ============================================================================
# sit_fv_tse.sby : Search engine stack bounds and deadline stop
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
cover: mode cover
cover: depth 24

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sit_fv_tse sit_pkg.sv sit_tse_expand.sv sit_tse.sv sit_fv_tse.sv
# The pass arithmetic is replaced by free values, so every result below holds
# whatever metric, order or index a pass computes.
cutpoint w:u_tse.u_expand.exp_ped_o w:u_tse.u_expand.exp_own_z_o w:u_tse.u_expand.exp_own_c_o
cutpoint w:u_tse.u_expand.exp_sibling_* w:u_tse.u_expand.exp_best_* w:u_tse.u_expand.exp_second_*
prep -top sit_fv_tse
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
../../rtl/sit_tse_expand.sv
../../rtl/sit_tse.sv
sit_fv_tse.sv
