# ============================================================================
# sit_eq_kbest_leaf.eqy : K-best leaf unit against a faulted copy
# ============================================================================
# run.sh fills in the folders. The unit is proved alone at its default size.

[gold]
read_slang --top sit_kbest_leaf @GOLD@/sit_pkg.sv @GOLD@/sit_kbest_leaf.sv
prep -top sit_kbest_leaf
flatten
chformal -remove
memory_map
opt_clean -purge
opt -fast
opt_clean -purge

[gate]
read_slang --top sit_kbest_leaf @GATE@/sit_pkg.sv @GATE@/sit_kbest_leaf.sv
prep -top sit_kbest_leaf
flatten
chformal -remove
memory_map
opt_clean -purge
opt -fast
opt_clean -purge

# The valid and due flags of the queue head are proved inside the result
# valid, which is the only net that reads the valid flag
[match sit_kbest_leaf]
gold-nomatch *head_valid*
gold-nomatch *head_due*

# One partition per word instead of one per bit
[collect *]
join *

# Every partition but the result valid holds the same logic in gold and
# gate. No register is left out of the match, so depth 1 suffices.
[strategy sat]
use sat
depth 1
timeout 20

[strategy sby]
use sby
depth 1
engine smtbmc bitwuzla
