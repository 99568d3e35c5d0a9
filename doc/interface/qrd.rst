Sorted MMSE QR decomposition
----------------------------

The QR unit (``sit_qrd``) turns every channel matrix of an upload into the
rows of :math:`Q_1^H` and the R record that the channel memory stores. The
columns are first put in order of ascending augmented norm. The matrix is then
decomposed by a row-wise complex Givens update, in which the rows of
:math:`H`, each extended by a row of the 8 by 8 identity, are rotated one by
one into an upper-triangular R that starts as the diagonal of the noise
deviations. The arithmetic below is written for eight columns. A matrix of
at most four streams has four columns, and the rules give exactly the
values of a four-column decomposition, because its streams 4 to 7 are zero
and their rows of R are skipped.

Ports
~~~~~

The ports of the unit are listed in the following table.

=============  =========  ==============  ======================================
Port           Direction  Type            Description
=============  =========  ==============  ======================================
clk            in         logic           clock
rst_n          in         logic           asynchronous reset, active low
req_valid_i    in         logic           column beat or end token valid
req_ready_o    out        logic           column beat or end token accepted
req_i          in         req_t           ``sit_chan_req_t``
rsp_valid_o    out        logic           result valid
rsp_ready_i    in         logic           result accepted
rsp_o          out        rsp_t           ``sit_qrd_rsp_t``
busy_o         out        logic           a matrix or token is inside the unit
=============  =========  ==============  ======================================

Column order
~~~~~~~~~~~~

Samples of antennas at or above ``n_antennas`` (:math:`N_a`) and of streams
at or above ``n_streams`` (:math:`N_s`) are replaced by zero when the beat is
accepted, and the columns that a four-column matrix does not carry are zero.
Counts above 8 act as 8. For stream
:math:`j < N_s` the augmented norm is the exact integer

.. math::

   n_j = \sum_{i < N_a} \left(h_{ij,re}^2 + h_{ij,im}^2\right)
         + \text{mmse\_en} \cdot 2^8 \sigma^2_j

in units of :math:`2^{-24}`, where :math:`h` are the Q3.12 samples and
:math:`\sigma^2_j` the Q4.16 variance. The streams below :math:`N_s` are
sorted by ascending :math:`n_j` with ties kept in index order, and the streams
at or above :math:`N_s` follow in index order. ``perm[k]`` is the input stream
at sorted position k.

Working formats
~~~~~~~~~~~~~~~

The integer formats inside the unit are listed in the following table. Every
shift named "round" below adds half an LSB and then shifts right with floor
(round half up). A shift named "floor" truncates towards minus infinity.
Every saturation clamps to the range of the stated width.

=====================  ======  =======  ======  =================================
Quantity               Signed  Width    Frac    Note
=====================  ======  =======  ======  =================================
R entry, Q^H entry     yes     24       16      lane state and lane input x
R diagonal r           no      23       16      diagonal cell state
c, s (each part)       yes     18       16      rotation coefficients
square norm v          no      48       32      exact
mantissa M             no      24       24      :math:`2^{22} \le M < 2^{24}`
seed y0                no      17       16      table entry
root y1                no      20       18      after one Newton step
scaled operand         yes     23       22      r, x_re, x_im times :math:`2^{-e}`
=====================  ======  =======  ======  =================================

Rotation schedule
~~~~~~~~~~~~~~~~~

The state of row k of R (k = 0 to 7) is a diagonal value :math:`r_k` and
sixteen complex lane values :math:`R_{k,p}`, p = 0 to 15. Positions 0 to 7
are the columns of R in sorted order, and position 8 + i is column i of
:math:`Q_1^H`. At the start of a matrix, :math:`r_k = \sigma_{perm[k]}` (the
Q4.16 deviation read as a value with 16 fraction bits) when MMSE is enabled
and zero otherwise, and every :math:`R_{k,p}` is zero.

Rows i = 0 to 7 of H are processed in order. The input row x of row i has
:math:`x_k = h_{i,perm[k]} \cdot 2^4` for k = 0 to 7, :math:`x_{8+i} =
2^{16}` and zero elsewhere. It passes through rows k = 0 to 7 of R in turn,
and each hands on its output row x'. Row k skips row i of H when :math:`i
\ge N_a` or :math:`k \ge N_s`. A skipped row leaves the state
unchanged, and the reciprocal below is still computed with :math:`x_k`
taken as zero.

The diagonal cell of row k computes, from :math:`r = r_k` and
:math:`x_k = (x_{re}, x_{im})`:

1. :math:`v = r^2 + x_{re}^2 + x_{im}^2`, exact. If :math:`v = 0`, then
   :math:`c = 2^{16}`, :math:`s = 0`, the new :math:`r_k` is 0 and the
   reciprocal is :math:`2^{24} - 1`. The remaining steps are skipped.
2. b is the bit length of v, :math:`q = b` rounded up to even, and
   :math:`e = q/2 - 16`. :math:`M` is v shifted left by :math:`24 - q`
   (floor shift right when negative).
3. :math:`y_0` is the table entry at index :math:`M \gg 15` (128 to 511).
4. :math:`t_1 = (y_0^2) \gg 8`, :math:`t_2 = (M t_1) \gg 24`,
   :math:`t_3 = 3 \cdot 2^{24} - t_2`, and :math:`y_1 = (y_0 t_3 + 2^{22})
   \gg 23`, all floor.
5. The scaled operands are r, :math:`x_{re}` and :math:`x_{im}` shifted left
   by :math:`6 - e`, with a floor shift right by :math:`e - 6` when
   :math:`e > 6`.
6. c, :math:`s_{re}` and :math:`s_{im}` are the scaled operands times
   :math:`y_1`, round shifted right by 24 and saturated to 18 bits.
7. The new :math:`r_k` is :math:`M y_1` round shifted right by
   :math:`26 - e` and saturated to 23 bits.
8. The reciprocal is :math:`y_1` round shifted right by :math:`6 + e` (left
   when negative) and saturated to 24 bits, Q12.12.

On a skipped row, c is :math:`2^{16}`, s is zero and :math:`r_k` keeps its
value. For lane positions p > k, with :math:`R = R_{k,p}` and :math:`x =
x_p`, the lane cell computes, with a rounding term :math:`2^{15}` and a floor
shift right by 16 on each sum,

.. math::

   R'_{re} &= c R_{re} + s_{re} x_{re} + s_{im} x_{im} \\
   R'_{im} &= c R_{im} + s_{re} x_{im} - s_{im} x_{re} \\
   x'_{re} &= c x_{re} - s_{re} R_{re} + s_{im} R_{im} \\
   x'_{im} &= c x_{im} - s_{re} R_{im} - s_{im} R_{re}

and saturates each to 24 bits. :math:`R'` replaces the state and
:math:`x'_p` is passed on. Positions :math:`p \le k` keep zero state and
pass on zero. With c = 0 (MMSE off and :math:`r_k = 0`) the rotation moves
the row into R with :math:`s = x_k/|x_k|`, and a skipped row is the exact
identity.

Reciprocal square root table
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The seed table has 384 entries of 17 bits. Entry n (n = 128 to 511) is

.. math::

   y_0[n] = \operatorname{round}\left(2^{16} \Big/ \sqrt{(n + 0.5)/512}\right)

rounded to nearest. It is generated together with the bit-exact model of
this section.

Result record
~~~~~~~~~~~~~

The fields of one result are listed in the following table. They are formed
from the state after row 7, and every rounding is a round shift right by 2
followed by saturation.

=================  ========================================================
Field              Value
=================  ========================================================
qh[k][i]           :math:`R_{k,8+i}`, saturated to 16 bits (Q1.14)
r_diag[k]          :math:`r_k`, saturated to 20 bits unsigned (Q6.14)
r_off[p]           :math:`R_{k,j}` of pair p, saturated to 20 bits (Q5.14)
inv_r[k]           the reciprocal from the diagonal cell at row 7
perm[k]            the input stream at sorted position k
subcarrier, bank   copied from the last column beat
upload_last        copied from the last column beat
end_only           0
=================  ========================================================

The off-diagonal entry :math:`R_{k,j}` (k < j) is pair p of the record.
Pairs 0 to 5 are those of release 1.0, row by row in the four-stream
triangle, and the pairs of columns 4 to 7 follow column by column, top row
first, so :math:`p = j(j-1)/2 + k` for :math:`j \ge 4`. The order is listed
in the following table, and the dispatch unit and the search engine use the
same pair index.

====  ========================================================================
j     p of (0, j), (1, j), ..., (j − 1, j)
====  ========================================================================
1     0
2     1, 3
3     2, 4, 5
4     6, 7, 8, 9
5     10, 11, 12, 13, 14
6     15, 16, 17, 18, 19, 20
7     21, 22, 23, 24, 25, 26, 27
====  ========================================================================

For sorted positions :math:`k \ge N_s`, the Q^H row, r_diag and inv_r are
zero, and every pair whose j is at or above :math:`N_s` is zero, so a record
of at most four streams holds zero in pairs 6 to 27. The
Q^H entries of antennas at or above :math:`N_a` are zero. An end token
produces a result with end_only set, subcarrier, bank and upload_last
copied, and every other field zero. Results and tokens leave in the order
in which they were accepted.

For unit-variance Rayleigh channels of at most four streams whose sorted R
has a condition number of at most 10, with MMSE on or off, every Q^H and R
entry lies within 2 LSB of a floating-point sorted QR of the same input, and
the check fails above 3 LSB (float accuracy check of the unit testbench,
``make test``). For 8x8 channels of five to eight streams under the same
conditions the limit is 4 LSB (mixed float accuracy check of the same
testbench). The error grows
with the condition number and with the size of the R entries. For a
near-singular channel the decomposition itself is ill-conditioned, so the
entries can differ widely from the floating-point result while staying
saturated and deterministic.

Timing
~~~~~~

The beats of a matrix carry the same parameters, subcarrier, bank and
upload_last. The parameters are stored from the column 0 beat, and every
beat is masked with its own. A matrix has four columns when
``params.n_streams`` is at most 4 and eight otherwise, and its last column
is column 3 or 7. The row processors, one per row k of R, form a systolic
chain. A four-column matrix passes through the first four, and each
processor keeps the state of several matrices at once, because the
reciprocal square root in the diagonal cell takes longer than the interval
between two rows. Matrices of at most four streams follow exactly the rules
of release 1.0 as long as no eight-column matrix is in the unit.
``req_ready_o`` is low while ``req_valid_i`` is low, and the acceptance of
a beat depends on its kind as listed in the following table.

=============  =============================================================
Beat           Accepted when
=============  =============================================================
column 0       one of six matrix buffers is free
other columns  always
last column    the order queue holds fewer than eight entries
end token      the order queue holds fewer than eight entries
=============  =============================================================

The resources of the unit are listed in the following table with the events
that take and release them. Every count is the one held at the start of a
cycle, so a resource released in cycle t can be taken again in cycle t + 1
at the earliest.

=====================  =============================  ===============================
Resource               Taken                          Released
=====================  =============================  ===============================
matrix buffer (6)      column 0 beat transfers        cycle u + 105 (four columns) or
                                                      u + 112 (eight columns)
order queue (8)        last column beat or token      matrix starts, or token takes
                       transfers                      its result entry
result entry (8)       matrix starts, or token takes  result transfers on rsp_o
                       its result entry
slot (5)               four-column matrix starts in   cycle u + 105 (row 7 issued)
                       cycle u
eight-column slot (4)  eight-column matrix starts in  cycle u + 112 (row 7 issued)
                       cycle u
=====================  =============================  ===============================

Four-column matrices start on a frame of 15 cycles and eight-column
matrices on a frame of 16 cycles. Both frames run from reset, so that the
frame positions of a cycle are the values of ``cycle`` modulo 15 and modulo
16. The head of the order queue is the oldest entry that has not started,
and an entry added in cycle t is the head in cycle t + 1 at the earliest. A
matrix at the head whose last column beat transferred in cycle t starts in
the first cycle u that meets every condition below.

* Four columns: u mod 3 = 0, slot (u mod 15)/3 is not taken, and no
  eight-column slot is taken.
* Eight columns: u mod 4 = 0, eight-column slot (u mod 16)/4 is not taken,
  and no slot of a four-column matrix is taken.
* If the most recent start was of the other width, at least 108 cycles have
  passed since it when it was a four-column matrix, and at least 116 when
  it was an eight-column matrix.
* :math:`u \ge t + 5`, the column sort being finished.
* Fewer than eight result entries are taken.

Row i of a four-column matrix enters processor 0 in cycle :math:`u + 1 +
15 i` and processor k in cycle :math:`u + 1 + 15 i + 14 k`. Row i of an
eight-column matrix enters processor 0 in cycle :math:`u + 1 + 16 i` and
processor k (k = 0 to 7) in cycle :math:`u + 1 + 16 i + 14 k`, as four
beats in consecutive cycles (columns 0 to 3 of R, columns 4 to 7 of R,
antennas 0 to 3 of Q^H, antennas 4 to 7 of Q^H). A slot released in cycle
u + 105 is next at the frame position of u in cycle u + 120, so a slot starts
a matrix at most every 120 cycles and five slots give one matrix every 24
cycles. An end token at the head takes a result entry in the first cycle in
which fewer than eight are taken, in any frame position.

Results leave in the order in which their entries were taken. The result of
a four-column matrix started in cycle u is offered on ``rsp_o`` from cycle
u + 165, that of an eight-column matrix from cycle u + 229, and that of a
token that took its entry in cycle u from cycle u + 1, in every case
not before the cycle after the previous result transferred. ``busy_o`` is
high from the cycle after the column 0 beat of a matrix, or the token,
transfers until the cycle in which its result transfers, and low from the
cycle after that if nothing else is inside. ``rsp_valid_o`` and every field
of ``rsp_o`` are driven by registers of the unit with no logic after them.

An eight-column slot released in cycle u + 112 is next at the frame
position of u in cycle u + 128, so four eight-column slots give one matrix
every 32 cycles, within the required 50.

With a full-rate input and ``rsp_ready_i`` held high, 1,024 four-column
matrices take 24,702 cycles from the first accepted beat to the last result,
against the required 25,600 (throughput run of the unit testbench, ``make
test``). 1,024 eight-column matrices take 32,913 cycles against the
required 51,200, eight symbol periods (eight-column throughput run of the
same testbench, ``make test``).
