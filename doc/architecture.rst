==========================
Situla-SD Architecture
==========================

.. sectnum::

Design
======

Situla-SD is a depth-first sphere detector with soft output for up to eight
spatial streams and eight receive antennas. This document describes release
3.0. Release 2.0 detects up to eight streams where release 1.0 detected four
(section Eight streams), and release 3.0 adds a K-best mode (section K-best
mode). It detects every subcarrier
vector of an OFDM symbol with its own tree search and hands the LLRs to the
decoder on a fixed schedule. The detection itself follows the partial
Euclidean distance recursion over the QR-reduced system of "A Multi-mode
Sphere Detector Architecture for WLAN Applications" (section II), with one
buffer per tree level, Schnorr-Euchner ordering, a radius that shrinks as
leaves are found, pruning of stored nodes against the current radius,
forwarding of the best child straight back into the pipeline and per-level
modulation masks (section III). Sizes, modulations, buffers and the timing
model differ from the paper and are described here.

The block has one clock of 533 MHz and one active-low asynchronous reset.
The data flow is shown below.

.. code-block:: text

    s_axis 256b --> sit_ingress --+--> sit_qrd -----------> sit_chmem (bank 0, bank 1)
                                  |                          | Q^H row pairs| R records
                                  +--> sit_rot <-------------+              |
                                          | rotated vectors                 |
                                          v                                 v
                                       sit_sched (vector queue, prepare, dispatch, pools, yields)
                                          | context loads, stops  ^ pass, leaf, yield    | lane loads at t_kb
                                          v                       |                      v
                                       sit_tse x 16 (4 contexts each)              sit_kbest x 3 lanes
                                          | results, 4 beats each                        | results, 4 beats each
                                          v                                              |
                                       sit_llr <-----------------------------------------+
                                          |
                                          v
                                       sit_reorder (ROB, timed egress) --> m_axis 384b
    APB4 <--> sit_regs (descriptors, interrupt) <---- sit_mon (counters)

Units
=====

The units, their rates and their storage are listed in the following
table. Sizes come from one configuration struct, ``sit_cfg_t``. Units that
pass transactions take the request and response structs of the package as
type parameters.

==============  ==========================================  ===========================  ========================
Unit            Job                                         Rate                         Storage
==============  ==========================================  ===========================  ========================
sit_regs        APB4 slave, descriptor shadow, commit       one APB access per 2 cycles  flops
                checks and derivation, interrupt
sit_ingress     framing, cycle and symbol counters,         one beat per cycle           channel FIFO (2 matrices),
                admission, timestamps, tags                                              data FIFO (8 vectors)
sit_qrd         sorted MMSE QR, Q^H, R, 1/r_kk              one matrix of at most four   flops
                                                            streams per 24 cycles, one
                                                            8x8 matrix per 32 cycles
sit_chmem       two banks of channel records, valid bits,   two Q^H rows per cycle       SRAM macros
                bank states and upload shapes
sit_rot         Q^H y with sixteen complex multipliers      one vector per 4 cycles      none
sit_sched       vector queue, prepare, dispatch, node       one dispatch per 2 cycles    SRAM (1,024 vectors),
                pools, deadline and budget stops, erasure                                erasure queue (128
                results                                                                  entries)
sit_tse (x16)   depth-first soft search, four contexts,     one pass per cycle           flops
                threshold unit
sit_kbest       K-best search, three lanes of 16 level      one vector per 16 cycles     SRAM (lane constants),
                stages (one lane in the reduced build)      per lane                     register files (stage
                                                                                         boundaries)
sit_llr         oldest-first result arbiter, LLRs, labels,  one vector per 4 cycles      flops
                permutation undo
sit_reorder     reorder buffer, timed egress, drop          one beat per cadence         SRAM (256 beats)
sit_mon         event counters, smallest result margin      one event per cycle          flops
==============  ==========================================  ===========================  ========================

Throughput
----------

A symbol of 1,024 vectors arrives every 6,400 cycles, one vector every 6.25
cycles. Sixteen engines complete one pass each per cycle, so a symbol has a
budget of 102,400 passes, 100 per vector. A 4x4 tree has eight real-valued
levels, and the first leaf costs eight passes. An 8x8 tree has sixteen, and
its first leaf costs sixteen. The QRD must accept a matrix of at most four
streams at least every 25 cycles, so a full channel of 1,024 subcarriers is
decomposed within four symbol periods while the other bank serves
detection. An 8x8 matrix must be accepted at least every 50 cycles, so an
8x8 channel takes at most eight symbol periods. The cycle rules of the QR
unit give one four-column matrix every 24 cycles and one eight-column
matrix every 32 (Interface Specification, section Sorted MMSE QR
decomposition).

Timing model
============

Every output time is derived from the cycle at which a symbol's first data
beat is accepted, its latency D and its cadence C. The beat of vector n
leaves D + nC cycles after that acceptance. The scheduler stops every engine
context at a deadline L_tail cycles before the vector's slot, and does not
start a vector later than the cycles needed for a first leaf before that
deadline. The search can therefore never move an output beat. A symbol that
would break the schedule (overlapping output windows, more than two symbols
in flight, a descriptor or channel not ready) is held at the input instead,
which moves the whole symbol and keeps its own timing exact.

Each engine's result port belongs to its busy context with the oldest slot,
so a search that ends early never holds an older one behind it. Results are
granted to the LLR unit oldest slot first across all engines, and each takes
four cycles. Deadlines are at least C ≥ 4 cycles apart, so a result waits for
at most one transfer in progress before its own. Every context has its own
stop time and comparator, so no stop waits for another context.

Search engine
=============

Each engine searches a real-valued tree of two levels per stream (the I and
Q axes), up to sixteen levels, with a modulation per level. A pass expands one
node. It slices the best child around the interference-cancelled center,
forms the next child in Schnorr-Euchner order, forwards the best child into
the context's next pass when it lies inside the radius, and stores the other
in that level's buffer. A pass that takes a stored node also forms its next
sibling. Stored nodes outside the radius are dropped at the end of every
pass, and the deepest live stored node is taken when nothing is forwarded.

The pass has four stages, and four contexts share the pipeline round-robin,
so an engine completes one pass per cycle and a context passes every fourth
cycle. No stage holds a multiply and a carry-propagate add in series. The
metric is formed from a scaled residual z kept beside every center, as
(z − g·s)², where g = r_kk·K, with 20 fraction bits in every PED. Centers
only propose candidates. Each pass checks with the same fixed-point distance
that prunes whether the corrected start lies within one unit of z/g. When it
does, the children are ordered and a sibling beyond the bound ends its
level. When it does not (a saturated center, or a tiny r_kk whose reciprocal
saturates), the siblings are judged by their parent's PED instead and are
all visited while the parent lies inside the bound. Pruning therefore never
skips a leaf that an exhaustive search with the same metric would need, for
any channel.

Soft output
-----------

In soft mode each context keeps, besides the ML leaf, one
counter-hypothesis metric per bit of the tree, 48 in all, in the manner of
a single-tree search with max-log LLRs. The reference paper detects hard
decisions only, so this part is the block's own. A leaf that beats the ML hands the old ML metric to
every bit in which the two differ, and any other leaf lowers the metrics of
the bits in which it differs from the ML. Every metric of a stream is
clamped at the ML metric plus the stream's clip radius, so nodes that could
only move a clipped LLR are pruned.

The exact threshold of a node, the largest metric it could still lower,
depends on the bits in which its path differs from the ML and needs a
48-way masked maximum, far too slow for the node loop. Each engine therefore
has a threshold unit that follows stage 4. After every leaf it recomputes,
over four cycles, a bound for the context (the largest metric of any bit)
and the exact threshold of every stored node, and prunes the stored nodes
that exceed theirs. Passes before that take the previous bound, which never
rises, so a late threshold costs passes and never changes a result. The
timing of this round is fixed, so the reference model reproduces every pass
count.

A soft search runs in two phases. The first is the hard-mode search, pruned
by the radius alone, and it ends with the ML leaf. The context then restarts
at the root with the soft bound and visits the nodes that can still lower a
counter-hypothesis metric. A search stopped at its deadline or by the budget
therefore keeps the ML decision whenever the hard-mode search fits in its
passes, and only the magnitudes of its LLRs suffer. The restart costs the
passes of the hard-mode search a second time.

Under the pooled budget a search in its second phase also gives way to a
waiting vector. When the queue head could be loaded but every context is
busy, the dispatcher stops the oldest search in phase 2 of one engine, and
the head takes its context. Vectors whose hard-mode search is long then get
the passes of the whole dispatch window, taken from the refinement of
vectors that already hold their decision.

The LLR unit forms the difference of each counter-hypothesis metric and the
ML metric, scales it by the stream's multiplier, rounds it, raises a zero to
one and clips it, twelve bits per cycle.

Node budget
-----------

The budget policy is unlimited, a cap per vector, or a pool per symbol (the
default). Two pools serve the two symbols in flight, chosen by a bit that
toggles at every admitted symbol. Every pass is charged to its vector's pool,
and the pool keeps a reserve of one pass per tree level for every vector of
its symbol that has no leaf yet, including vectors not yet dispatched. When
the remainder reaches the reserve, every context of that symbol that holds
a leaf is stopped, while a context without a leaf runs on inside its
reserve.

Channel banks
=============

Two banks hold Q^H, the R record and a valid bit per subcarrier. An upload
latches its bank at its first matrix and finishes there. A descriptor that
carries a new channel flips the active bank at its apply symbol. The old bank
drains until the scheduler, its last reader, has dispatched every vector
tagged with it. Uploads are never held behind data that could only free
their own bank, so the input cannot deadlock.

Memories
========

Arrays over 4,096 bits sit behind the RAM wrappers, which map them to the
ASAP7 fakeram macros (one read-write port, no write mask) or fakeregfile
macros (one read and one write port). The memories are listed in the
following table.

==============  ==================================  ======================================
Memory          Organization                        Access
==============  ==================================  ======================================
Q^H banks       2 x 4,096 words x 512 bits          rotation reads a row pair per cycle,
                (4 Mbit)                            QRD writes the other bank
R record banks  2 x 1,024 records of 1,496 bits     scheduler reads one record per
                (``sit_rrec_t``)                    dispatch, QRD writes the other bank
vector queue    1,024 rotated vectors of about      one write per 4 cycles, one read per
                480 bits with tags                  dispatch
ROB             256 beats                           one write per LLR beat, one read per slot
==============  ==================================  ======================================

Eight streams
=============

Release 2.0 detects up to eight streams in one build. Every invariant and
rate of the four-stream block of release 1.0 holds for every stream count,
and traffic and descriptors of at most four streams keep the formats,
timing constants and figures of release 1.0.

Output and tree bits
--------------------

The output beat keeps its 48 LLRs. Up to four streams, stream k owns bytes
12k to 12k + 11 and every modulation is allowed. From five to eight streams
it owns bytes 6k to 6k + 5, and the commit check allows at most 64-QAM.
Eight streams of 64-QAM carry exactly 48 bits, so the beat, the reorder
buffer, the LLR unit and the 48 counter-hypothesis metrics of a context
keep their size. An engine indexes its metrics by level and label bit, six
bits per level up to eight levels and three bits per level up to sixteen,
and its threshold unit masks follow the same mapping. Beyond four streams a
result beat carries the metrics of two streams instead of one.

Changes from release 1.0
------------------------

The changes of each unit against release 1.0 are listed in the following
table. ``sit_reorder`` and ``sit_mon`` are those of release 1.0.

============  ==========================================================  ===========================
Unit          Change                                                      Rate
============  ==========================================================  ===========================
sit_ingress   17-bit ``s_axis_tuser`` with the high column bit in bit     one beat per cycle
              16, matrices of four or eight columns after the stream
              count taken at the upload's first beat, a channel FIFO of
              two eight-column matrices, the bank shape check
sit_qrd       sorted MMSE QR of 8x8 H (the augmented system is 16x8),     a matrix of at most four
              eight Q^H rows, 8x8 R, eight reciprocals, a permutation     streams per 24 cycles, an
              of eight                                                    8x8 matrix per 32 cycles
sit_chmem     Q^H read as a row pair of 512 bits, 8x8 R records, the      two Q^H rows per cycle
              shape of each bank's upload
sit_rot       sixteen complex multipliers                                 one vector per 4 cycles
sit_sched     prepare for 16 levels and 28 complex coefficients, a        one dispatch per 2 cycles
              first-leaf reserve of 2 N_s passes per vector               at peak
sit_tse       16 levels with their buffers and stores, both bit           one pass per cycle
              mappings, still four stages and four contexts
sit_llr       eight multipliers, both byte layouts, the permutation       one vector per 4 cycles
              undo over eight streams
sit_regs      a 4-bit stream count, modulation and noise variance of      one APB access per 2 cycles
              streams 4 to 7 in registers of their own, PARAMS2, eight
              derivation units, the commit check of code 10
============  ==========================================================  ===========================

Every count sized for the release-1.0 maxima is widened for sixteen levels,
eight streams and a first-leaf reserve of 16,384 passes (15 bits). With
L = 2 N_s = 16 the latest dispatch lies L_leaf(16) = 80 cycles before the
stop deadline. L_tail stays 40, because a result keeps its four beats and
its path to the reorder buffer. The registers added in release 2.0 sit at
offsets that release 1.0 leaves unmapped, so every release-1.0 register
keeps its offset and format.

Bank shape
----------

The records of a bank are meaningful only for the stream and antenna
counts they were decomposed with. Each bank therefore records both at the
first beat of its upload, and every vector of a symbol whose descriptor has
other counts than its bank gets an erasure with the channel-not-ready
error. This also closes the release-1.0 case of a descriptor that changes
the stream count without a new channel.

Size and closure
----------------

The engines hold most of the area, and their level stores grow with the
square of the level count. One context holds about 21,400 bits of state at
16 levels against 8,100 at 8. The sixteen-level engine synthesized alone
has 515,925 cells and 99,628 registers, 2.33 times the cells of the
release-1.0 engine against a budget of 2.5 (``make synth
SYNTH_UNITS=sit_tse``). The whole design has 9,536,344 cells with the
engine kept as one block (``make synth SYNTH_UNITS=sit_top
SYNTH_KEEP=sit_tse``). Measured Results, sections Units alone and Whole
design, give the slack of both. A flat synthesis of the whole design would
need more memory than the project's machines have, so the flow is
hierarchical. The engine is synthesized once at 1,876 ps and kept
as one block when the whole design is synthesized and timed. The sixteen
levels widen exactly the engine paths that limited release 1.0 (the node
select, the store reads, the coefficient choice, the lowest-valid-level
encoder and the threshold maxima). A fifth stage would break one pass per
cycle with four contexts, so the node choice leaves stage 1 and each
level's coefficients are arranged at load.

K-best mode
===========

A descriptor whose depth-first search runs out of budget, such as 8x8
64-QAM, can select the K-best search instead (budget policy 3). A K-best
search keeps the K best partial paths at each tree level, so its work and
its latency are fixed by K and the build, never by the channel or the SNR.
It runs in ``sit_kbest`` beside the engines. Every invariant of the block
holds in this mode too, and depth-first traffic keeps the formats, timing
and figures of release 2.0.

Search
------

The tree, its levels, the PED arithmetic and the bit mappings are those of
the engine, so a path has the same metric in both searches. At each level
the children of the survivors are merged in 16 turns from a frontier that
holds the next child of every parent in Schnorr-Euchner order, and the
first K chosen survive. The hard decision is the best leaf of the list, and
the counter-hypothesis metrics are those of the engine's leaf rule over the
list, with the same clamp. With K at least the number of leaves the list
holds every leaf, and every beat equals that of the depth-first search with
an unlimited budget.

Lanes
-----

The unit holds three lanes in the default build and one in the reduced
build. A lane is a chain of 16 level stages, and a tree of fewer levels
passes the top stages with the root as its single survivor, so the latency
does not depend on the level count. The work of each stage is listed in the
following table.

==============  =============================================================
Part            Work
==============  =============================================================
select loop     minimum of 16 frontier PEDs, next child's residual, square
                and PED add, spread over the four cycles of a turn
interleave      four vectors per stage, one turn every fourth cycle each, 16
                turns per vector whatever K is
fill path       children residual and center of each emitted survivor from
                its path and one row of coefficients, first child and its
                PED
first children  a store per slot, from which the slot's frontier is copied
                in the cycle before its turn 0
frontier        16 PEDs with their enumerator state per slot, in flops,
                because every turn reads all of them
boundary RAM    1R1W register file of 8 vectors by 16 survivors between two
                stages, one write and one read per cycle
lane constants  one single-port RAM per stream row, one write per load and
                two reads per 16-cycle frame on fixed phases
leaf unit       leaf rule over the list, 48 metrics in both bit mappings,
                the clamp, the engine's four-beat result
==============  =============================================================

A stage takes a new vector every 16 cycles and holds it for 64 cycles of
turns plus the fill path. Vectors enter stage 0 on a 16-cycle frame, whose
slot number gives each of the four interleaved vectors its own phase, and
the stages follow each other at a period of 80 cycles. The lane rate is one
vector per 16 cycles, so three lanes take a vector every 5.3 cycles, enough
for 1,024 vectors at C = 6. A commit of a K-best descriptor with a cadence
below the rate of the build's lanes is rejected.

Dispatch and timing
-------------------

Every K-best vector is loaded into a lane exactly at :math:`t_{kb} =
t_{stop} - L_{KB}`, with :math:`L_{KB} = 1{,}344` the fixed latency of a
lane, and its result is offered exactly at its stop deadline. Loading as
early as the ROB window allows would let a result wait for the LLR unit
behind the results of older depth-first vectors for an unbounded time, and
a lane that cannot stall would then need a result queue. Loaded at
:math:`t_{kb}`, a K-best result meets the LLR unit like an engine result
stopped at its deadline, the existing bound of L_tail covers it, and a
lane offers one result at a time. The ROB window no longer gates a K-best
load, because its result is written just before its slot.

Consecutive K-best loads are at least C ≥ 6 cycles apart, so with three
lanes the lane loaded three loads earlier is free again (18 ≥ 16 cycles),
and the lowest free lane always exists. A K-best head waits at the head of
the queue until its load cycle. An erased vector leaves the head at once
into an erasure queue of 128 entries, which sends each erasure result when
the reorder buffer's window reaches its slot and the erasure port is free.
An erased K-best vector, whose slot lies beyond that window when it is
decided in the reduced configuration, and a late depth-first vector whose
erasure waits behind older engine results, therefore never hold back the
K-best heads behind them. In-order dispatch could still erase a
K-best symbol behind a depth-first head that is waiting for a context, so the
admission rules gain a K-best order row: the first latest dispatch time of
a symbol is at least the last one of the previous symbol plus its cadence,
whenever either of the two symbols is K-best. A change from depth-first to
K-best therefore costs an input gap of about :math:`L_{KB} - L_{leaf}`
once.

K-best vectors charge no pool and get no stop pulse. A K-best descriptor
needs D of at least :math:`L_{KB} + 160` cycles, which the commit check
enforces.
