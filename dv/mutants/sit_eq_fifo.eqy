# ============================================================================
# sit_eq_fifo.eqy : FIFO head forms against the faulted copy
# ============================================================================
# run.sh fills in the folders. The wrapper holds one FIFO of each head form
# at depths 3 and 4, with a reset input that may be asserted in any cycle.
#
# Every internal name is kept out of the match, so that gold and gate are
# proved whole, one partition per output word, from the start of the
# wrapper. A cut at the matched pointers or entries would set the
# registered head free of the entries it copies. PDR is used because
# k-induction to depth 12 did not close on the head words.

[gold]
read_slang --top sit_eq_fifo @GOLD@/common/sit_fifo.sv @WRAPPER@
prep -top sit_eq_fifo
flatten
chformal -remove
memory_map
opt_clean -purge

[gate]
read_slang --top sit_eq_fifo @GATE@/common/sit_fifo.sv @WRAPPER@
prep -top sit_eq_fifo
flatten
chformal -remove
memory_map
opt_clean -purge

[match *]
gold-nomatch g_depth*
gold-nomatch rst_n
gold-nomatch started

[strategy pdr]
use sby
engine abc pdr
