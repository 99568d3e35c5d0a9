# ============================================================================
# sit_eq_tse_thresh.eqy : Engine threshold unit against its faulted copy
# ============================================================================
# run.sh fills in the folders. The unit is proved alone at its default size
# of four contexts.

[gold]
read_slang --top sit_tse_thresh @GOLD@/sit_pkg.sv @GOLD@/sit_tse_thresh.sv
prep -top sit_tse_thresh
flatten
chformal -remove
opt_clean

[gate]
read_slang --top sit_tse_thresh @GATE@/sit_pkg.sv @GATE@/sit_tse_thresh.sv
prep -top sit_tse_thresh
flatten
chformal -remove
opt_clean

# One partition per word instead of one per bit
[collect *]
join *

# The named signals of both copies are matched, so the partitions stay
# small enough for SAT. A partition that it does not settle goes to ABC.
[strategy sat]
use sat
depth 1
timeout 600

[strategy abc]
use sby
depth 2
engine abc pdr
