# ============================================================================
# sit_eq_sched.eqy : Dispatch unit against a faulted copy
# ============================================================================
# run.sh fills in the folders. The build is reduced to two engines of two
# contexts and a queue of four vectors to keep the proof short.
#
# The wrapper brings out only the tag and level count of a load, so the
# coefficient arithmetic of the prepare pipeline drives no output. Both
# designs are mapped to single-bit cells apart from the multipliers, and the
# cleanup then drops that arithmetic, which at eight streams would hold the
# proof past its time limit. The assertions are removed first, since they
# read whole words of the head buffer.

[gold]
read_slang --top sit_eq_sched -G ENGINES=2 -G CONTEXTS=2 -G QUEUE_DEPTH=4 @MACROS@/fakeregfile_128x64.sv @MACROS@/fakeregfile_64x64.sv @GOLD@/sit_pkg.sv @GOLD@/common/sit_fifo.sv @GOLD@/common/sit_ram_1r1w.sv @GOLD@/sit_sched_prepare.sv @GOLD@/sit_sched.sv @WRAPPER@
prep -top sit_eq_sched
flatten
chformal -remove
memory_map
techmap t:$mul %n
opt_clean -purge
opt -fast
opt_clean -purge

[gate]
read_slang --top sit_eq_sched -G ENGINES=2 -G CONTEXTS=2 -G QUEUE_DEPTH=4 @MACROS@/fakeregfile_128x64.sv @MACROS@/fakeregfile_64x64.sv @GATE@/sit_pkg.sv @GATE@/common/sit_fifo.sv @GATE@/common/sit_ram_1r1w.sv @GATE@/sit_sched_prepare.sv @GATE@/sit_sched.sv @WRAPPER@
prep -top sit_eq_sched
flatten
chformal -remove
memory_map
techmap t:$mul %n
opt_clean -purge
opt -fast
opt_clean -purge

# The deadline pulse register and the free flags are proved as one
# sequential partition, so the reset state of the flags is part of it
[match sit_eq_sched]
gold-nomatch *stop_q*
gold-nomatch *busy_q*
gold-nomatch *ctx_free*

# One partition per word instead of one per bit
[collect *]
join *

# The partition of the faulted register is proved by SMT alone, because
# the SAT strategy passed a small design whose outputs differ only while
# the reset is asserted. The head buffer word is too wide for it as well.
[strategy smt]
use sby
pin sit_eq_sched.u_sched.stop_fire
pin sit_eq_sched.u_sched.u_head.entries
apply sit_eq_sched.u_sched.stop_fire
apply sit_eq_sched.u_sched.u_head.entries
depth 2
engine smtbmc bitwuzla

# A partition that SAT does not settle in a minute goes on to SMT
[strategy sat]
use sat
depth 5
timeout 60

[strategy sby]
use sby
depth 5
engine smtbmc
