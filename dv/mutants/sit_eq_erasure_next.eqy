# ============================================================================
# sit_eq_erasure_next.eqy : Erasure grant of the dispatch and LLR units
# ============================================================================
# run.sh fills in the folders. The build is reduced to two engines of two
# contexts and a queue of four vectors, as in sit_eq_sched.
#
# The wrapper joins the dispatch unit to the LLR unit as the top does, with
# the engines' results as inputs. It brings out every handshake, each beat
# the LLR unit takes from the erasure port, the tag and flags of each output
# beat and both units' events, but not the LLR bytes, whose multipliers
# would hold the proof past its time limit. The preparation pipeline, which
# the fault does not touch, is kept as an empty box in both designs, so its
# outputs take any value. Flip-flops and multiplexers are mapped to single
# bits first, so that the cleanup drops the unused bits of the wide words
# and the arithmetic behind them.

[gold]
read_slang --keep-hierarchy --top sit_eq_erasure_next -G ENGINES=2 -G CONTEXTS=2 -G QUEUE_DEPTH=4 @MACROS@/fakeregfile_128x64.sv @MACROS@/fakeregfile_64x64.sv @GOLD@/sit_pkg.sv @GOLD@/common/sit_fifo.sv @GOLD@/common/sit_ram_1r1w.sv @GOLD@/sit_sched_prepare.sv @GOLD@/sit_sched.sv @GOLD@/sit_llr.sv @WRAPPER@
blackbox sit_sched_prepare*
prep -top sit_eq_erasure_next
flatten
chformal -remove
memory_map
opt_clean -purge
techmap t:$*dff* t:$*mux*
opt_clean -purge
opt -fast
opt_clean -purge
techmap t:$mul %n
opt_clean -purge
opt -fast
opt_clean -purge

[gate]
read_slang --keep-hierarchy --top sit_eq_erasure_next -G ENGINES=2 -G CONTEXTS=2 -G QUEUE_DEPTH=4 @MACROS@/fakeregfile_128x64.sv @MACROS@/fakeregfile_64x64.sv @GATE@/sit_pkg.sv @GATE@/common/sit_fifo.sv @GATE@/common/sit_ram_1r1w.sv @GATE@/sit_sched_prepare.sv @GATE@/sit_sched.sv @GATE@/sit_llr.sv @WRAPPER@
blackbox sit_sched_prepare*
prep -top sit_eq_erasure_next
flatten
chformal -remove
memory_map
opt_clean -purge
techmap t:$*dff* t:$*mux*
opt_clean -purge
opt -fast
opt_clean -purge
techmap t:$mul %n
opt_clean -purge
opt -fast
opt_clean -purge

# The next-erasure flag and the valid flag of the erasure port are proved
# together as one sequential partition, so that the reset state of both is
# part of it
[match sit_eq_erasure_next]
gold-nomatch *ers_next_valid*
gold-nomatch *port_next_valid*
gold-nomatch *next_valid_i*
gold-nomatch *ers_valid_o*
gold-nomatch *port_valid*
gold-nomatch *res_valid_i*

# One partition per word instead of one per bit
[collect *]
join *

# Every partition is proved by SMT, because the SAT strategy can pass
# outputs that differ only under reset
[strategy smt]
use sby
pin *
depth 4
engine smtbmc bitwuzla
