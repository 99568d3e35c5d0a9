# ============================================================================
# sit_fv_reorder.sby : Reorder buffer order, single delivery and timing
# ============================================================================

[tasks]
prove
bmc
cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 22
cover: mode cover
cover: depth 32

[engines]
prove: abc pdr
bmc: abc bmc3
cover: smtbmc yices

[script]
read_slang -D FORMAL --top sit_fv_reorder sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_reorder.sv sit_fv_reorder.sv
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
sit_fv_reorder.sv
