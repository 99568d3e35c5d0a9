Tree search (sit_tse)
---------------------

Each search engine runs a depth-first single-tree search with Schnorr-Euchner
enumeration of up to 16 levels for up to four vectors at a time, one per
context. The contexts
share a four-stage pass pipeline and take turns, so the engine completes one
pass per cycle and each context one pass every four cycles. In hard mode the
engine returns the leaf of smallest metric. In soft mode (``soft_en`` of the
load) it also returns, for every bit of the tree, the smallest metric of a
leaf whose label differs from the best leaf in that bit, clamped at the
stream's clip radius. These counter-hypothesis metrics also prune the
second phase of the search. A soft search first runs the hard-mode search
to its end and then searches the tree again for the counter-hypotheses, so
a soft search that is stopped early has found the ML leaf whenever its
hard-mode search would have finished in the same passes.

Every rule in this section is exact. A model that follows it reproduces every
pass count, every result field and every cycle of the engine.

Ports
~~~~~

The ports of ``sit_tse`` are listed in the following table. C is
``CFG.NUM_CONTEXTS``, which must not exceed four.

================  =======  =========  ===========================================
Port              Width    Direction  Description
================  =======  =========  ===========================================
clk               1        in         clock
rst_n             1        in         asynchronous reset, active low
cycle_i           32       in         free-running cycle counter
load_valid_i      1        in         context load, one cycle
load_ctx_i        2        in         context to load
load_i            load_t   in         search problem and vector tag
labels_i          2 x      in         label tables of the two applied
                  labels              descriptors (``sit_labels_t``)
stop_i            2C       in         stop pulses per context (deadline, budget)
ctx_free_o        C        out        context idle
pass_valid_o      1        out        a pass issues in this cycle
pass_ctx_o        2        out        context of that pass
first_leaf_o      C        out        first leaf recorded, one cycle
yield_valid_o     1        out        the oldest busy context can yield
yield_ctx_o       2        out        that context
res_valid_o       1        out        result beat valid
res_ready_i       1        in         result beat ready
res_o             res_t    out        result beat
================  =======  =========  ===========================================

Tree and metric
~~~~~~~~~~~~~~~

The tree has :math:`L` = ``n_levels`` :math:`= 2 N_s` levels, 2 to 16,
numbered 0 to :math:`L-1`. Level :math:`2k+1` is the I axis and level :math:`2k` the Q axis
of sorted stream k, and :math:`k(l) = \lfloor l/2 \rfloor` is the stream of
level l. The search starts above level :math:`L-1` and ends at level 0,
whose nodes are the leaves.

Level l has :math:`M_l = 2^{p_l}` points, where :math:`p_l` =
``pam_bits[l]``. Point index i runs from 0 to :math:`M_l - 1` and stands for
the lattice point :math:`s = 2i - (M_l - 1)`. For :math:`p_l = 0` the level
has the single point 0 (the BPSK Q axis), and it is still searched like any
other level.

Every node of the tree carries a vector of residuals :math:`z_m` (Z format,
16 fraction bits) and centers :math:`c_m` (CTR format, 10 fraction bits) for
the levels below it. The root carries ``resid`` and ``center`` from the load.
All values below are the raw two's complement integers of their formats.

The increment of point s at level l, with parent residual :math:`z_l` and
:math:`g = g_{k(l)}` (``g[k]``, 16 fraction bits), is

.. math::

   d = z_l - g\,s, \qquad e = \min(\lfloor d^2 / 2^{12} \rfloor,\
   \mathrm{PED_{MAX}})

with d exact (no rounding, no saturation), and the PED of the node is
:math:`T = \min(T_{parent} + e, \mathrm{PED_{MAX}})`, where
:math:`\mathrm{PED_{MAX}} = 2^{40}-1` and the root has :math:`T = 0`. PEDs
have 20 fraction bits.

A node at level j with point :math:`s_j` passes to its children the parent's
vector with every level m of a lower stream, :math:`k(m) < k(j)`, updated.
Levels of the same or a higher stream are copied unchanged. The pair index
p of streams :math:`(k(m), k(j))` is that of the R record (Sorted MMSE QR
decomposition, section Result record). With a taken from ``a[p]`` (16 fraction bits) and ã from
``a_norm[p]`` (10 fraction bits), index 0 being the real and index 1 the
imaginary part, the coefficients u (for z) and v (for c) are given in the
following table.

=============  ==================  ==================
Level j        Level m odd (I)     Level m even (Q)
=============  ==================  ==================
j odd (I)      u = Re a            u = Im a
               v = Re ã            v = Im ã
j even (Q)     u = −Im a           u = Re a
               v = −Im ã           v = Re ã
=============  ==================  ==================

The update is :math:`z_m \leftarrow \mathrm{sat}_{28}(z_m - u\,s_j)` and
:math:`c_m \leftarrow \mathrm{sat}_{20}(c_m - v\,s_j)`, with exact products,
where :math:`\mathrm{sat}_n` clips to the n-bit two's complement range.

Labels and bits
~~~~~~~~~~~~~~~

Every node also carries the label of each point on its path. The label of
point index i at level m is the :math:`p_m`-bit label of point i in the table
of the context's descriptor slot (``labels_i[tag.desc_slot]``), taken from
``label_i`` for an odd m (I axis) and from ``label_q`` for an even m (Q
axis), as described under Bit labels. It is zero for :math:`p_m = 0`. The
tree has 48 bits (m, j), where j is bit j of the label of level m. Two
mappings of the 48 bits are used, as listed in the following table. Bit
(m, j) exists when :math:`m < L` and :math:`j < p_m`. The commit check
keeps every used stream at or below 64-QAM when L is above 8, so every
label bit of a tree has its (m, j).

==========  ===========  ===========  ==========================
Levels L    Level m      Bit j        Flat index of (m, j)
==========  ===========  ===========  ==========================
2 to 8      0 to 7       0 to 5       6m + j
10 to 16    0 to 15      0 to 2       3m + j
==========  ===========  ===========  ==========================

The flat index is the place of the metric among the 48 of a context.

Enumeration
~~~~~~~~~~~

The children of a node at level :math:`l+1` are the points of level l, taken
in Schnorr-Euchner order from that node's :math:`z_l` and :math:`c_l`. Let
:math:`M = M_l` and :math:`g = g_{k(l)}`.

1. Start index: :math:`i_0 = 0` if :math:`M = 1`, otherwise
   :math:`i_0 = \mathrm{clamp}(\lfloor c_l / 2^{11} \rfloor + M/2,\ 0,\
   M-1)`. This is the point :math:`2\lfloor c/2 \rfloor + 1`, the odd
   integer nearest to the center (the upper one for an even center), clamped
   to the constellation. Let :math:`s_0 = 2 i_0 - (M-1)` and :math:`d_0 = z_l
   - g\,s_0`.
2. Correction, one step: if :math:`d_0 > g` and :math:`i_0 < M-1`, the best
   index is :math:`i_B = i_0 + 1`. Otherwise, if :math:`d_0 < -g` and
   :math:`i_0 > 0`, it is :math:`i_B = i_0 - 1`. Otherwise :math:`i_B = i_0`.
3. Direction: up if :math:`d_B = z_l - g\,s_B \ge 0`, down otherwise.
4. Order: :math:`i_B, i_B + \delta, i_B - \delta, i_B + 2\delta, i_B -
   2\delta, \dots` with :math:`\delta = +1` for up and :math:`-1` for down,
   skipping indices outside :math:`[0, M-1]`.

The engine keeps the order as an enumerator state (hi, lo, last), the
highest and lowest index enumerated so far and the side of the last one. The
best child has hi = lo = :math:`i_B` and last = down when the direction is up,
and last = up when it is down. The next point prefers the side opposite to
last. It is hi + 1 (side up) if :math:`hi < M-1` and either the preferred
side is up or :math:`lo = 0`. Otherwise it is lo − 1 (side down) if
:math:`lo > 0`. Otherwise there is no next point. The second child S is the
next point after the best child B.

The children are *ordered* when g = 0, or when both of the following hold
with :math:`s_B = 2 i_B - (M-1)`:

- :math:`i_B = M-1` or :math:`z_l - g\,(s_B + 1) \le 0`,
- :math:`i_B = 0` or :math:`z_l - g\,(s_B - 1) \ge 0`.

Ordered children have :math:`s_B` within one unit of :math:`z_l / g`, or at
the edge of the axis towards it, and the order above is then non-decreasing
in e. The center only proposes the start, so a center that is off by a
spacing or more (a saturated center, or the rounded reciprocal of a tiny
:math:`r_{kk}`) gives unordered children. Unordered children are still all
enumerated, each exactly once, but the order says nothing about their PEDs,
and the pass rules below then judge the remaining siblings by their parent's
PED instead of their own. Every rule that prunes is therefore valid for any
center, and with an unlimited budget the search returns exactly the leaf of
an exhaustive search under the same metric and tie rule.

Context state
~~~~~~~~~~~~~

A context holds the state in the following table. A load sets the radius,
every counter-hypothesis metric and the bound Λ to
:math:`\mathrm{PED_{MAX}}`, clears the leaf, the ML labels, the pass count,
the stop flags and every buffer entry, sets phase 1, keeps the root's
vector and makes the root the forwarded node.

==================  ===========================================================
State               Contents
==================  ===========================================================
radius λ            PED of the best leaf, PED_MAX until the first leaf
best leaf           point index and label of every level, leaf flag
pass count          passes issued since the load, 24 bits, saturating
forwarded node      level, PED, path indices and labels, vector for its
                    children
buffer[l]           one stored node of level l: valid, ordered flag,
                    enumerator state, PED, parent PED, path indices and
                    labels, the parent's residuals of levels 0 to l and
                    centers below l, the node's own vector below l
stop flags          deadline and budget pulses received since the load
λ̄[m][j]             soft mode: counter-hypothesis metric of bit (m, j)
bound Λ             soft mode: pruning bound, set by threshold rounds
phase               soft mode: 1 from the load, 2 from the pass that restarts
                    at the root
root vector         soft mode: ``resid`` and ``center`` of the load, for the
                    pass that starts phase 2
==================  ===========================================================

Path indices are the point indices of the node and of its ancestors. Index
vectors are compared as the unsigned number formed by ``ml_idx`` (level
:math:`L-1` most significant), which is the lexicographic order from the top
level. Unused levels are zero.

A buffer entry stands for its node and every later sibling in the order.
Its key is its own PED when it is ordered and its parent PED when it is
unordered, and every keep or prune decision on the entry compares the key.
An entry inherits the ordered flag of the children set it belongs to, and
keeps it as it steps through the siblings.

Pass
~~~~

A pass expands one node X at level :math:`l+1`. X is the forwarded node if
there is one, or else the valid buffer entry of the lowest level, or else,
in phase 1 of a soft search, the root, and that pass starts phase 2 (see
Search phases). The root (level L) is the node of the first pass. A pass
does the following. In hard mode and in phase 1 of a soft search the bound
β of steps 1 to 6 is the radius, β = λ before the pass and β' = λ' after
it. In phase 2 both are the context's bound Λ as it stands in the stage-4
cycle of the pass (β = β' = Λ), which only threshold rounds change.

1. If X came from ``buffer[l+1]``, its next sibling Y is formed from X's
   enumerator state, with :math:`T_Y` from the parent's PED and residual
   :math:`z_{l+1}` stored in the entry. ``buffer[l+1]`` takes Y, with the
   entry's ordered flag, if Y exists and its key is at most β', and is
   invalid otherwise.
2. If :math:`l \ge 0`, the best child B and second child S of X at level l
   are formed with their PEDs and labels, and the ordered flag of X's
   children.
3. Leaf rule, for a leaf candidate F (B when :math:`l = 0`, X itself when X
   is a leaf, :math:`l = -1`): F is accepted if there is no leaf yet, or
   :math:`T_F < \lambda`, or :math:`T_F = \lambda` and F's index vector is
   smaller than the best leaf's. Accepting sets the radius, the best leaf and
   the ML labels to F's. The radius after the pass is λ'. In soft mode the
   candidate also updates the counter-hypothesis metrics (below).
4. If :math:`l = 0`, ``buffer[0]`` takes S if S exists and its key is at
   most β', and is invalid otherwise. Nothing is forwarded.
5. If :math:`l > 0`, B is forwarded to the next pass if :math:`T_B \le
   \beta`. ``buffer[l]`` takes S if S exists and its key is at most β, and
   for ordered children also :math:`T_B \le \beta`, and is invalid
   otherwise.
6. Hard mode and phase 1 only: every valid buffer entry not written in
   steps 1, 4 and 5 whose key exceeds λ' is invalidated.

The key of S is :math:`T_S` for ordered children and :math:`T_X` for
unordered ones. When a pass expands a node of level :math:`l+1`, every
buffer entry below level :math:`l+1` is invalid, so steps 1 to 5 never
overwrite a valid entry of another path. A hard search, or phase 2 of a
soft search, is complete when there is neither a forwarded node nor a valid
entry.

Soft mode
~~~~~~~~~

In soft mode every pass with a leaf candidate F updates the
counter-hypothesis metrics with F's PED :math:`T_F` and labels. Let D be the
set of existing bits in which F's label differs from the ML label held
before the pass, and :math:`\lambda` the radius before the pass. If F is
accepted, every :math:`\bar\lambda` of a bit in D is set to λ, and then
every existing bit of stream k takes :math:`\min(\bar\lambda,\ \min(T_F +
\mathit{clip}_k,\ \mathrm{PED_{MAX}}))`, where :math:`\mathit{clip}_k` is
``clip_metric[k]`` of the load. If F is not accepted, every
:math:`\bar\lambda` of a bit in D takes :math:`\min(\bar\lambda, T_F)`.
Bits that do not exist keep PED_MAX. The update is complete before the next
pass of the context and before its result is offered.

A pass with a leaf candidate in soft mode also starts a threshold round. Let
pass n be issued in cycle :math:`t_n`. Round n is computed from the state
after pass n, that is the radius λ, the ML labels, every
:math:`\bar\lambda` and the buffer as pass n left them (an entry
invalidated by round n − 1 at the edge of pass n's writes is not valid after
pass n), and takes effect at
the edge that ends cycle :math:`t_n + 7`, the edge at which the pass issued
in cycle :math:`t_n + 4` (if any) writes its results. At that edge
Λ takes the value

.. math::

   \Lambda = \max\bigl(\lambda,\ \max_{(m,j)} \bar\lambda[m][j]\bigr)

over every existing bit, and every buffer entry of level ℓ that was valid
after pass n, is not written at that edge and is still valid is invalidated
when its key exceeds

.. math::

   \theta_\ell = \max\bigl(\lambda,\ \max_{m \le \ell,\ j} \bar\lambda[m][j],\
   \max_{m > \ell,\ j:\ P[m][j] \ne \mathit{ML}[m][j]} \bar\lambda[m][j]\bigr),

with both maxima over existing bits, P the labels of the entry's parent path
and ML the ML labels. After pass n every valid entry's parent lies on the
path of the node that pass n expanded, so P is that node's labels at levels
above ℓ. :math:`\theta_\ell` is the largest metric that the entry's parent
or any node below it could still lower, so a pruned entry can change no
output, even after the ML changes later.

Before the first round takes effect Λ is PED_MAX, and a pass of phase 2
then prunes nothing. The bound never rises, because no :math:`\bar\lambda`
and no radius ever does. A pass of phase 2 therefore always compares against
a bound at least as large as the exact one of its node, which costs passes
but never changes a result. Phase 1 prunes against the radius, and phase 2
visits again whatever that pruned.
With an unlimited budget the search ends with the leaf of an exhaustive
search, and every existing :math:`\bar\lambda[m][j]` equals
:math:`\min(\bar\lambda^*[m][j],\ \lambda + \mathit{clip}_k,\
\mathrm{PED_{MAX}})`, where
:math:`\bar\lambda^*[m][j]` is the smallest PED of a leaf whose bit
(m, j) differs from the ML leaf's (PED_MAX if no leaf does) and λ is the ML
PED. The first leaf accepted sets every existing :math:`\bar\lambda` of
stream k to :math:`T_F + \mathit{clip}_k`.

In hard mode no counter-hypothesis metric changes, no round runs and Λ stays
PED_MAX.

Search phases
~~~~~~~~~~~~~

A soft search runs in two phases. Phase 1 starts at the load. Its passes
follow the hard-mode rules for the bound (β = λ, β' = λ', and step 6
applies), while every leaf candidate still updates the counter-hypothesis
metrics and starts a threshold round as described above. Phase 1 is
therefore exactly the hard-mode search of the same load, pass for pass, and
it ends holding the leaf of an exhaustive search. A round of phase 1 sets Λ
and invalidates nothing, because every valid entry's key is then at most the
radius, and the radius is at most every threshold.

In the first slot cycle in which a context in phase 1 has neither a
forwarded node nor a valid entry and may issue a pass (no stop condition
holds), it enters phase 2 and issues a pass of the root, formed from the
root vector exactly as the first pass after the load. The radius, the best
leaf, the ML labels, every :math:`\bar\lambda`, Λ and the pass count are
kept, and the pass is counted like any other. From that pass on the soft
bound applies (β = β' = Λ, no step 6), and the search is complete when it
has neither a forwarded node nor a valid entry.

Phase 2 cannot change the best leaf, because phase 1 has already accepted
the leaf that the leaf rule selects among all leaves. It visits every node
that the soft bound keeps, so with an unlimited budget the result is the one
given above for a soft search. A soft search that is stopped in phase 2
returns the ML leaf of an exhaustive search.

Pass timing
~~~~~~~~~~~

Context c can issue a pass only in the cycles with ``cycle_i`` mod 4 = c,
its slot cycles. A context loaded in cycle :math:`t_L` (``load_valid_i``
high) is busy from :math:`t_L + 1`, and ``ctx_free_o[c]`` is low from that
cycle. In each slot cycle t from the first one at or after :math:`t_L + 1`
the context issues a pass if it has a node or is in phase 1 of a soft
search, and none of the following stop conditions holds, evaluated with the
state after every earlier pass:

- a deadline pulse arrived in a cycle before t,
- a leaf exists and a budget pulse arrived in a cycle before t,
- a leaf exists, ``cap_en`` is set and the pass count is at least ``cap``.

A pass issued in cycle t raises ``pass_valid_o`` with ``pass_ctx_o`` = c in
cycle t and counts at once. Its leaf, radius and buffer updates take effect
at the end of cycle t + 3, and ``first_leaf_o[c]`` is high in cycle t + 4 if
the pass records the first leaf. A context without a leaf keeps issuing
passes after a budget pulse or at its cap until it records one.

In soft mode the state seen in slot cycle t includes every threshold round
that took effect at an edge before t. Round n takes effect at the edge that
ends :math:`t_n + 7`, so the slot cycle :math:`t_n + 4` does not see it and
the slot cycle :math:`t_n + 8` does.

The first slot cycle :math:`t_F` in which a busy context issues no pass ends
its search. A search ends naturally if the context has no node then (in hard
mode or phase 2), or by a stop otherwise. A context in phase 1 without a
node always issues the root pass of phase 2 in that slot cycle unless a stop
condition holds. Stop pulses are taken only while the context is busy and its
search has not ended, and a pulse in cycle :math:`t_F` itself has no effect.

Result
~~~~~~

The result port is busy from the cycle in which it first offers beat 0 of a
result through the cycle in which beat 3 of that result transfers, and idle
otherwise. In every idle cycle the port belongs to the busy context with the
lowest slot id, compared modulo :math:`2^{16}` over half the range. Contexts
0 and 1 and contexts 2 and 3 are compared first and the two winners last, and
the lower context wins when the slots are equal. The port offers beat 0 of
that context once its search has ended, and offers nothing while it is still
searching. Beat 0 of a search that ends in cycle :math:`t_F` is therefore
offered in cycle :math:`t_F + 1` at the earliest. Once offered, the choice
holds until beat 3 transfers, and the four beats follow on consecutive cycles
while ``res_ready_i`` is high. ``ctx_free_o[c]`` rises in the cycle after
beat 3 transfers, and the context can be loaded in that cycle.

``yield_valid_o`` is high in cycle t when the busy context with the lowest
slot id, compared as for the result port, is in phase 2 of a soft search,
its search has not ended, and no deadline or budget pulse has arrived for it
in a cycle before t. ``yield_ctx_o`` then names that context. Both are
formed from the state registered at the start of cycle t. A stop of that
context frees it without waiting for an older search of the engine, which
is why only the oldest busy context is offered.

A result that ends early is held back while an older search of the same
engine is still running. Once offered, a result cannot be replaced, and a
newer result on the port would keep the older one behind it from the
oldest-first arbiter of the LLR unit.

The result head fields are listed in the following table. Every beat carries
the same head, and ``beat`` counts 0 to 3. Beat j carries counter-hypothesis
metrics in ``cbar`` as held when the beat is offered. For L up to 8 it
carries those of sorted stream j, entry b being
:math:`\bar\lambda[2j+1][b]` for b < 6 (I axis) and
:math:`\bar\lambda[2j][b-6]` for :math:`6 \le b < 12` (Q axis). For L
above 8 it carries those of sorted streams 2j and 2j + 1. Entries 6h to
6h + 5 belong to stream :math:`k = 2j + h` (h = 0 or 1), entry 6h + b being
:math:`\bar\lambda[2k+1][b]` for b < 3 (I axis) and entry 6h + 3 + b being
:math:`\bar\lambda[2k][b]` for b < 3 (Q axis). In hard mode ``cbar`` is
zero.

===============  ===========================================================
Field            Value
===============  ===========================================================
tag, perm        copied from the load
ml_idx           point index per level of the best leaf (16 levels), zero
                 above L − 1 and zero without a leaf
lambda_ml        radius λ, PED_MAX without a leaf
passes           pass count
no_leaf          no leaf was recorded
erasure          equal to no_leaf
deadline_stop    the search ended by a stop and a deadline pulse had arrived
budget_stop      the search ended by a stop and deadline_stop is clear
chan_bad, late   zero
===============  ===========================================================

A deadline pulse in cycle :math:`t_D` ends a busy search no later than the
first slot cycle after :math:`t_D`, so beat 0 of an idle port that belongs to
that context follows the pulse within five cycles.

Pipeline
~~~~~~~~

The four stages of a pass are listed in the following table. Each stage
holds at most one multiplier or one carry-propagate adder on its critical
path.

=====  ========================================================================
Stage  Work
=====  ========================================================================
1      context slot, read of the node at the context's registered one-hot
       level, start index :math:`i_0`, next sibling index
2      :math:`z_l - g\,s` for :math:`s = s_0 + o`, :math:`o \in \{0, \pm 1,
       \pm 2, \pm 3, \pm 4\}`, sibling increment, unsaturated updates
       :math:`z_m - u\,s_0`, :math:`c_m - v\,s_0`, :math:`z_m - u\,s_Y` and
       :math:`c_m - v\,s_Y`, every product merged into its subtract, labels
       of the candidate points
3      correction, ordered flag and order select, squares of the increments
       of B, S and Y with the parent PED accumulated, completion and
       saturation of the vector updates of B, S and Y
4      bound, radius and leaf compares, leaf rule, buffer write, forwarded
       node, first-leaf flag, soft leaf event with its clamp sums
       :math:`T_F + \mathit{clip}_k`, and the next node of the context
       (lowest valid level, or the root to start phase 2) as a one-hot
       level registered at the edge that writes the pass
=====  ========================================================================

The node choice sits in stage 4 because a search of 16 levels chooses among
18 sources, too many for stage 1 at the target clock. The coefficients of
each level are fixed wires of the loaded context, taken by the one-hot
level, so no pass forms a pair index.

The increments at :math:`s_0 \pm 1`, halfway to the neighbouring points, give
the correction decision by their sign, those at :math:`s_0 \pm 1` and
:math:`s_0 \pm 3` the ordered flag, and those at :math:`s_0 \pm 4` cover a
second child two points from the start. The updates are formed for
:math:`s_0` in stage 2 and completed in stage 3 by subtracting :math:`2 (i -
i_0)\,u` for the chosen index i, which is a shift, before they saturate.
Stage 4 compares every stored key against the candidate leaf and every new
PED against both the old radius and the candidate leaf in parallel, and only
then combines the results with the leaf decision.

In soft mode the threshold unit of the engine serves its four contexts in
turn, one leaf event per cycle, in a pipeline that follows stage 4. A leaf
event of stage-4 cycle :math:`t_e` updates the counter-hypothesis metrics at
the edge that ends :math:`t_e + 1`, forms the per-level maxima in cycle
:math:`t_e + 2`, the bound and the entry thresholds in :math:`t_e + 3`, and
compares the keys in :math:`t_e + 4`, which is the edge at which round n
takes effect (:math:`t_e = t_n + 3`). No compare of the round sits in the
node loop.

The state of every context is held in flops. A buffer entry keeps only the
vector levels that a later pass reads, so the entry of level l holds
:math:`2l+1` residuals and :math:`2l` centers.
