# ============================================================================
# sit_fv_kbest.sby : K-best lane delivery time, once and in order
# ============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
prove: depth 2
bmc: mode bmc
bmc: depth 1380
cover: mode cover
cover: depth 1380
cover: vcd off

[engines]
prove: smtbmc yices
bmc: smtbmc yices
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sit_fv_kbest sit_pkg.sv sit_ram_sp.sv sit_ram_1r1w.sv fakeram7_256x256.sv fakeram7_64x256.sv fakeregfile_128x64.sv fakeregfile_64x64.sv sit_kbest_child.sv sit_kbest_fill.sv sit_kbest_stage.sv sit_kbest_leaf.sv sit_kbest_lane.sv sit_fv_start.sv sit_fv_kbest.sv
# The leaves of the last stage are replaced by free values, so the stage
# chain, the fill paths and the stream constants leave the model, and the
# result holds whatever leaves, PEDs and paths the search gives.
cutpoint w:u_lane.surv_valid w:u_lane.surv_set w:u_lane.surv_rank w:u_lane.surv_ped w:u_lane.surv_path
prep -top sit_fv_kbest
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
