Dispatch
--------

The dispatch unit (``sit_sched``) receives rotated vectors from the rotation
unit, keeps them in a queue in arrival order, prepares the search context of
each one from its R record and its descriptor, and hands the queue head to a
free engine context, or, for a descriptor with the K-best policy, to a free
lane of ``sit_kbest`` at the vector's K-best dispatch time. A head that
cannot be searched leaves into an erasure queue, which sends its erasure
result on the unit's own result port when the reorder buffer can take it. The unit also issues the deadline stop of
every context that is still busy when its vector's stop time comes, and it
keeps the pass budget of every symbol that uses the pooled policy.

The unit holds the following storage.

==========================  ==================================  ====================
Store                       Size                                Implementation
==========================  ==================================  ====================
vector queue                QUEUE_DEPTH rotated vectors         1R1W RAM
prepare pipeline            6 register stages                   flops
head buffer                 4 prepared contexts                 flop FIFO
erasure queue               128 erasures (tag and kind)         flop FIFO
stop times                  one per engine context              flops
budget pools                2 pools, 4-stage adder trees        flops
pool state per context      pool, member, no-leaf, stop sent    flops
yield state                 flag Y, pending pulse and context   flops
==========================  ==================================  ====================

Ports
~~~~~

The ports are listed in the following table. The engine arrays have
``NUM_ENGINES`` by ``NUM_CONTEXTS`` entries, and context x is context
x mod ``NUM_CONTEXTS`` of engine x div ``NUM_CONTEXTS``.

========================  =========  ================================================
Port                      Direction  Description
========================  =========  ================================================
cycle_i                   in         cycle counter
applied_desc_i            in         both applied descriptors with derived values
sym_valid_i, sym_i        in         symbol admission, loads a budget pool
vec_valid_i               in         rotated vector valid
vec_ready_o               out        rotated vector ready
vec_i                     in         rotated vector and its tag
rrec_rd_en_o              out        R-record read request
rrec_rd_bank_o            out        bank of the read
rrec_rd_sc_o              out        subcarrier of the read
rrec_rd_data_i            in         R record, one cycle after the request
rrec_rd_sc_valid_i        in         subcarrier valid bit, with the record
vec_dec_valid_o           out        a vector has left the queue
vec_dec_bank_o            out        bank of that vector
slot_ptr_i                in         oldest slot whose time has not come
load_valid_o              out        context load, high in the dispatch cycle
load_engine_o             out        engine of the load
load_ctx_o                out        context of the load within its engine
load_o                    out        prepared context
kb_load_valid_o           out        lane load, high in the dispatch cycle
kb_load_lane_o            out        lane of the load
kb_lane_free_i            in         lane can take a load in the next cycle
stop_o                    out        stop pulse per context (deadline, budget)
ctx_free_i                in         context idle
pass_valid_i, pass_ctx_i  in         pass issue per engine, charged to a pool
first_leaf_i              in         first leaf per context, lowers a reserve
yield_valid_i             in         per engine, its oldest busy context can yield
yield_ctx_i               in         per engine, that context
ers_valid_o               out        erasure result valid
ers_ready_i               in         erasure result ready
ers_o                     out        erasure result beat
ers_next_valid_o          out        an erasure waits behind the port's result
ers_next_slot_o           out        slot of that erasure
events_o                  out        late_dispatch, chan_not_ready, deadline_stop,
                                     pool_exhausted
========================  =========  ================================================

Prepare arithmetic
~~~~~~~~~~~~~~~~~~

All quantities below are integer codes in the formats of the number format
table, and every product is formed exactly before it is rounded. Two
operators are used. :math:`\mathrm{rnd}_s(x) = \mathrm{sgn}(x)\,\lfloor
(|x| + 2^{s-1}) / 2^s \rfloor` rounds to nearest with ties away from zero,
and :math:`\mathrm{sat}_W` clamps to the range of a W-bit two's complement
code (or of a W-bit unsigned code for g).

Let :math:`N_s` be ``n_streams`` of the vector's applied descriptor
(``applied_desc_i[tag.desc_slot]``) and :math:`\pi_k` be ``perm[k]`` of its
R record. Sorted stream k uses
the modulation :math:`m_k` of input stream :math:`\pi_k`, with the package
constants :math:`K_k` = ``k_mod`` (Q0.16) and :math:`V_k` = ``inv_k_mod``
(Q6.10). Sorted stream k is used when :math:`k < N_s`, and pair p = (k, j), with p
the pair index of the R record (Sorted MMSE QR decomposition, section
Result record), is used when :math:`j < N_s`. The load fields of a used stream or pair are computed as in
the following table, and those of an unused stream, pair or level are zero.

===================  ================================================================  ========
Field                Value                                                             Format
===================  ================================================================  ========
g[k]                 :math:`\min(2^{22}-1,\ \mathrm{rnd}_{14}(r_{kk} K_k))`            G
a[p][c]              :math:`\mathrm{sat}_{24}(\mathrm{rnd}_{14}(R_{p,c} K_j))`         A
s_k (internal)       :math:`\mathit{inv\_r}_k \cdot V_k`, exact, 22 fraction bits      40 bits
a_norm[p][c]         :math:`\mathrm{sat}_{24}(\mathrm{rnd}_{28}(a[p][c]\, s_k))`       AN
resid[2k+1]          :math:`\mathrm{Re}\,\tilde y_k`                                   Z
resid[2k]            :math:`\mathrm{Im}\,\tilde y_k`                                   Z
center[l]            :math:`\mathrm{sat}_{20}(\mathrm{rnd}_{28}(\mathit{resid}[l]\,
                     s_{\lfloor l/2 \rfloor}))`                                         CTR
pam_bits[2k+1]       ``pam_bits_i`` of :math:`m_k`                                     3 bits
pam_bits[2k]         ``pam_bits_q`` of :math:`m_k`                                     3 bits
n_levels             :math:`2 N_s`                                                     5 bits
===================  ================================================================  ========

Here c is 0 for the real part and 1 for the imaginary part, and
:math:`R_{p,c}` is ``r_off[p][c]`` of the R record. The normalized
coefficient is thus :math:`a_p / g_k` formed as :math:`a_p \cdot
(\mathit{inv\_r}_k \cdot 1/K_k)`, with the rounded :math:`a_p` and the exact
inner product, so it is rounded twice in total (once in a, once at the end).
The center is rounded once.

The remaining load fields are copied or selected as in the following table.

===================  ======================================================================
Field                Value
===================  ======================================================================
soft_en              ``soft_en`` of the descriptor
clip_metric[k]       derived ``clip_metric`` of input stream :math:`\pi_k` for a used sorted
                     stream k, zero otherwise
cap_en               1 when the budget policy is cap or pooled, otherwise 0
cap                  ``budget_cap`` of the descriptor
kb_k                 ``kbest_k`` of the descriptor
perm                 ``perm`` of the R record
tag                  the vector's tag, unchanged
===================  ======================================================================

The per-vector cap therefore applies under both the cap and the pooled
policy, and a vector under the pooled policy is also charged to the pool of
its symbol (see Budget pools).

Every vector also carries two times, computed from its tag.

===================  ======================================================
Time                 Value (modulo :math:`2^{32}`)
===================  ======================================================
t_stop               :math:`t_{slot} - 40`
t_disp               :math:`t_{stop} - 16 - 8 N_s`
t_kb                 :math:`t_{stop} - 1{,}344`
===================  ======================================================

A vector is a K-best vector when the budget policy of its descriptor is
K-best. Its latest dispatch time is t_kb, and t_disp plays no part for it.

A vector is marked for a channel erasure when ``tag.chan_bad`` is set, or
when the subcarrier valid bit returned with its R record is clear. No R
record is read for a vector whose ``tag.chan_bad`` is set.

The descriptor is sampled two cycles after the queue read (below). A
descriptor slot is rewritten only after the last slot of every symbol that
used it has passed, so a vector that samples a rewritten slot is already
past its latest dispatch time for any :math:`N_s`. It is erased, as late
unless it is a channel erasure.

Queue and prepare timing
~~~~~~~~~~~~~~~~~~~~~~~~

The queue holds ``QUEUE_DEPTH`` vectors. Two counters describe the unit's
state, the queue count Q (vectors written and not yet read) and the
occupancy P (vectors read from the queue that have not yet left the head).
Both are zero after reset. ``vec_ready_o`` is high in a cycle exactly when
Q is below ``QUEUE_DEPTH`` in that cycle.

A vector accepted in cycle w is written into the queue at the end of cycle w
and counts in Q from cycle w + 1. The queue is read in order, one vector in
a cycle t when Q(t) > 0 and P(t) < 4. The read vector leaves Q and enters P
at the end of cycle t. The steps of a vector read in cycle r are listed in
the following table.

=========  ===================================================================
Cycle      Step
=========  ===================================================================
r          queue read
r + 2      R-record request (``rrec_rd_en_o``), descriptor sampled, t_stop
r + 3      R record and valid bit received, modulation selected, t_disp
           and t_kb
r + 4      g, a and s_k products
r + 5      g and a rounded
r + 6      a_norm and center products
r + 7      a_norm and center rounded, written into the head buffer
r + 8      first cycle in which the vector can be decided at the head
=========  ===================================================================

With an empty queue and P < 4, a vector accepted in cycle w is therefore
read in cycle w + 1, first decided in cycle w + 9, and loaded or presented
on the erasure port from cycle w + 10. Because P counts the vectors in the
pipeline as well as those in the head buffer, the buffer never overflows,
and after a stall the queue delivers up to four heads in every nine cycles.

Each pipeline stage holds one multiplier or one carry-propagate adder on its
path. The decision cycle holds the 32-bit subtraction of the late test, in
parallel with the slot-gate subtraction, the search for the lowest free
context, the equality test of ``cycle`` against t_kb − 1 and the search for
the lowest free lane. ``load_o`` is a copy of the head that is taken in every cycle in
which the head buffer is not empty, so only ``load_valid_o``, the context
number and the erasure head wait on the decision.

Dispatch rules
~~~~~~~~~~~~~~

The head is the oldest prepared vector in the head buffer. It is decided in
the first cycle d, at or after cycle r + 8 of its read and after the cycle in
which the previous head left, in which the rule of the following table for
its case holds. The rows are tried from the top, and a head leaves in its
decision cycle d (P drops by one at the end of d).

======================  ==================================================  =======================
Case at cycle d         Condition for leaving in cycle d                    Result
======================  ==================================================  =======================
channel erasure         erasure queue not full                              erasure, chan_bad = 1
late                    erasure queue not full                              erasure, late = 1
dispatch                gate open, a context free, no load in cycle d       load
K-best dispatch         cycle(d) = t_kb − 1, a lane free                    lane load
======================  ==================================================  =======================

A head is late when cycle(d) ≥ t_disp, or cycle(d) ≥ t_kb for a K-best
vector, compared as signed numbers modulo :math:`2^{32}`. The dispatch case
applies to every other engine-bound head, and the K-best dispatch case to
every other K-best head. A K-best head therefore waits at the head, holding
the heads behind it, until the cycle before its t_kb, and leaves then if a
lane is free. If no lane is free in that cycle, the head is late in the next
one. The slot gate plays no part in a lane load, because the result reaches
the reorder buffer just before its slot whatever the cadence, and a lane
load does not wait for a cycle without a load.

The terms are defined as follows.

* The slot gate of a slot is open in a cycle when :math:`\mathit{slot} -
  \mathit{slot\_ptr}`, taken as a signed 16-bit number, is below
  ``ROB_DEPTH - ROB_SLACK``, with ``slot_ptr_i`` sampled in that cycle. The
  difference is signed so that a vector whose slot has already come is
  released as a late erasure instead of blocking the queue. The reorder
  unit then discards that result as late.
* The erasure queue is full when it holds ``ERS_QUEUE_DEPTH`` = 128
  entries in cycle d. An entry that leaves the queue in cycle d still
  counts.
* A context is free when any bit of ``ctx_free_i`` is high in cycle d. The
  lowest free context index (engine × ``NUM_CONTEXTS`` + context) is taken.
* "No load in cycle d" means ``load_valid_o`` is low in cycle d, so loads are
  at least two cycles apart and the context loaded in cycle d + 1 is seen
  busy at the next decision.
* A lane is free when its bit of ``kb_lane_free_i`` is high in cycle d. The
  lowest free lane is taken.

A load decided in cycle d is presented in cycle d + 1, the dispatch cycle
(``load_valid_o`` high, the engine latching ``load_o`` at the end of the
cycle). A lane load decided in cycle d is presented in cycle d + 1 =
t_kb with ``kb_load_valid_o`` high, ``kb_load_lane_o`` naming the lane and
the same ``load_o``, and ``load_valid_o`` stays low. Because cycle(d) < t_disp, every load happens no later than
t_disp. An erasure decided in cycle d is sent on the erasure port at once
or enters the erasure queue with the vector's tag and its kind (channel or
late), as described under Erasure queue.
``vec_dec_valid_o`` pulses with the vector's bank in cycle d + 1 for every
load, lane load and erasure, and the event of an erasure (``late_dispatch`` or
``chan_not_ready``) is high in the same cycle.

A channel erasure takes precedence over a late erasure, so a vector never
raises both events. A head that waits for a closed gate, a busy context, its
t_kb or room in the erasure queue keeps its place and blocks the heads
behind it. A head never waits for the erasure port.

Erasure queue
~~~~~~~~~~~~~

The erasure queue holds up to ``ERS_QUEUE_DEPTH`` = 128 decided erasures in
decision order, in both builds, and is empty after reset. In cycle u the
erasure port sends the oldest entry of the queue, or, when the queue is
empty in u, the erasure decided in u, if both of the following hold in u.

* The slot gate of the erasure's slot is open.
* The erasure port is free, that is ``ers_valid_o`` is low, or beat 3 of
  the port's result transfers in u.

A sent entry leaves the queue at the end of u, and a sent erasure decided in
u never enters it. An erasure decided in u that is not sent enters the
queue at the end of u. The result presents beat 0 in cycle u + 1 and each
further beat in the cycle after the previous one transferred. An erasure
that finds the queue empty, its gate open and the port free is thus
presented in the cycle after its decision, as a head that leaves at once.

``ers_next_valid_o`` is high in cycle u + 1 when ``ers_valid_o`` is high in
u and the erasure that the port would send next has its gate open in u, that
is the oldest entry of the queue, or, with the queue empty in u, an erasure
decided in u. ``ers_next_slot_o`` then holds that erasure's slot. The LLR
unit can grant this erasure in the cycle in which beat 3 of the port's
result transfers, which is the cycle in which the erasure is sent (Output,
section Result arbitration). Erasures that wait behind each other therefore
leave at one per four cycles, the rate at which vectors arrive at the
shortest cadence.

The queue keeps an erasure away from the heads behind it. Two kinds of
entries wait in it. An entry whose gate is closed waits for its slot to come
within ``ROB_DEPTH - ROB_SLACK`` slots. A K-best head is decided about
:math:`L_{KB} + L_{tail}` = 1,384 cycles before its slot, which is more
slots ahead than the gate opens in the reduced configuration (48 slots, 768
cycles at C = 16), so an erased K-best vector waits there while the K-best
heads behind it are loaded at their t_kb. With two symbols of at most 64
vectors in flight, at most 80 entries of the reduced configuration wait
for their gate. In the default configuration the gate opens 240 slots (at
least 1,440 cycles) ahead, so a K-best head never waits behind entries
whose gate is closed.

An entry whose gate is open waits for the erasure port, which older results
can hold, because the LLR unit grants the oldest slot first. Erasures are
sent from their gate on, while lane and engine results are offered at their
stop deadlines, so a run of erasures can meet a run of older results. At a
cadence C the two runs offer up to 2/C results per cycle against the LLR
unit's one per four cycles, for at most the :math:`L_{KB}` = 1,344 cycles
between a lane load and its result, so at most :math:`1{,}344 \cdot (2/C -
1/4)` erasures wait for the port: 112 at C = 6 and 48 at C = 7 with three
lanes, and none with the reduced configuration's one lane at C ≥ 16. Late
depth-first erasures are sent from their t_disp while engine results are
offered at their t_stop, at most 80 cycles apart, so at C = 4 at most 20 of
them wait for the port. A late depth-first head therefore leaves at its
decision even while older engine results hold the port, and the K-best
symbol that follows finds the head free at its first t_kb.

These bounds are below the depth of 128. When the queue is full, the head
waits as any other head does.

Erasure results
~~~~~~~~~~~~~~~

An erasure result is four beats with beat numbers 0 to 3 and the head fields
of the following table. ``cbar`` is zero on every beat.

==================  =========================================================
Head field          Value
==================  =========================================================
tag                 the vector's tag
perm                identity (``perm[k]`` = k)
ml_idx              0
lambda_ml           0
passes              0
erasure             1
chan_bad            1 for a channel erasure, otherwise 0
late                1 for a late erasure, otherwise 0
no_leaf             0
deadline_stop       0
budget_stop         0
==================  =========================================================

Deadline stops
~~~~~~~~~~~~~~

The deadline stop of a vector is a one-cycle pulse on
``stop_o[e][c].deadline`` of its context in the cycle in which ``cycle``
equals the vector's t_stop. It is issued only if ``ctx_free_i`` of the
context stays low from the cycle after the dispatch cycle through cycle
t_stop, which is the case unless the vector's last result beat transferred
before cycle t_stop. A stop is never issued twice for one vector and never
to a free context. The budget pulses on ``stop_o[e][c].budget`` are
described under Budget pools.

The unit keeps the stop time of every context and a flag that is set in the
dispatch cycle and cleared by the stop or by a high ``ctx_free_i``. Each
context has its own equality comparator against ``cycle``. Contexts finish
in any order, and a single comparator walking the vectors in dispatch order
would have to hold an entry for every finished vector until its turn came.
A lane load gets no stop, because a lane ends every search at a fixed
time.
The ``deadline_stop`` event is high in the cycle of every stop.

Every load precedes its t_stop by at least :math:`16 + 8 N_s` cycles, so the
stop always falls in a cycle in which the context holds that vector.

Budget pools
~~~~~~~~~~~~

A symbol under the pooled policy shares one budget of passes among all its
vectors. The unit holds two pools, because at most two symbols are in flight,
and the pool of a vector is the one named by ``tag.pool_sel``. A pool is
charged one unit for every pass of a context that holds one of its vectors.
It keeps a reserve of one pass per tree level for every vector of the symbol
that has not yet reached its first leaf, counted over the whole symbol from
its slot base, so vectors that have not yet been dispatched are reserved as
well. Once the remainder of the pool falls to its reserve, every context of
the symbol gets a budget stop. The engine obeys the stop only after its first
leaf, so a context without a leaf goes on to its first leaf on the passes
that its reserve holds for it.

Each pool holds the registers of the following table. All of them are zero
after reset.

===========  =====  =============================================================
Register     Width  Contents
===========  =====  =============================================================
active       1      the symbol of the pool uses the pooled policy
streams      4      :math:`N_s` of that symbol
symbol       16     index of that symbol
R            26     remainder, passes left, two's complement
V            15     reserve, :math:`L` passes for every vector without a first leaf
E            1      the pool is exhausted
===========  =====  =============================================================

For every engine context x the unit also keeps the pool ``pool[x]`` of its
vector and three flags: ``member[x]`` (x holds a vector of the current
symbol of that pool), ``noleaf[x]`` (that vector has not yet been released
from the reserve) and ``sent[x]`` (the budget pulse of this load has been
issued). They are zero after reset.

Every rule below names the cycle in which a condition is evaluated, using the
register values of that cycle, and every register changes at the edge that
ends that cycle.

**Pool load.** In a cycle s with ``sym_valid_i`` high, pool p =
``sym_i.pool_sel`` is loaded from the applied descriptor
``applied_desc_i[sym_i.desc_slot]`` as listed in the following table. The
other pool is not affected.

=========  ===================================================================
Register   Value after cycle s
=========  ===================================================================
active     1 when ``budget_policy`` is pooled, otherwise 0
streams    ``n_streams``
symbol     ``sym_i.sym_idx``
R          ``pool_size``
V          :math:`2 N_s \cdot` ``sym_i.n_vec``
E          0
=========  ===================================================================

The largest reserve is 16,384 passes (eight streams and 1,024 vectors), and
V holds it in 15 bits.

At the same edge ``member[x]`` and ``noleaf[x]`` are cleared for every
context x with ``pool[x]`` = p that is not loaded in cycle s, and every charge
and release of pool p whose event cycle is s or earlier is discarded, even if
it has not yet reached R or V.

**Context load.** At the end of the dispatch cycle of context x
(``load_valid_o`` high for x), ``pool[x]`` is set to ``load_o.tag.pool_sel``,
``member[x]`` and ``noleaf[x]`` are set and ``sent[x]`` is cleared. In every
other cycle in which ``ctx_free_i[x]`` is high, ``member[x]`` and
``noleaf[x]`` are cleared.

**Charges.** In cycle t, engine e charges one pass to pool p when
``pass_valid_i[e]`` is high and context x = e × ``NUM_CONTEXTS`` +
``pass_ctx_i[e]`` has ``member[x]`` set and ``pool[x]`` = p. Let
:math:`c_p(t)` be the number of such passes, at most ``NUM_ENGINES``.

**Releases.** In cycle t, pool p has one release for each of the following
events. Let :math:`r_p(t)` be their number.

* A context x with ``noleaf[x]`` set and ``pool[x]`` = p has
  ``first_leaf_i[x]`` high (its first leaf) or ``ctx_free_i[x]`` high (its
  search ended without a leaf and the context was freed). ``noleaf[x]`` is
  cleared at the end of t, so every load releases at most once.
* The erasure of a vector with ``tag.pool_sel`` = p was decided in cycle
  t − 1 (``vec_dec_valid_o`` with ``late_dispatch`` or ``chan_not_ready``
  high in t), and its ``tag.sym_idx`` equals the register symbol of pool p
  in cycle t. A vector of an older symbol of the same pool therefore never
  lowers the reserve of the newer one.

Searches that end with a leaf, by a stop or naturally, have already been
released at their first leaf. A vector that never reaches the unit (a
missing vector) keeps its share of the reserve until the pool is loaded
again.

**Charge and release lag.** The charges and releases of cycle t pass through
a four-stage adder tree (the masks, sums over groups of four, the totals, and
the update). At the edge that ends cycle t + 3, unless pool p is loaded in
one of the cycles t to t + 3,

.. math::

   R_p \leftarrow R_p - c_p(t), \qquad V_p \leftarrow V_p - 2 N_s\, r_p(t),

with :math:`N_s` the register streams of pool p. A pass or a release of
cycle t is thus seen by the compare from cycle t + 4 on. R and V are only
read while the pool is active, and V never drops below zero, because a
pool has at most ``n_vec`` releases per load.

**Exhaustion.** In cycle u, pool p becomes exhausted when it is active, E is
clear, :math:`R_p \le V_p` (R taken as signed) and ``sym_valid_i`` does not
load pool p in cycle u. E is then set at the end of u and stays set until
the next load of the pool. A pool whose remainder equals its reserve is
therefore already exhausted.

**Budget stop.** In cycle u, context x is hit when ``member[x]`` is set, E of
pool ``pool[x]`` is set and ``sent[x]`` is clear. ``sent[x]`` is then set at
the end of u, and ``stop_o[e][c].budget`` of the context is high for one
cycle in u + 1, unless ``ctx_free_i[x]`` is high in u + 1, in which case no
pulse is issued. Every context that is a member of a pool that becomes
exhausted in cycle u is thus pulsed in cycle u + 2, and a context loaded in dispatch cycle
:math:`t_L` into an exhausted pool is pulsed in cycle :math:`t_L + 2`. A load
gets at most one budget pulse. A pass issued in cycle t reaches the compare
in t + 4, so the earliest budget pulse that it can cause is in cycle t + 6.

After exhaustion a pool is charged only by passes already in flight and by
contexts without a leaf. The first leaf of a search takes exactly L passes,
the share that its release returns, so such a context lowers R − V only
until its release is counted. R − V of an active pool therefore never falls
below :math:`-(7 n_e - 1 + 16 n_e n_c)`, with :math:`n_e` = ``NUM_ENGINES``
and :math:`n_c` = ``NUM_CONTEXTS`` (−1,135 in the default build). The terms
are the overshoot of the update that exhausts the pool (:math:`n_e - 1`), six
cycles of passes from the
compare to the first slot cycle that obeys the pulse, and up to L ≤ 16
passes of every context still on its way to its first leaf.

Under the cap, unlimited and K-best policies the pool of the symbol is
inactive, it is never exhausted and no budget pulse is issued for its
vectors. A K-best vector is never a member of a pool, so it charges no pass
and holds no reserve.

Yield stops
~~~~~~~~~~~

A soft search in phase 2 already holds the ML leaf, and its further passes
only refine the counter-hypothesis metrics. Under the pooled policy such a
search gives way to a waiting vector. When the head could be loaded but for
the lack of a free context, the unit stops one search in phase 2 with a
budget pulse, and the head takes the context that this frees. A vector
whose hard-mode search is long therefore gets the passes of the window that
D and the reorder buffer allow, instead of an equal share of the contexts.

The unit keeps one flag Y, zero after reset. In cycle u the unit yields
when all of the following hold:

* the head is an engine-bound head in the dispatch case, its gate is open
  and cycle(u) < t_disp, so it would leave in u if a context were free (a
  K-best head never causes a yield),
* every bit of ``ctx_free_i`` is low in u,
* Y is clear in u,
* some engine e has ``yield_valid_i[e]`` high in u, and context x = e ×
  ``NUM_CONTEXTS`` + ``yield_ctx_i[e]`` has ``member[x]`` set, E of pool
  ``pool[x]`` clear, pool ``pool[x]`` active and ``sent[x]`` clear.

The lowest such engine e is taken. ``stop_o[e][c].budget`` of its context
is high for one cycle in u + 1, ``sent[x]`` is set at the end of u, and Y
is set at the end of u. Y is cleared at the end of every cycle in which a
head leaves, so every head gives rise to at most one yield, and no yield is
issued for a head that has already been decided. A context freed by a yield
goes to the head that waits when it frees, which need not be the head that
caused the yield.

A search that has not ended by the cycle of the pulse ends at the first
slot cycle after it, with ``budget_stop`` set, so the LLR unit treats it as
any other early stop and the vector keeps the ML decision. A search that
ends naturally in the cycle of the yield or of the pulse keeps
``budget_stop`` clear. A yield changes neither R nor V, because the context
already holds its first leaf. Its result is counted as a budget stop, so
POOL_EXHAUSTED, not BUDGET, tells that a pool was too small.

Events
~~~~~~

The unit drives four fields of ``events_o`` and keeps the others zero, as
listed in the following table.

=================  ==================================================
Event              Raised (one cycle each)
=================  ==================================================
late_dispatch      in the cycle after a late erasure is decided
chan_not_ready     in the cycle after a channel erasure is decided
deadline_stop      in the cycle of every deadline stop
pool_exhausted     in the cycle after a pool becomes exhausted, once for
                   both pools when they become exhausted in the same cycle
=================  ==================================================
