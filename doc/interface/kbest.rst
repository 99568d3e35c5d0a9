K-best search (sit_kbest)
-------------------------

A descriptor with the budget policy K-best (code 3) sends its vectors to
``sit_kbest`` instead of the search engines. The unit keeps, at every tree
level, the K best partial paths of a vector, so its work and its latency are
fixed by the build and never depend on the channel, the noise or the budget.
It holds ``CFG.NUM_LANES`` lanes, three in the default build and one in the
reduced build. A lane takes one vector every 16 cycles and offers its result
exactly :math:`L_{KB}` cycles after the load. Every output rule of the block
holds in this mode too, and the result reaches the LLR unit in the engine's
four-beat format.

Every rule in this section is exact. A model that follows it reproduces
every result field and the cycle of every result beat.

Ports
~~~~~

The ports of ``sit_kbest`` are listed in the following table. N is
``CFG.NUM_LANES``.

================  =======  =========  ===========================================
Port              Width    Direction  Description
================  =======  =========  ===========================================
clk               1        in         clock
rst_n             1        in         asynchronous reset, active low
cycle_i           32       in         free-running cycle counter
load_valid_i      1        in         vector load, one cycle
load_lane_i       2        in         lane to load
load_i            load_t   in         prepared vector (``sit_ctx_load_t``)
labels_i          2 x      in         label tables of the two applied
                  labels              descriptors (``sit_labels_t``)
lane_free_o       N        out        lane can take a load in the next cycle
res_valid_o       N        out        result beat valid, per lane
res_ready_i       N        in         result beat ready, per lane
res_o             N x      out        result beat, per lane
                  res_t
================  =======  =========  ===========================================

The load is the one that the dispatch unit prepares for an engine context,
with ``kb_k`` holding K. The fields ``cap``, ``cap_en`` and ``a_norm`` play
no part beyond those named below.

Tree, metric and children
~~~~~~~~~~~~~~~~~~~~~~~~~~

The tree, its levels, the point indices, the PED arithmetic, the labels and
the two mappings of the 48 bits are those of the search engine (Tree search,
sections Tree and metric, and Labels and bits), so a path has the same PED
in both searches. The root is the only node above level :math:`L-1`, with
PED 0.

A survivor P at level :math:`l+1` (or the root, for :math:`l = L-1`) gives
its children at level l the residual and center

.. math::

   z_l(P) = \mathrm{sat}_{28}\Bigl(\mathit{resid}[l] - \sum_{j} u_{l,j}\,
   s_j\Bigr), \qquad
   c_l(P) = \mathrm{sat}_{20}\Bigl(\mathit{center}[l] - \sum_{j} v_{l,j}\,
   s_j\Bigr),

where the sums run over every level j of P's path whose stream is above that
of l, :math:`k(j) > k(l)`, :math:`s_j` is the lattice point of P at level j,
and u and v are the coefficients of the engine's update table for the pair
of streams :math:`(k(l), k(j))`. The products and the sums are exact and
saturate once. The engine saturates after every update of a path instead.
The two agree on every residual, because no partial sum of a residual can
leave the Z range with R entries in their formats (at most 7 × 2 terms of at
most 32 × 1.21 each, beside a rotated sample of at most 256), so the PEDs of
both searches agree on every path. A center of K-best can differ from the
engine's where a partial sum saturates, which moves only the start of the
enumeration.

The children of P are the points of level l in the Schnorr-Euchner order of
the engine's enumeration (Tree search, section Enumeration, steps 1 to 4),
formed from :math:`z_l(P)`, :math:`c_l(P)` and :math:`g = g_{k(l)}`. A child
with point s has the PED :math:`T = \min(T_P + \min(\lfloor (z_l(P) - g\,s)^2
/ 2^{12} \rfloor, \mathrm{PED_{MAX}}), \mathrm{PED_{MAX}})`. The engine's
ordered flag plays no part.

Search
~~~~~~

The search runs from level :math:`L-1` down to level 0. The survivors of a
level are kept in the order in which they were chosen, and the place of a
survivor in that order is its rank, 0 to K − 1. The root is the single
survivor above level :math:`L-1`, with rank 0.

The survivors of level l are chosen in 16 turns from a frontier that holds,
for each survivor of level :math:`l+1`, its next child not yet chosen.
Before turn 0 the frontier holds the first child of every survivor of level
:math:`l+1`. In turn t, for t from 0 to 15:

1. If t < K and the frontier is not empty, the entry of smallest PED is
   chosen, and among equal PEDs the entry whose parent has the lowest rank.
   It becomes the survivor of level l with rank t.
2. The chosen entry is replaced by the next child of the same parent in
   Schnorr-Euchner order, or removed if that parent has no child left.
3. Otherwise (t ≥ K or an empty frontier) the turn chooses nothing.

A level thus has at most K survivors, and every level has as many as the
tree allows up to K. When the children of every parent are in
non-decreasing order of PED, as they are whenever the engine would call
them ordered, the survivors of a level are the K children of smallest PED,
ties going to the lower parent rank and then to the earlier place in the
parent's order. The survivors of level 0 are the leaves of the list.

When K is at least the number of leaves of the tree, no level has more
nodes than K, so the list holds every leaf, and the result below equals that
of the engine's search with an unlimited budget on the same load.

Result
~~~~~~

The ML leaf is the leaf of the list with the smallest PED, and among equal
PEDs the one whose index vector is smallest (the unsigned number formed by
the point indices with level :math:`L-1` most significant, as in the
engine). Let λ be its PED. In soft mode (``soft_en``) every existing bit
(m, j) of the tree has the counter-hypothesis metric

.. math::

   \bar\lambda[m][j] = \min\bigl(\bar\lambda^*[m][j],\ \lambda +
   \mathit{clip}_{k(m)},\ \mathrm{PED_{MAX}}\bigr),

where :math:`\bar\lambda^*[m][j]` is the smallest PED of a leaf of the list
whose label bit (m, j) differs from the ML leaf's, :math:`\mathrm{PED_{MAX}}`
if no leaf of the list differs there, and :math:`\mathit{clip}_k` is
``clip_metric[k]`` of the load. This is the value that the engine's leaf
rule leaves after every leaf of the list, in any order. A bit that no leaf
of the list flips therefore holds :math:`\lambda + \mathit{clip}_k`, and the
LLR unit gives it the full clip. Bits that do not exist hold
:math:`\mathrm{PED_{MAX}}`. In hard mode every metric is zero on the port.

The result has four beats. Their head fields are listed in the following
table, and ``cbar`` follows the engine's beat layout for both bit mappings
(Tree search, section Result).

===============  ===========================================================
Field            Value
===============  ===========================================================
tag, perm        copied from the load
ml_idx           point index per level of the ML leaf, zero above L − 1
lambda_ml        λ
passes           0
erasure          0
no_leaf          0
deadline_stop    0
budget_stop      0
chan_bad, late   0
===============  ===========================================================

Lane timing
~~~~~~~~~~~

A lane is loaded in the cycle :math:`t_L` in which ``load_valid_i`` is high
with ``load_lane_i`` naming it, and latches ``load_i`` at the end of that
cycle. ``lane_free_o[i]`` is high in cycle d exactly when lane i was not
loaded in any of the cycles d − 14 to d, so two loads of one lane are at
least 16 cycles apart. A load of a lane that is not free is an error of the
dispatch unit and is flagged by an assertion.

Lane i offers beat 0 of the result of a vector loaded in cycle :math:`t_L`
in cycle :math:`t_L + L_{KB}`, with :math:`L_{KB} = 1{,}344`, and holds each
beat until it transfers. The beats follow on consecutive cycles while
``res_ready_i[i]`` is high. The offer cycle depends neither on K nor on the
level count. Results of one lane are offered at least 16 cycles apart. A
K-best result is offered at its vector's stop deadline (section Dispatch)
and the LLR unit grants results oldest slot first, so it is taken a few
cycles after its offer, like an engine result stopped at its deadline. A
lane holds one result waiting for the LLR unit at a time, and an assertion
flags a result that is due while the previous one of its lane has not been
taken.

A reset clears every lane. Vectors in flight are lost, no result is offered
after the reset, and every ``lane_free_o`` bit is high from the first cycle
after the synchronized release.

Structure
~~~~~~~~~

A lane is a chain of 16 level stages. Stage q works on tree level 15 − q, so
a tree of L levels passes the top 16 − L stages with the root as its single
survivor. Each stage interleaves four vectors, and each vector takes a turn
every fourth cycle, so a stage holds a vector for 64 cycles of turns and
takes a new one every 16. The loop of a turn (the minimum of 16 frontier
PEDs, the next child's residual, its square and the PED add) spans those four
cycles. A fill path between two stages forms the children residual, the
children center and the first child of every survivor as the stage above
emits it. The first children of the next vector of a slot are kept in a
store of their own, and the slot's frontier is copied from it in the cycle
before its turn 0.
Vectors enter stage 0 on a 16-cycle frame of ``cycle_i``, and the stages
follow each other at a period of 80 cycles. The results leave through the
leaf unit of the last stage, which holds up to three of them until their
offer cycles.

The memories of a lane are listed in the following table. Both sit behind
the RAM wrappers.

===================  ==========================================  ===============================
Memory               Organization                                Access
===================  ==========================================  ===============================
lane constants       one single-port RAM per stream row, one     one write per load, two reads
                     word per vector in flight                   per frame on fixed phases
stage boundary       per stage, 1R1W register file, 8 vectors    one write per survivor, one
                     by 16 survivors (the path above the level,  read per turn
                     PED, rank and children residual)
===================  ==========================================  ===============================

The frontier PEDs and the enumerator state of each entry are flops, because
the select reads all of them in every turn. Stage 0 has a single parent and
keeps its records in flops.
