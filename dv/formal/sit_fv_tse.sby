# ============================================================================
# sit_fv_tse.sby : Search engine stack bounds, deadline stop, first leaf
# ============================================================================

[tasks]
prove stack
cover stack
leaf_prove leaf

[options]
prove: mode prove
leaf_prove: mode prove
cover: mode cover
cover: depth 24
# Cover traces are kept as witness and testbench files only. Writing a VCD
# of every wire took over a third of the cover run.
cover: vcd off

[engines]
prove: abc pdr
leaf_prove: abc pdr
cover: smtbmc yices

[script]
stack: read_slang -D FORMAL --top sit_fv_tse sit_pkg.sv sit_tse_expand.sv sit_tse_thresh.sv sit_tse_store.sv sit_tse_ctrl.sv sit_tse.sv sit_fv_start.sv sit_fv_tse.sv
leaf: read_slang -D FORMAL --top sit_fv_tse -G LEAF=1 sit_pkg.sv sit_tse_expand.sv sit_tse_thresh.sv sit_tse_store.sv sit_tse_ctrl.sv sit_tse.sv sit_fv_start.sv sit_fv_tse.sv
# The pass arithmetic, the node path carried through it, the entry keys of
# the level stores and the threshold rounds are replaced by free values, so
# every result below holds whatever metric, order, index, path, key, bound
# or round pruning they give.
cutpoint w:u_tse.u_expand.exp_o w:u_tse.u_expand.exp_ordered_o w:u_tse.u_expand.exp_parent_ped_o
cutpoint w:u_tse.u_expand.exp_path_o w:u_tse.u_expand.exp_labels_o
cutpoint w:u_tse.g_store*.u_store.key_o
cutpoint w:u_tse.u_thresh.prune_valid_o w:u_tse.u_thresh.prune_ctx_o w:u_tse.u_thresh.prune_o
cutpoint w:u_tse.u_thresh.bound_o w:u_tse.u_thresh.cbar_o
prep -top sit_fv_tse
# Map to single-bit cells before the cleanup, so that the unread bits of
# wide registers and memories leave the model instead of the whole word
# staying in it.
flatten
memory_map
# The fast pass gives the same netlist within a few gates after techmap. A
# full opt spends minutes in opt_reduce after memory_map.
opt -fast -full
techmap
opt -fast
opt_clean -purge

[files]
../../rtl/sit_pkg.sv
../../rtl/sit_tse_expand.sv
../../rtl/sit_tse_thresh.sv
../../rtl/sit_tse_store.sv
../../rtl/sit_tse_ctrl.sv
../../rtl/sit_tse.sv
sit_fv_start.sv
sit_fv_tse.sv
