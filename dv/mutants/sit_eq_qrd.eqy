# ============================================================================
# sit_eq_qrd.eqy : QR unit against its faulted copy
# ============================================================================
# run.sh fills in the folders. The unit is proved whole at its default size.

[gold]
read_slang --top sit_qrd @GOLD@/sit_pkg.sv @GOLD@/common/sit_fifo.sv @GOLD@/sit_qrd_rsqrt_rom.sv @GOLD@/sit_qrd_row.sv @GOLD@/sit_qrd_sort.sv @GOLD@/sit_qrd.sv
prep -top sit_qrd
flatten
chformal -remove
memory_map
opt_clean

[gate]
read_slang --top sit_qrd @GATE@/sit_pkg.sv @GATE@/common/sit_fifo.sv @GATE@/sit_qrd_rsqrt_rom.sv @GATE@/sit_qrd_row.sv @GATE@/sit_qrd_sort.sv @GATE@/sit_qrd.sv
prep -top sit_qrd
flatten
chformal -remove
memory_map
opt_clean

# One partition per word instead of one per bit
[collect *]
join *

# The named signals of both copies are matched, so the partitions stay
# small enough for SAT. A partition that it does not settle goes to ABC.
[strategy sat]
use sat
depth 1
timeout 120

[strategy abc]
use sby
depth 2
engine abc pdr
