# ============================================================================
# sit_eq_tse_ctrl.eqy : Engine context control against its faulted copy
# ============================================================================
# run.sh fills in the folders. The unit is proved alone at its default size
# of four contexts.

[gold]
read_slang --top sit_tse_ctrl @GOLD@/sit_pkg.sv @GOLD@/sit_tse_ctrl.sv
prep -top sit_tse_ctrl
flatten
chformal -remove
opt_clean -purge

[gate]
read_slang --top sit_tse_ctrl @GATE@/sit_pkg.sv @GATE@/sit_tse_ctrl.sv
prep -top sit_tse_ctrl
flatten
chformal -remove
opt_clean -purge

# One partition per word instead of one per bit
[collect *]
join *

[strategy sat]
use sat
depth 5
timeout 300

[strategy sby]
use sby
depth 5
engine smtbmc bitwuzla
