# ============================================================================
# sit_fv_ingress.sby : Symbol admission across the counter wrap, flips
# ============================================================================

[tasks]
admit_prove admit prove
flip_prove flip prove
admit_cover admit cover
flip_cover flip cover
order_cover order cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 48
order_cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
# The proofs use a 12-bit cycle counter, which wraps every 4,096 cycles and
# holds the K-best lead of 1,344 cycles. The wrap covers use 5 bits so that
# a wrap lies within their depth, and leave K-best descriptors out.
admit_prove: read_slang -D FORMAL --top sit_fv_ingress -G CYCLE_W=12 -G CHANNEL=0 -G KBEST=1 sit_pkg.sv sit_fifo.sv sit_ingress_chan.sv sit_ingress.sv sit_fv_ingress_ref.sv sit_fv_start.sv sit_fv_ingress.sv
flip_prove: read_slang -D FORMAL --top sit_fv_ingress -G CYCLE_W=12 -G CHANNEL=1 -G KBEST=1 sit_pkg.sv sit_fifo.sv sit_ingress_chan.sv sit_ingress.sv sit_fv_ingress_ref.sv sit_fv_start.sv sit_fv_ingress.sv
admit_cover: read_slang -D FORMAL --top sit_fv_ingress -G CYCLE_W=5 -G CHANNEL=0 sit_pkg.sv sit_fifo.sv sit_ingress_chan.sv sit_ingress.sv sit_fv_ingress_ref.sv sit_fv_start.sv sit_fv_ingress.sv
order_cover: read_slang -D FORMAL --top sit_fv_ingress -G CYCLE_W=12 -G CHANNEL=0 -G KBEST=1 sit_pkg.sv sit_fifo.sv sit_ingress_chan.sv sit_ingress.sv sit_fv_ingress_ref.sv sit_fv_start.sv sit_fv_ingress.sv
flip_cover: read_slang -D FORMAL --top sit_fv_ingress -G CYCLE_W=5 -G CHANNEL=1 sit_pkg.sv sit_fifo.sv sit_ingress_chan.sv sit_ingress.sv sit_fv_ingress_ref.sv sit_fv_start.sv sit_fv_ingress.sv
prep -top sit_fv_ingress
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
../../rtl/sit_ingress_chan.sv
../../rtl/sit_ingress.sv
sit_fv_ingress_ref.sv
sit_fv_start.sv
sit_fv_ingress.sv
