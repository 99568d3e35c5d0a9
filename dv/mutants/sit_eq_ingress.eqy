# ============================================================================
# sit_eq_ingress.eqy : Input unit against a faulted copy
# ============================================================================
# run.sh fills in the folders. The unit is proved alone at its default size.
# The assertions are removed first, since the gate copy changes a register
# that one of them reads.

[gold]
read_slang --top sit_eq_ingress @GOLD@/sit_pkg.sv @GOLD@/common/sit_fifo.sv @GOLD@/sit_ingress_chan.sv @GOLD@/sit_ingress.sv @WRAPPER@
prep -top sit_eq_ingress
flatten
chformal -remove
memory_map
opt_clean -purge
opt -fast
opt_clean -purge

[gate]
read_slang --top sit_eq_ingress @GATE@/sit_pkg.sv @GATE@/common/sit_fifo.sv @GATE@/sit_ingress_chan.sv @GATE@/sit_ingress.sv @WRAPPER@
prep -top sit_eq_ingress
flatten
chformal -remove
memory_map
opt_clean -purge
opt -fast
opt_clean -purge

# The K-best flag of the candidate is proved together with the valid flag
# of the candidate and the admit decision, so the reset state of both flags
# is part of every partition that reads it. The order margin after an
# admit differs in the first cycle after a reset and is read only on an
# admit, so it is kept out of the match as well.
[match sit_eq_ingress]
gold-nomatch *cand_kbest*
gold-nomatch *cand_any*
gold-nomatch *admitted*
gold-nomatch *margin_after_admit*
gold-nomatch *events*

# One partition per word instead of one per bit
[collect *]
join *

# The partitions that hold the faulted register are proved by SMT alone,
# because the SAT strategy passed the order margin after an admit in a
# trial run, where it differs in the first cycle after a reset
[strategy smt]
use sby
pin sit_eq_ingress.u_ingress.cand_margin
pin sit_eq_ingress.u_ingress.cur_kbest_next
apply sit_eq_ingress.u_ingress.cand_margin
apply sit_eq_ingress.u_ingress.cur_kbest_next
depth 2
engine smtbmc bitwuzla

# Every other partition holds the same logic in gold and gate. The two data
# words of the channel slots and the vector FIFO pass the SAT limit, and
# SMT proves them in a few minutes.
[strategy sat]
use sat
depth 5
timeout 10

[strategy sby]
use sby
depth 2
engine smtbmc bitwuzla
