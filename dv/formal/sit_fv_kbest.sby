# ============================================================================
# sit_fv_kbest.sby : K-best lane delivery time, once and in order
# ============================================================================

[tasks]
prove lane
bmc lane
cover lane
leaf_prove leaf
leaf_pdr leaf
leaf_cover leaf
queue_pdr leaf
front_prove front
front_cover front

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 1380
cover: mode cover
cover: depth 1380
cover: vcd off
leaf_prove: mode prove
leaf_prove: depth 2
leaf_pdr: mode prove
queue_pdr: mode prove
leaf_cover: mode cover
leaf_cover: depth 120
front_prove: mode prove
front_prove: depth 2
front_cover: mode cover
front_cover: depth 1300
front_cover: vcd off

[engines]
lane: smtbmc yices
leaf_prove: smtbmc yices
leaf_pdr: abc pdr
queue_pdr: abc pdr
leaf_cover: smtbmc yices
front: smtbmc yices

[script]
lane: read_slang -D FORMAL --top sit_fv_kbest sit_pkg.sv sit_ram_sp.sv sit_ram_1r1w.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_64x64.sv sit_kbest_child.sv sit_kbest_fill.sv sit_kbest_stage.sv sit_kbest_leaf.sv sit_kbest_lane.sv sit_fv_start.sv sit_fv_kbest.sv
# The leaves of the last stage are replaced by free values, so the stage
# chain, the fill paths and the stream constants leave the model, and the
# result holds whatever leaves, PEDs and paths the search gives.
lane: cutpoint w:u_lane.surv_valid w:u_lane.surv_set w:u_lane.surv_rank w:u_lane.surv_ped w:u_lane.surv_path
lane: prep -top sit_fv_kbest
leaf: read_slang -D FORMAL --top sit_fv_kbest_leaf sit_pkg.sv sit_kbest_leaf.sv sit_fv_start.sv sit_fv_kbest_leaf.sv
leaf: prep -top sit_fv_kbest_leaf
# The queue task leaves the induction lemmas out, so that pdr finds its own
queue_pdr: chformal -remove c:l_* c:*.l_*
front: read_slang -D FORMAL --top sit_fv_kbest_front sit_pkg.sv sit_ram_sp.sv sit_ram_1r1w.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_64x64.sv sit_kbest_child.sv sit_kbest_fill.sv sit_kbest_stage.sv sit_kbest_leaf.sv sit_kbest_lane.sv sit_fv_start.sv sit_fv_kbest_front.sv
# The leaves and the vector RAM output are replaced by free values, so only
# the load, the schedule and the live bits stay in the model.
front: cutpoint w:u_lane.surv_valid w:u_lane.surv_set w:u_lane.surv_rank w:u_lane.surv_ped w:u_lane.surv_path w:u_lane.vec_rdata
front: prep -top sit_fv_kbest_front
flatten
opt -fast -full
opt -fast
opt_clean -purge
stat

[files]
../../rtl/sit_pkg.sv
../../rtl/common/sit_ram_sp.sv
../../rtl/common/sit_ram_1r1w.sv
../macros/fakeram7_256x256.sv
../macros/fakeram7_64x256.sv
../macros/fakeregfile_128x64.sv
../macros/fakeregfile_64x64.sv
../../rtl/sit_kbest_child.sv
../../rtl/sit_kbest_fill.sv
../../rtl/sit_kbest_stage.sv
../../rtl/sit_kbest_leaf.sv
../../rtl/sit_kbest_lane.sv
sit_fv_start.sv
sit_fv_kbest.sv
sit_fv_kbest_leaf.sv
sit_fv_kbest_front.sv
