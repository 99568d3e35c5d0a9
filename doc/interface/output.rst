Output (sit_llr, sit_reorder)
-----------------------------

The output path has two units. ``sit_llr`` takes the four-beat results of the
search engines, of the K-best lanes and of the scheduler's erasure port, one result at a time and
oldest slot first, and turns each into one beat of 48 LLRs. ``sit_reorder``
writes these beats into the reorder buffer (ROB) by slot, and shows them on
``m_axis`` at their slot times in slot order. It inserts a missing beat for
every slot without a result, and drops a symbol when the output is held back
too long.

In this section a cycle is a value of ``cycle``. "Transfers in cycle t" means
that valid and ready are both high in cycle t, so the transfer takes effect
at the edge that ends cycle t.

Ports of sit_llr
~~~~~~~~~~~~~~~~

The ports of ``sit_llr`` are listed in the following table. P is
``CFG.NUM_ENGINES + CFG.NUM_LANES + 1``. Ports 0 to ``NUM_ENGINES`` − 1 are
the engines, the next ``NUM_LANES`` ports are the lanes of ``sit_kbest`` in
lane order, and port P − 1 is the erasure port of ``sit_sched``. A lane port
follows the same rules as an engine port.

================  ================  =========  ====================================
Port              Type              Direction  Description
================  ================  =========  ====================================
clk               1                 in         clock
rst_n             1                 in         asynchronous reset, active low
applied_desc_i    sit_desc_full_t   in         the two applied descriptor slots
                  [2]
res_valid_i       P                 in         result beat valid, per port
res_ready_o       P                 out        result beat ready, per port
res_i             res_t [P]         in         result beat, per port
next_valid_i      1                 in         an erasure waits behind the result
                                               of the erasure port
next_slot_i       16                in         slot id of that erasure
out_valid_o       1                 out        LLR beat valid
out_ready_i       1                 in         LLR beat ready
out_o             out_t             out        LLR beat with its tag and flags
events_o          sit_events_t      out        budget_stop and no_leaf
================  ================  =========  ====================================

Ports of sit_reorder
~~~~~~~~~~~~~~~~~~~~

The ports of ``sit_reorder`` are listed in the following table.

================  ================  =========  ====================================
Port              Type              Direction  Description
================  ================  =========  ====================================
clk               1                 in         clock
rst_n             1                 in         asynchronous reset, active low
cycle_i           32                in         free-running cycle counter
sym_valid_i       1                 in         symbol admitted, one cycle
sym_i             sit_sym_info_t    in         admitted symbol
in_valid_i        1                 in         LLR beat valid
in_ready_o        1                 out        LLR beat ready
in_i              in_t              in         LLR beat
slot_ptr_o        16                out        oldest slot whose time has not come
m_axis_tvalid     1                 out        output beat valid
m_axis_tready     1                 in         output beat ready
m_axis_tdata      384               out        48 LLRs
m_axis_tuser      32                out        symbol and vector index, flags
m_axis_tlast      1                 out        last vector of the symbol
margin_valid_o    1                 out        a result was written, one cycle
margin_o          32                out        cycles from that write to its slot
events_o          sit_events_t      out        late_result, missing, drop,
                                               vector_out
================  ================  =========  ====================================

Result arbitration
~~~~~~~~~~~~~~~~~~

``sit_llr`` takes one result at a time. A result is granted as a whole and
its four beats transfer on four consecutive cycles. The arbiter compares the
slot ids of all ports in one cycle and picks the winner in the next, so the
candidates of a grant are the ports seen offering beat 0 one cycle earlier.

A grant is made in cycle g when all of the following hold.

* No transfer is in progress, or beat 3 of the transfer in progress
  transfers in cycle g.
* At least one port offered beat 0 (``res_valid_i`` high and ``beat`` = 0)
  in cycle g − 1. These ports are the candidates. The erasure port is also a
  candidate when it shows beat 1, 2 or 3 in cycle g − 1 with
  ``next_valid_i`` high, and it then takes part with the slot id
  ``next_slot_i`` of the waiting erasure.
* A place is free in the output queue. The queue has four places. A result
  takes one at its grant, and the place is free again from the cycle after
  its LLR beat transfers to ``sit_reorder``. Because ``sit_reorder`` accepts
  every beat, this condition always holds in the built design.

The grant goes to the candidate with the lowest slot id. Slot a is lower
than slot b when :math:`(a - b) \,\mathrm{mod}\, 2^{16} \ge 2^{15}`, and equal slots go
to the lower port index. ``res_ready_o`` of the granted port is high in
cycles g + 1 to g + 4, and beats 0 to 3 transfer in these cycles. A port
that has offered beat 0 must keep its beats valid in these cycles. A grant
of a waiting erasure is made in the cycle in which beat 3 of the erasure
port's result transfers, and ``sit_sched`` places that erasure on the port
in the same cycle, so its beat 0 is valid in cycle g + 1. With results
waiting, a transfer therefore starts every four cycles with no idle cycle
between transfers, also when every result is an erasure. A port whose beat
0 first appears in cycle x while the arbiter is idle has its beats taken in
cycles x + 2 to x + 5.

LLR computation
~~~~~~~~~~~~~~~

Every result gives one LLR beat. Its descriptor is the one in applied slot
``tag.desc_slot`` of ``applied_desc_i``, read while the result is in the
pipeline. Byte :math:`Wk + b` of the beat is the LLR of bit b of input
stream k, where W is 12 when ``n_streams`` is at most 4 and 6 otherwise
(section Output beats). Input stream k is sorted stream p, where p is the
lowest index below ``n_streams`` with ``perm[p]`` = k. Its I-axis point
index is ``ml_idx[2p+1]`` and its Q-axis point index is ``ml_idx[2p]``. With
:math:`p_I` and :math:`p_Q` the bits per axis of ``modulation[k]``, bit b is
bit b of the I-axis label for :math:`b < p_I`, and bit :math:`b - p_I` of the
Q-axis label for :math:`p_I \le b < p_I + p_Q`. The labels are read from
``label_i`` and ``label_q`` as described under Bit labels.

The LLR of a bit is :math:`\pm a`, positive when the ML label bit is 0
and negative when it is 1, in two's complement. The magnitude a is
``llr_clip`` (c below) in hard mode (``soft_en`` clear) and for a result
stopped early (``deadline_stop`` or ``budget_stop``) when ``early_keep`` is
clear. In every other case it is formed from the counter-hypothesis metric
:math:`\bar\lambda` of the bit and from
:math:`\lambda` = ``lambda_ml`` and the derived multiplier :math:`m_k` =
``llr_mult[k]`` of input stream k:

.. math::

   \delta = \max(\bar\lambda - \lambda,\ 0), \qquad
   a = \min\bigl(c,\ \max(1,\ \lfloor (\delta\, m_k + 2^{31}) / 2^{32}
   \rfloor)\bigr)

with the product exact. The metric is taken from ``cbar`` as listed in the
following table (Tree search, section Result), where h is p modulo 2.

=============  ============================  ===================  =====================
``n_streams``  Beat                          Entry of I-axis      Entry of Q-axis
                                             bit b                bit b
=============  ============================  ===================  =====================
1 to 4         p                             b                    :math:`6 + b - p_I`
5 to 8         :math:`\lfloor p/2 \rfloor`   :math:`6h + b`       :math:`6h + 3 + b - p_I`
=============  ============================  ===================  =====================

δ has 20 fraction bits and :math:`m_k` 12, so the
quotient rounds the metric difference in LLR units to the nearest integer,
halves up. A magnitude of 0 is raised to 1 so that every LLR carries the
sign of the ML decision. A bit without a counter-hypothesis has
:math:`\bar\lambda` at least :math:`\lambda + \mathit{clip}_k`, whose
magnitude is c because the clip radius is rounded up. With
``early_keep`` set, a stopped result keeps the metrics its search found.

A byte is zero when its bit is at or above :math:`p_I + p_Q`, when k is at
or above ``n_streams``, and when no p below ``n_streams`` has ``perm[p]`` =
k. With more than four streams :math:`p_I + p_Q` is at most 6, so the bytes
of a stream never reach those of the next.

The flags of the beat are set as follows. ``erasure`` is ``head.erasure`` or
``head.no_leaf``, and an erasure beat has all 48 bytes zero. ``early_stop``
is ``head.deadline_stop`` or ``head.budget_stop``. The tag is ``head.tag``.

LLR scale and clip
~~~~~~~~~~~~~~~~~~

With s = ``llr_scale`` / 256 and σ² programmed as the noise variance per
complex sample, one LSB of the LLR is 1/s nat and the clip is c/s nats. For
the 8-bit input of an LDPC decoder, belief propagation or min-sum, a scale
of 8 and a clip of 127 are recommended, which give an LSB of 1/8 nat and a
clip of 15.9 nats. The whole 8-bit range is then used. Rounding changes an
LLR by at most 1/16 nat, and the clip saturates only bits whose error
probability is below about :math:`10^{-7}`. A min-sum decoder does not
depend on the scale, and a belief-propagation decoder reads the LLRs in nats
with the same setting. MMSE detection is not recommended for the LLRs,
because its metric adds :math:`\sigma^2 |x|^2`, which biases the max-log
LLRs of QAM, and its hard decisions are worse at 4x4 64-QAM (Measured
Results, Graceful limits). The register values are listed in the following
table.

==========  ======  ===========  ============================================
Register    Field   Value        Meaning
==========  ======  ===========  ============================================
LLR         SCALE   0x0800       s = 8.0, LSB of 1/8 nat
LLR         CLIP    127          clip of 15.9 nats
CFG         MMSE    0            plain QR decomposition
==========  ======  ===========  ============================================

Accuracy reference
~~~~~~~~~~~~~~~~~~

The accuracy target compares the LLRs with floating-point max-log LLRs of
the same quantized inputs. For bit b of stream k, with :math:`d_0` and
:math:`d_1` the smallest floating-point metrics :math:`|y - Hx|^2` over the
points x whose label bit is 0 and 1, the reference is :math:`L = s\,(d_1 -
d_0)/\sigma^2_k`, where s is the LLR scale (``llr_scale`` / 256) and
:math:`\sigma^2_k` the programmed noise variance of the stream. A bit is
unclipped when :math:`|L| < c - 1`, and its LLR is within one LSB when it
differs from L by at most 1. Clipped bits are only checked for their sign.

LLR pipeline
~~~~~~~~~~~~

The pipeline has six stages, and beat j of a result passes through them
one cycle behind beat j − 1. A beat holds one stream for at most four
streams and two streams otherwise, and both take the same stages. The stages are listed in the following table
for a result whose beat j transfers in cycle :math:`a_j`.

======  ==========================  ==============================================
Stage   Cycle                       Work
======  ==========================  ==============================================
0       :math:`a_j`                 beat registered (head on beat 0)
1       :math:`a_j + 1`             sorted position, point indices, bits per
                                    axis, metric differences δ
2       :math:`a_j + 2`             descriptor slot select, label look-up,
                                    partial products of :math:`\delta\, m_k`
3       :math:`a_j + 3`             products summed
4       :math:`a_j + 4`             rounding, raise to one, clip
5       :math:`a_j + 5`             12 LLR bytes of beat j, written into
                                    the beat
======  ==========================  ==============================================

The beat is complete at the edge that ends cycle :math:`a_3 + 5` and enters
the output queue. ``out_valid_o`` is high from cycle :math:`a_3 + 6`, so a
result whose beat 3 transfers in cycle a reaches ``sit_reorder`` in cycle
a + 6 (the ROB write cycle), and a result granted in cycle g in cycle
g + 10. Hard and soft results take the same path.

Reorder buffer
~~~~~~~~~~~~~~

The ROB has ``CFG.ROB_DEPTH`` entries, a power of two, and slot s uses entry
:math:`s \,\mathrm{mod}\,` ``ROB_DEPTH``. The LLRs and the erasure and early_stop flags
of an entry are held in a RAM with one read port and one write port, so the
one write per result and the reads of the egress never compete. A valid bit and the upper slot bits of every
entry are held in flops that are cleared by reset. ``in_ready_o`` is always
high, because a late beat is discarded inside the unit.

A beat that transfers into ``sit_reorder`` in cycle w, for slot s with time
``tag.t_slot``, is accepted when :math:`t_{slot} - w \ge 6`, as a signed
32-bit number. The RAM and the valid bit are written at the edge that ends
cycle w + 1. A beat with a smaller difference is discarded and raises
``late_result``. For every accepted beat, ``margin_valid_o`` is high in cycle
w + 1 with ``margin_o`` = :math:`t_{slot} - w`.

Slot timing
~~~~~~~~~~~

Admitted symbols wait in a queue of four entries, and the slots of each are
walked in order. Slot n of a symbol has :math:`t_{slot}` = ``t_first`` +
n × ``cadence_c``. Two cycles of every slot matter to the unit, which are
listed in the following table.

==================  =============================================================
Cycle               Action
==================  =============================================================
:math:`t_{slot}-4`  The slot is closed. The entry's valid bit and upper slot bits
                    are read, and the slot is missing unless they show an
                    accepted write for this slot. The valid bit is cleared.
:math:`t_{slot}`    The slot comes. The drop rule is checked, and
                    ``slot_ptr_o`` equals s + 1 from cycle :math:`t_{slot} + 1`.
==================  =============================================================

Every write accepted by the rule above lands before the close, and the RAM is
read for the slot no earlier than cycle :math:`t_{slot} - 3`. Up to three
beats are read ahead of the port into a buffer, which keeps waiting beats
flowing at one per cycle. ``slot_ptr_o`` is 0 after reset. The symbol's ``sym_valid_i`` pulse must come at least eight
cycles before its first close, which the minimum latency :math:`D \ge 160`
guarantees.

Egress
~~~~~~

Beats leave in slot order, one per slot, except for beats discarded by the
drop rule. The next beat to leave is first shown (``m_axis_tvalid`` high) in
the first cycle S that satisfies all of the following.

* S is at or after its :math:`t_{slot}`.
* The previous beat has transferred in a cycle before S, or no beat was shown
  before.
* S is not one of the three cycles that follow a drop.

A shown beat stays on the port with its payload unchanged until it
transfers. With ``m_axis_tready`` held high every beat is therefore shown
exactly at its slot. After the port has been held, the waiting beats are
shown back to back, each in the cycle after the previous one transferred.

The payload of a beat is listed in the following table.

============  ====================================================================
Field         Value
============  ====================================================================
tdata         the 48 LLRs of the accepted write, zero for a missing beat
symbol        ``sym_idx`` of the symbol
vector        n, the vector index within the symbol
erasure       the beat's erasure flag, 1 for a missing beat
missing       1 when the slot was missing at its close
early_stop    the beat's early_stop flag, 0 for a missing beat
prev_dropped  1 on the first beat shown after a drop
tlast         1 for n = ``n_vec`` − 1
============  ====================================================================

Drop rule
~~~~~~~~~

In the cycle t in which a slot comes, the waiting beats are the beats that
are not discarded, whose :math:`t_{slot}` is before t, and that have neither
transferred before t nor are shown in cycle t. The slot that comes is
checked whether or not its own beat has been discarded. When
``CFG.ROB_SLACK`` (16) or more beats are waiting, the symbol of the oldest
waiting beat is dropped in cycle t.

Every beat of a dropped symbol that is not shown in cycle t is discarded. This
covers its waiting beats, the beat of the slot that comes in cycle t if it
belongs to the symbol, and its beats whose slots have not come. Results that
arrive later for these slots are accepted by the ROB rules and never shown.
Beats of later symbols are kept, and the beat shown in cycle t stays on the
port. The first beat shown after the drop carries ``prev_dropped``.

No beat is first shown in cycles t + 1 to t + 3 after a drop in cycle t,
because the beats that follow are read again from the RAM. At most 16 beats
are waiting after any slot has come, so the scheduler's slot gate keeps the
entries of waiting beats from being written.

Events
~~~~~~

Each unit drives only its own fields of ``events_o``, each high for one cycle
per occurrence in the cycle listed in the following table.

=============  ===========  =====================================================
Event          Unit         Cycle
=============  ===========  =====================================================
budget_stop    sit_llr      :math:`a_0 + 1`, for a result with ``budget_stop``
no_leaf        sit_llr      :math:`a_0 + 1`, for a result with ``no_leaf``
late_result    sit_reorder  w + 1, for a discarded beat
missing        sit_reorder  the cycle a missing beat is first shown
drop           sit_reorder  t + 1, for a drop in cycle t
vector_out     sit_reorder  the cycle a beat is first shown
=============  ===========  =====================================================

Here :math:`a_0` is the cycle in which beat 0 of the result transfers.
