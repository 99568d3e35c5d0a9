# ============================================================================
# sit_fv_lanes.sby : A free lane at every K-best decision
# ============================================================================

[tasks]
prove_1 one prove
prove_2 two prove
prove_3 three prove
prove_4 four prove
cover_3 three cover

[options]
prove: mode prove
cover: mode cover
cover: depth 40

[engines]
prove: abc pdr
cover: smtbmc yices

[script]
one: read_slang -D FORMAL --top sit_fv_lanes -G LANES=1 sit_pkg.sv sit_fv_start.sv sit_fv_lanes.sv
two: read_slang -D FORMAL --top sit_fv_lanes -G LANES=2 sit_pkg.sv sit_fv_start.sv sit_fv_lanes.sv
three: read_slang -D FORMAL --top sit_fv_lanes -G LANES=3 sit_pkg.sv sit_fv_start.sv sit_fv_lanes.sv
four: read_slang -D FORMAL --top sit_fv_lanes -G LANES=4 sit_pkg.sv sit_fv_start.sv sit_fv_lanes.sv
prep -top sit_fv_lanes
flatten
opt -fast
opt_clean -purge

[files]
../../rtl/sit_pkg.sv
sit_fv_start.sv
sit_fv_lanes.sv
