# ============================================================================
# sit_fv_sched.sby : Dispatch order, progress, rate, deadline and pool proofs
# ============================================================================

[tasks]
order_prove order prove
order_bmc order bmc
progress_prove progress prove
progress_bmc progress bmc
order_cover order cover
pool_bmc pool bmc
pool_cover pool cover
deadline_prove deadline
deadline_cover deadline
rate_prove rate timely prove
rate_bmc rate exact bmc
rate_cover rate exact cover
spacing_prove spacing
spacing_cover spacing
lanefree_prove lanefree
lanefree_cover lanefree
ersq_bmc ersq bmc
ersq_cover ersq cover

[options]
prove: mode prove
bmc: mode bmc
bmc: depth 25
pool_bmc: depth 24
rate_bmc: depth 40
spacing_prove: mode prove
spacing_prove: depth 4
spacing_cover: mode cover
spacing_cover: depth 24
lanefree_prove: mode prove
lanefree_prove: depth 4
lanefree_cover: mode cover
lanefree_cover: depth 28
cover: mode cover
cover: depth 24
pool_cover: depth 24
deadline_prove: mode prove
deadline_prove: depth 4
deadline_cover: mode cover
deadline_cover: depth 16

[engines]
prove: abc pdr
deadline_prove: smtbmc bitwuzla
deadline_cover: smtbmc yices
spacing_prove: smtbmc bitwuzla
spacing_cover: smtbmc yices
lanefree_prove: smtbmc bitwuzla
lanefree_cover: smtbmc yices
bmc: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=0 -G KBEST=1 -G LANES=3 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
progress: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
# The erasure queue tasks run the order properties with a queue of four
# entries, which fills within the depth.
ersq: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=0 -G KBEST=1 -G LANES=3 -G ERS_DEPTH=4 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
# The late test, the slot gates of the head and of the erasure queue and the
# stop-time compare are replaced by free values, so ordering and ownership
# hold whatever the times are.
order: cutpoint w:u_sched.late w:u_sched.gate_open w:u_sched.ers_gate_open w:u_sched.stop_hit
ersq: cutpoint w:u_sched.late w:u_sched.gate_open w:u_sched.ers_gate_open w:u_sched.stop_hit
progress: cutpoint w:u_sched.late w:u_sched.stop_hit
# The pool proof runs two engines of two contexts with the engine contract
# of the wrapper.
pool: read_slang -D FORMAL --top sit_fv_sched -G ENGINES=2 -G FRIENDLY=1 -G POOL_ENV=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
pool: cutpoint w:u_sched.late w:u_sched.stop_hit
# The deadline proof keeps the late test and the stop compare exact and
# leaves only the slot gates free.
deadline: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=0 -G DEADLINE=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
deadline: cutpoint w:u_sched.gate_open w:u_sched.ers_gate_open
# The spacing tasks keep the late test and the t_kb compare exact and leave
# the slot gates and the stop compare free.
spacing: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=0 -G KBEST=1 -G KB_PAIR=1 -G LANES=3 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
spacing: cutpoint w:u_sched.gate_open w:u_sched.ers_gate_open w:u_sched.stop_hit
# The free-lane tasks hold every K-best vector to the spacing and keep the
# same compares exact as the spacing tasks.
lanefree: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=0 -G KBEST=1 -G KB_FREE=1 -G LANES=3 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
lanefree: cutpoint w:u_sched.gate_open w:u_sched.ers_gate_open w:u_sched.stop_hit
# The rate tasks take the stop compare as free, since stops reach no load.
# The bounded and cover tasks keep the late test exact, with every vector
# arriving in time, and the full proofs hold it low as a cut point.
timely: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=1 -G RATE=1 -G TIMELY=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
exact: read_slang -D FORMAL --top sit_fv_sched -G FRIENDLY=1 -G RATE=1 sit_pkg.sv sit_fifo.sv sit_ram_1r1w.sv sit_sched_prepare.sv sit_sched.sv sit_fv_start.sv sit_fv_sched.sv
rate: cutpoint w:u_sched.stop_hit
timely: cutpoint w:u_sched.late
# The prepare products carry no control and are cut to keep the model small
cutpoint w:u_sched.u_prepare.s4_g_prod w:u_sched.u_prepare.s4_a_prod w:u_sched.u_prepare.s4_scale
cutpoint w:u_sched.u_prepare.s6_an_prod w:u_sched.u_prepare.s6_center_prod
prep -top sit_fv_sched
# Map to single-bit cells before the cleanup, so that the unread bits of
# wide registers and memories leave the model instead of the whole word
# staying in it.
flatten
memory_map
# The fast pass, as in the search engine proofs. On the rate model it took
# 74 s instead of 81 s and kept the same 1,574 flip-flops and the same
# assertions, assumptions and covers.
opt -fast -full
techmap
opt -fast
opt_clean -purge

[files]
../../rtl/sit_pkg.sv
../../rtl/common/sit_fifo.sv
../../rtl/common/sit_ram_1r1w.sv
../../rtl/sit_sched_prepare.sv
../../rtl/sit_sched.sv
sit_fv_start.sv
sit_fv_sched.sv
