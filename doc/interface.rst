=====================================
Situla-SD Interface Specification
=====================================

.. sectnum::
   :depth: 3

.. contents::
   :depth: 2
   :local:

Overview
========

Situla-SD detects up to eight spatial streams received on up to eight antennas.
Channel matrices and data vectors enter on one 256-bit AXI4-Stream port, and
one 384-bit beat of 48 max-log LLRs leaves for every data vector, in
subcarrier order. Every output beat leaves at a time fixed by the input and
by two programmed values, the latency D and the cadence C. Configuration,
status and counters are on an APB4 port.

This document specifies release 3.0, which adds the K-best mode to release
2.0, as it is seen at the ports and registers. Traffic and descriptors of at most four streams
keep the formats and timing of release 1.0, and depth-first traffic keeps
those of release 2.0. A descriptor selects either the depth-first search of
the engines or the K-best search, which keeps the K best partial paths per
tree level and has a latency fixed by the build. The document is the reference for the
transaction-level model and the testbench, and the sections on individual
units give the exact arithmetic and cycle rules that the model reproduces.

Clock and reset
===============

The block has one clock, ``clk``, with a target frequency of 533 MHz, and one
active-low asynchronous reset, ``rst_n``. The reset is released through a
two-flop synchronizer, so the logic leaves reset on the second rising edge of
``clk`` after ``rst_n`` rises.

While ``rst_n`` is low and until the synchronized release, ``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``pslverr`` and ``irq`` are low. No port
accepts a transfer while the logic behind it is in reset. A reset discards
every descriptor, channel bank, vector and counter. After a reset a
descriptor must be committed and a channel uploaded before data is detected.
An APB access and an input beat offered in the first cycle after the
synchronized release are accepted normally.

The cycle counter
-----------------

A free-running 32-bit counter, ``cycle``, holds 0 in the first cycle after
the synchronized reset release and increments by one every clock. All times
below are values of this counter and are compared modulo :math:`2^{32}`
over half its range, unless stated otherwise.

Ports
=====

The ports of ``sit_top`` are listed in the following table.

=================  =====  =========  ==============================================
Port               Width  Direction  Description
=================  =====  =========  ==============================================
clk                1      in         clock
rst_n              1      in         asynchronous reset, active low
s_axis_tvalid      1      in         input beat valid
s_axis_tready      1      out        input beat ready
s_axis_tdata       256    in         channel column or data vector
s_axis_tuser       17     in         beat kind, markers and indices
m_axis_tvalid      1      out        output beat valid
m_axis_tready      1      in         output beat ready
m_axis_tdata       384    out        48 LLRs
m_axis_tuser       32     out        symbol and vector index, flags
m_axis_tlast       1      out        last vector of the symbol
psel               1      in         APB select
penable            1      in         APB enable
pwrite             1      in         APB write
paddr              12     in         APB byte address
pwdata             32     in         APB write data
pstrb              4      in         APB write strobes
pprot              3      in         APB protection, ignored
prdata             32     out        APB read data
pready             1      out        APB ready
pslverr            1      out        APB error
irq                1      out        interrupt, active high, level
=================  =====  =========  ==============================================

Both AXI4-Stream ports follow the AXI4-Stream handshake. A beat transfers on
a rising edge where both tvalid and tready are high. Once tvalid is high it
stays high, with the payload unchanged, until the beat transfers.

Input beats
-----------

The input TUSER fields are listed in the following table.

=========  =========  ======================================================
Bits       Name       Meaning
=========  =========  ======================================================
0          kind       0 for a data vector, 1 for a channel column
1          sos        data beats: first vector of a new symbol
2          first      channel beats: first matrix of an upload
3          last       channel beats: last matrix of an upload
5:4        column     channel beats: bits 1:0 of the column index
15:6       index      subcarrier index 0 to 1,023
16         column_hi  channel beats: bit 2 of the column index
=========  =========  ======================================================

The column index of a channel beat is thus ``{tuser[16], tuser[5:4]}``, 0
to 7. A matrix has four columns (0 to 3) when the stream count of its upload
is at most 4, and eight columns (0 to 7) otherwise. Bits that do not apply
to the beat kind are ignored. The first and last
markers are read from the column 0 beat of a matrix, and an upload of a
single matrix carries both. The index of a channel beat must be below
SUBCARRIERS of PARAMS.

A data beat carries eight complex samples :math:`y_i`, antenna i in
bits :math:`32i+31 : 32i`, with the real part in the lower 16 bits and the
imaginary part in the upper 16 bits. A channel beat carries column j of
:math:`H` (the column of stream j) in the same layout, row i being antenna
i. Samples are two's complement with 12 fraction bits. Antennas at or above
the descriptor's antenna count and streams at or above its stream count are
ignored.

Output beats
------------

With :math:`N_s` streams, stream k owns :math:`W` bytes of ``m_axis_tdata``,
where :math:`W = 12` for :math:`N_s \le 4` and :math:`W = 6` for
:math:`N_s` from 5 to 8. Byte :math:`Wk + b` (bits :math:`8(Wk+b)+7 :
8(Wk+b)`) holds the LLR of bit b of stream k, in the stream order of the
input. With more than four streams every used stream is at most 64-QAM, so
its bits fit the six bytes. Bits :math:`0` to :math:`p_I - 1` are the bits of the I-axis label,
least significant first, and bits :math:`p_I` to :math:`p_I + p_Q - 1` are
those of the Q-axis label, where :math:`p_I` and :math:`p_Q` are the bits
per axis of the stream's modulation. LLRs are two's complement. A positive
LLR favours a bit value of 0. Bytes of unused bits and streams are zero.

The output TUSER fields are listed in the following table.

=========  ==============  ===================================================
Bits       Name            Meaning
=========  ==============  ===================================================
15:0       symbol          symbol index
25:16      vector          vector index within the symbol
26         erasure         no detection result, every LLR is zero
27         missing         the vector never arrived or arrived too late
28         early_stop      the search was stopped before it finished
29         prev_dropped    beats of an earlier symbol were dropped
31:30      reserved        zero
=========  ==============  ===================================================

``m_axis_tlast`` is high on the beat of vector :math:`N_{vec} - 1` of each
symbol. A missing beat also carries the erasure flag.

Number formats
==============

The fixed-point formats of every quantity that crosses a unit boundary are
listed in the following table. Qm.f denotes m integer bits and f fraction
bits, with a sign bit in addition for signed values. Every format saturates
on overflow, and every rounding is to nearest with ties away from zero unless
a unit section states otherwise.

======================================  ========  ======  =====  ==========
Quantity                                Signed    Width   Frac   Range
======================================  ========  ======  =====  ==========
H, y samples                            yes       16      12     ±8
noise variance σ²                       no        20      16     < 16
noise deviation σ                       no        20      16     < 16
Q^H entries                             yes       16      14     ±2
R diagonal r_kk                         no        20      14     < 64
R off-diagonal R_kj (each part)         yes       20      14     ±32
reciprocal 1/r_kk                       no        24      12     < 4,096
rotated sample, residual z              yes       28      16     ±2,048
PED scale g = r_kk·K                    no        22      16     < 64
coefficient a = R_kj·K_j (each part)    yes       24      16     ±128
center c                                yes       20      10     ±512
normalized coefficient ã                yes       24      10     ±8,192
PED and metrics                         no        40      20     < 2^20
lattice point s                         yes       8       0      ±63
LLR scale                               no        16      8      < 256
LLR multiplier m                        no        32      12     < 2^20
LLR clip                                no        7       0      1 to 127
======================================  ========  ======  =====  ==========

Constellations
--------------

Every QAM constellation is the product of two PAM axes. A PAM axis of
:math:`M = 2^p` points holds the odd integers :math:`-(M-1), \dots, M-1`,
and point index :math:`i = (s + M - 1)/2` runs from 0 for the most negative
point. BPSK uses the I axis with :math:`M = 2` and a Q axis holding the
single point 0 with no bits. The scale factor :math:`K = 1/\sqrt{E}`
normalizes the average energy E of the constellation to one. K and
:math:`1/K` are the constants in the following table.

==========  ======  ===  ======  ===========  ===============
Modulation  Code    p    E       K (Q0.16)    1/K (Q6.10)
==========  ======  ===  ======  ===========  ===============
BPSK        0       1,0  1       65,536       1,024
QPSK        1       1    2       46,341       1,448
16-QAM      2       2    10      20,724       3,238
64-QAM      3       3    42      10,112       6,636
256-QAM     4       4    170     5,026        13,351
1024-QAM    5       5    682     2,510        26,742
4096-QAM    6       6    2,730   1,254        53,503
==========  ======  ===  ======  ===========  ===============

Bit labels
----------

Labels are configuration. For each axis the label table holds, for every
PAM size from 2 to 64 points, the p-bit label of every point index, packed
least significant bit first. The table for p bits starts at bit offset 0, 2,
10, 34, 98 or 258 for p = 1 to 6, and each axis table has 642 bits. The
label of point i of a p-bit axis is bits :math:`o_p + p\,i + p - 1 : o_p +
p\,i` of the table.

Timing model
============

Symbols and slots
-----------------

Symbol k is anchored at :math:`T_0(k)`, the value of ``cycle`` in the cycle
in which its first data beat (sos set) transfers. At that beat the symbol
takes the latency :math:`D(k)`, cadence :math:`C(k)` and vector count
:math:`N(k)` of the descriptor that applies to it, and a slot base
:math:`b(k)`. The slot base of the first symbol after reset is 0, and
:math:`b(k+1) = b(k) + N(k)` modulo :math:`2^{16}`. Vector n of symbol k
owns slot :math:`b(k) + n` and the times in the following table.

========================  ==========================================
Time                      Value
========================  ==========================================
slot                      :math:`t_{slot} = T_0 + D + n\,C`
stop deadline             :math:`t_{stop} = t_{slot} - L_{tail}`
latest dispatch           :math:`t_{disp} = t_{stop} - L_{leaf}(L)`
K-best dispatch           :math:`t_{kb} = t_{stop} - L_{KB}`
========================  ==========================================

:math:`L = 2 N_s` is the number of tree levels for a descriptor with
:math:`N_s` streams, 2 to 16. The constants are :math:`L_{tail} = 40` and
:math:`L_{leaf}(L) = 16 + 4L`, so :math:`L_{leaf}(16) = 80`. L_tail does not
depend on the stream count, because every result has four beats and takes
the same path to the reorder buffer. A vector of a K-best descriptor is
loaded into a lane exactly at :math:`t_{kb}`, with :math:`L_{KB} = 1{,}344`
the fixed latency of a lane, so its result is offered exactly at
:math:`t_{stop}`. Its latest dispatch time is :math:`t_{kb}` as well. The
latest dispatch time of a symbol's vector is :math:`t_{disp}` for a
depth-first descriptor and :math:`t_{kb}` for a K-best one.

The beat of slot :math:`t_{slot}` is shown on ``m_axis`` (tvalid high) in the
cycle in which ``cycle`` equals :math:`t_{slot}`, unless earlier beats are
still waiting because of backpressure. With tready held high, output beat n
of symbol k is therefore presented exactly :math:`D + nC` cycles after the
first input beat of the symbol transferred, whatever the channel, the
modulation or the budget.

Admission
---------

The first data beat of symbol k transfers only when every rule in the
following table holds. Until then ``s_axis_tready`` is low for it and every
cycle of holding is counted. The rules are evaluated for the cycle in which
the beat would transfer, taking :math:`T_0(k)` to be that cycle.

=========================  =====================================================
Rule                       Condition
=========================  =====================================================
windows in order           :math:`T_0(k) + D(k) \ge t_{last}(k-1) + C(k-1)`,
                           where :math:`t_{last}` is the slot of the last vector
                           of a symbol, applied only while that slot has not
                           passed
two symbols in flight      the last slot of symbol :math:`k-2` has passed
K-best order               when symbol k or symbol :math:`k-1` uses the K-best
                           policy, the first latest dispatch time of symbol k
                           is at least the last latest dispatch time of symbol
                           :math:`k-1` plus :math:`C(k-1)`, applied only while
                           the last slot of :math:`k-1` has not passed
descriptor ready           in the cycle before, no commit whose descriptor
                           would apply at symbol k was being checked or
                           derived, and a descriptor due at k is pending and
                           derived
channel written            when a new channel applies at k, every matrix and
                           end token accepted before the beat has been written,
                           whatever its bank
=========================  =====================================================

With :math:`X = L_{KB}` for a K-best descriptor and :math:`X = L_{leaf}(2
N_s)` otherwise, the K-best order rule reads :math:`T_0(k) + D(k) - X(k) \ge
t_{last}(k-1) - X(k-1) + C(k-1)`. Between two K-best symbols it is the
windows rule. A change from depth-first to K-best therefore costs an input
gap of about :math:`L_{KB} - L_{leaf}` once. Between two depth-first symbols
the rule does not apply, so depth-first traffic keeps the admission of
release 2.0.

Whether a slot "has passed" is kept as a flag per symbol that is cleared in
the cycle after ``cycle`` equals its last slot, so an idle input of any
length never makes an old window appear to lie in the future. Symbols are
never dropped at the input.

Search deadlines
----------------

A vector is dispatched to an engine context no later than the cycle in
which ``cycle`` equals :math:`t_{disp}`. A vector that cannot be dispatched
by then is not searched and gets an erasure result. A context still
searching in the cycle in which ``cycle`` equals :math:`t_{stop}` issues no
further pass, and its result reaches the reorder buffer before
:math:`t_{slot}`. A vector of a K-best descriptor is loaded into a lane in
the cycle in which ``cycle`` equals :math:`t_{kb}`, or erased as late when
it cannot be, and its result is offered in the cycle in which ``cycle``
equals :math:`t_{stop}`. The unit sections give the exact cycle of every
step.

Descriptor lifecycle
====================

Software writes a descriptor into the shadow registers and commits it with
an apply symbol index. The commit is checked and then derived, and the APB
write to the commit register completes only when derivation has finished.
A failed check completes the access with PSLVERR, records a status code and
leaves nothing pending. At most one descriptor is pending.

The pending descriptor applies to the first admitted symbol whose index is
at or past its apply index, compared over half the 16-bit range. A commit
whose apply index is not in the future half of the range relative to the
current symbol index is rejected. When no descriptor has been applied since
reset, the pending descriptor applies to the next symbol whatever its apply
index. A symbol start that finds no applied and no pending descriptor is
discarded as a framing error.

An applied descriptor occupies the older of two applied slots (slot 0 for
the first descriptor after reset), and every
vector carries a one-bit slot tag. If the descriptor carries a new channel,
the active channel bank flips at the same symbol. The register section lists
the fields and the checks.

Channel banks
=============

Two banks hold the QR-decomposed channel for every subcarrier. Each bank is
in one of the states free, loading, loaded, active and draining, and has a
complete flag, a valid bit per subcarrier and the shape of its upload, that
is the stream and antenna counts that its matrices were decomposed with.

An upload starts with a matrix that carries the first marker and targets the
bank that is not active. If that bank is free, the upload starts there, its
valid bits and complete flag are cleared and it becomes loading. If it is
draining, the upload's first beat is held until the bank is free. If it is
loading, loaded or active, the matrix and the rest of the upload are
discarded with a bank error. An upload ends with its last-marked matrix,
whether that matrix is written or discarded, and its bank becomes loaded
with the complete flag set. A first marker that arrives while an upload is
still open ends that upload as if its last matrix had been discarded, so
the new upload then finds the bank loaded and is discarded. Channel beats
outside an open upload are discarded as framing errors.

At a flip the bank that is not active becomes active, whatever its state,
and the previously active bank becomes draining. A draining bank becomes
free when every vector tagged with it has been dispatched or erased, and
its valid bits are then cleared. Every vector of a symbol that starts on an
active bank whose complete flag is clear gets an erasure result with the
channel-not-ready error. Matrices of an upload still open on the active
bank are written while nothing reads the bank, and symbols admitted after
its end are detected. A vector whose subcarrier is not valid in a complete
bank gets an erasure result with the channel-not-ready error.

An upload takes its shape at its first beat from the most recently
accepted commit, the same values that its QR decomposition uses. Every
vector of a symbol whose descriptor has a stream or antenna count different
from the shape of the active bank gets an erasure result with the
channel-not-ready error, counted like those of an incomplete bank. A
descriptor that changes either count must therefore carry a new channel
uploaded under it.

Errors
======

Every abnormal case and the block's response are listed in the following
table.

==================================================  ===============================================
Case                                                Response
==================================================  ===============================================
data index not above the previous of its symbol     beat discarded, framing error
data index skips ahead                              skipped vectors are missing at their slots
data beat with no open symbol, or index ≥ N         beat discarded, framing error
channel column missing, repeated or out of order    matrix discarded, framing error
channel column of 4 or more in a four-column        matrix discarded, framing error
upload
channel beat outside an open upload                 beat discarded, framing error
upload while the target bank is loading, loaded     upload discarded, bank error
or active
symbol starts on an active bank that is incomplete  every vector erased, channel-not-ready error
symbol whose stream or antenna count differs from   every vector erased, channel-not-ready error
the shape of the active bank
symbol start before the admission rules hold        first beat held, hold cycles counted
vector arrives after its slot                       result discarded, late counter, missing beat
vector not dispatched by its latest dispatch time   erasure result, late counter
subcarrier not valid in the vector's bank           erasure result, channel-not-ready error
budget cap or pool exhausted                        context stops after its first leaf, budget
                                                    counter
phase-2 search while a vector waits for a context   oldest such search yields, budget counter
deadline reached                                    context stopped, early-stop LLRs, deadline
                                                    counter
deadline reached before any leaf                    erasure, no-leaf error
16 due beats waiting when a slot comes              oldest symbol not yet shown dropped, drop error
commit fails its checks                             PSLVERR, status code, nothing pending
APB access to an unmapped address                   PSLVERR, read data zero
==================================================  ===============================================

The case deadline reached before any leaf cannot occur in this design,
because a vector dispatched no later than its :math:`t_{disp}` records its
first leaf before its :math:`t_{stop}` (Situla-SD Formal Proofs, section
Deadline margin).

Unit rules
==========

The following sections give, per unit, the exact arithmetic and cycle rules
that the reference model reproduces.

.. include:: interface/registers.rst
.. include:: interface/input.rst
.. include:: interface/qrd.rst
.. include:: interface/dispatch.rst
.. include:: interface/search.rst
.. include:: interface/kbest.rst
.. include:: interface/output.rst
