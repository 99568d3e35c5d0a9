# ============================================================================
# sit_fv_fifo.sby : Registered FIFO head against the plain select
# ============================================================================

[tasks]
prove
odd_prove
cover

[options]
prove: mode prove
odd_prove: mode prove
cover: mode cover
cover: depth 12

[engines]
prove: abc pdr
odd_prove: abc pdr
cover: smtbmc yices

[script]
# Depth 4 is that of the rotation unit's output buffer. Depth 3 also takes
# the pointer wrap that a power of two hides.
prove: read_slang -D FORMAL --top sit_fv_fifo -G DEPTH=4 sit_fifo.sv sit_fv_start.sv sit_fv_fifo.sv
odd_prove: read_slang -D FORMAL --top sit_fv_fifo -G DEPTH=3 sit_fifo.sv sit_fv_start.sv sit_fv_fifo.sv
cover: read_slang -D FORMAL --top sit_fv_fifo -G DEPTH=4 sit_fifo.sv sit_fv_start.sv sit_fv_fifo.sv
prep -top sit_fv_fifo
flatten
memory_map
opt -full

[files]
../../rtl/common/sit_fifo.sv
sit_fv_start.sv
sit_fv_fifo.sv
