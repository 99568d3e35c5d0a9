Input, channel memory and rotation (sit_ingress, sit_chmem, sit_rot)
--------------------------------------------------------------------

Three units carry a beat from ``s_axis`` to the scheduler. ``sit_ingress``
checks the framing, admits symbols, tags every data vector and sends channel
matrices to the QR decomposition. ``sit_chmem`` holds the two channel banks
and their states. ``sit_rot`` computes :math:`\tilde y = Q_1^H y` for every
data vector. In this section t is the cycle in which the beat in question
transfers on ``s_axis``, and every cycle number is a value of ``cycle``.

Ports
~~~~~

The ports of ``sit_ingress`` are listed in the following table, apart from
``clk``, ``rst_n`` and the ``s_axis`` port of the top. ``chan_t`` and
``vec_t`` are ``sit_chan_req_t`` and ``sit_vec_req_t``.

==================  ================  =========  =====================================
Port                Width or type     Direction  Description
==================  ================  =========  =====================================
cycle_o             32                out        free-running cycle counter
cur_sym_o           16                out        index the next admitted symbol takes
pending_i           sit_pending_t     in         pending descriptor, derived
commit_i            sit_commit_t      in         commit in check or derivation, and
                                                 its apply index
qrd_params_i        sit_qrd_params_t  in         channel parameters of the last commit
apply_o             1                 out        pending descriptor applies, one cycle
apply_slot_o        1                 out        applied slot to write
upload_start_o      1                 out        upload starts in the target bank
upload_shape_o      sit_shape_t       out        stream and antenna counts of that
                                                 upload, with ``upload_start_o``
target_bank_i       1                 in         bank that is not active
target_state_i      sit_bank_e        in         state of that bank
flip_o              1                 out        active bank flips, one cycle
active_bank_i       1                 in         active bank
active_complete_i   1                 in         complete flag of the active bank
active_shape_i      sit_shape_t       in         upload shape of the active bank
chan_wr_busy_i      1                 in         chmem writes a matrix
qrd_busy_i          1                 in         a matrix or token is in sit_qrd
vec_inc_valid_o     1                 out        a vector was tagged with a bank
vec_inc_bank_o      1                 out        that bank
chan_valid_o        1                 out        column beat or end token valid
chan_ready_i        1                 in         column beat or end token ready
chan_o              chan_t            out        column beat or end token
vec_valid_o         1                 out        data vector valid
vec_ready_i         1                 in         data vector ready
vec_o               vec_t             out        data vector and tag
sym_valid_o         1                 out        symbol admitted, one cycle
sym_o               sit_sym_info_t    out        symbol fields
events_o            sit_events_t      out        framing_err, bank_err, admit_hold,
                                                 symbol_in, vector_in
==================  ================  =========  =====================================

The ports of ``sit_chmem`` are listed in the following table, apart from
``clk`` and ``rst_n``. ``wr_t`` is ``sit_qrd_rsp_t``.

===================  ============  =========  =========================================
Port                 Width or      Direction  Description
                     type
===================  ============  =========  =========================================
wr_valid_i           1             in         matrix result or end token valid
wr_ready_o           1             out        matrix result or end token ready
wr_i                 wr_t          in         matrix result or end token
qh_rd_en_i           1             in         Q^H row read
qh_rd_bank_i         1             in         bank to read
qh_rd_sc_i           10            in         subcarrier to read
qh_rd_row_i          2             in         row pair to read
qh_rd_data_o         512           out        rows 2r and 2r + 1 of pair r, one
                                              cycle after the read
qh_rd_sc_valid_o     1             out        valid bit, one cycle after the read
rrec_rd_en_i         1             in         R record read
rrec_rd_bank_i       1             in         bank to read
rrec_rd_sc_i         10            in         subcarrier to read
rrec_rd_data_o       sit_rrec_t    out        record, one cycle after the read
rrec_rd_sc_valid_o   1             out        valid bit, one cycle after the read
upload_start_i       1             in         upload starts in the target bank
upload_shape_i       sit_shape_t   in         stream and antenna counts of that
                                              upload
target_bank_o        1             out        bank that is not active
target_state_o       sit_bank_e    out        state of that bank
flip_i               1             in         active bank flips
active_bank_o        1             out        active bank
active_complete_o    1             out        complete flag of the active bank
active_shape_o       sit_shape_t   out        upload shape of the active bank
wr_busy_o            1             out        a matrix result is being written
bank_state_o         2 sit_bank_e  out        state of banks 0 and 1
vec_inc_valid_i      1             in         a vector was tagged with a bank
vec_inc_bank_i       1             in         that bank
vec_dec_valid_i      1             in         a vector was dispatched or erased
vec_dec_bank_i       1             in         its bank
events_o             sit_events_t  out        zero
===================  ============  =========  =========================================

The ports of ``sit_rot`` are listed in the following table, apart from
``clk`` and ``rst_n``. ``req_t`` and ``rsp_t`` are ``sit_vec_req_t`` and
``sit_rvec_t``.

==================  ============  =========  ===============================
Port                Width or      Direction  Description
                    type
==================  ============  =========  ===============================
req_valid_i         1             in         data vector valid
req_ready_o         1             out        data vector ready
req_i               req_t         in         data vector and tag
qh_rd_en_o          1             out        Q^H row read
qh_rd_bank_o        1             out        bank to read
qh_rd_sc_o          10            out        subcarrier to read
qh_rd_row_o         2             out        row pair to read
qh_rd_data_i        512           in         row pair read in the previous
                                               cycle
qh_rd_sc_valid_i    1             in         its valid bit
rsp_valid_o         1             out        rotated vector valid
rsp_ready_i         1             in         rotated vector ready
rsp_o               rsp_t         out        rotated vector and tag
==================  ============  =========  ===============================

The cycle counter, the slot times and the window counters of
``sit_ingress`` are ``CYCLE_W`` bits wide (parameter, default 32), the
window counters at most 24 bits. Only the formal proofs reduce
``CYCLE_W``, so that the counter wraps within a short trace.

Input acceptance
~~~~~~~~~~~~~~~~

Every condition that drives ``s_axis_tready`` is held in a register, except
the kind and sos bits of TUSER, which select between them, and a comparison
of ``pending_o`` with its value in the previous cycle. Two values of
``pending_o`` are equal when both have ``pending`` clear or when every field
is equal, because the other fields count only while a descriptor is
pending. The value of ``s_axis_tready`` in cycle t is given in the following
table.

===================  =========================================================
Beat offered         ``s_axis_tready`` is high in cycle t when
===================  =========================================================
channel beat         the channel FIFO can take a beat, fewer than two end
                     tokens wait, no flip occurred in t-1 and the bank that
                     is not active was not draining in t-1
data beat, sos 0     fewer than V vectors are held in ingress after t-1
data beat, sos 1     the admission rules below hold for cycle t
===================  =========================================================

The channel FIFO can take a beat when a matrix is being assembled or when
fewer than ``CFG.CHAN_FIFO_MATRICES`` complete matrices are stored. A beat
that is later found to be in error still needs this room to transfer. V is
``CFG.DATA_FIFO_VECTORS``, and the vectors held in ingress are those in the
data FIFO and in the two stages in front of it. Because channel beats wait while the target bank drains, an
upload whose first beat must wait for a free bank holds every later beat of
the stream, and so does any channel beat offered in that time.

``s_axis_tready`` is low while ``rst_n`` is low. The registers behind it
reset to their idle values, so a beat offered in cycle 0 transfers under
the same rules as any other.

Data framing
~~~~~~~~~~~~

A data beat with sos set starts a symbol and closes the one before it. A
start that finds no applied and no pending descriptor is discarded with a
framing error, and it also closes the open symbol. Every other start is
admitted, even when its own index is out of range. Vectors are then
accepted in rising index order. The response to a data beat is given in the
following table, where n is the index in TUSER, N the vector count of the
open symbol and m the lowest index still accepted (0 at the start, then one
above the last accepted index).

===========================================  =================================
Data beat                                    Response
===========================================  =================================
sos 1, no descriptor                         discarded, framing error, no
                                             symbol open
sos 1, :math:`n < N`                         symbol admitted, vector accepted
sos 1, :math:`n \ge N`                       symbol admitted, beat discarded,
                                             framing error
sos 0, no open symbol                        discarded, framing error
sos 0, :math:`m \le n < N`                   vector accepted, :math:`m = n+1`
sos 0, :math:`n < m` or :math:`n \ge N`      discarded, framing error
===========================================  =================================

Channel framing
~~~~~~~~~~~~~~~

Channel beats are checked as uploads of matrices. Data beats may be placed
between the columns of a matrix and do not disturb it. Every upload, started
or discarded, takes its stream count from ``qrd_params_i.n_streams`` at its
first beat, and its matrices have C columns, where C = 4 for a stream count
of at most 4 and C = 8 otherwise. The column index of a beat is
``{column_hi, column}`` of TUSER. A matrix starts at its column 0 beat, which
carries the first and last markers, and is complete when columns 1 to C − 1
have followed in rising order. Its subcarrier index is taken from the column
0 beat. A channel beat that is not the next column of the matrix being
assembled discards that matrix with a framing error. A missing, repeated or
out-of-order column is such a beat, and so is a column of 4 or more in an
upload of four-column matrices. If the discarded matrix carried the last
marker, its upload ends there. The response to a channel beat is given in
the following table.

====================================  =========================================
Channel beat                          Response
====================================  =========================================
column 0, first marker                an open upload ends (end token), then a
                                      new upload opens: started if the bank
                                      that is not active is free, discarded
                                      with a bank error otherwise
column 0, no first marker, upload     a new matrix starts
open
column 0, no first marker, no         discarded, framing error
upload open
next column of the matrix             stored; column C − 1 completes the
                                      matrix, and a last marker ends the
                                      upload
any other column                      discarded with the partial matrix,
                                      framing error
====================================  =========================================

A column 0 beat that interrupts a partial matrix counts one framing error
in all and is then handled as a column 0 beat. A discarded upload is checked in the
same way, and its matrices are dropped instead of stored. It opens no bank,
so it needs no end token.

A started upload latches ``qrd_params_i`` and the target bank at its first
beat, and ``upload_start_o`` pulses in cycle t with ``upload_shape_o``
holding the stream and antenna counts of ``qrd_params_i``. Complete matrices
of a started upload are stored in the channel FIFO, which holds two
eight-column matrices, and are forwarded as C column beats with
``col_idx`` 0 to C − 1 and ``upload_last`` on every beat of the last
matrix. An upload that
ends in any other way, because its last matrix was discarded or a first
marker arrived while it was open, queues an end token (``end_only`` and
``upload_last`` set) behind the matrices already stored. Tokens wait in a
queue of two. A complete matrix or token is offered to ``sit_qrd`` from
cycle t+1 after the beat that completed it.

A flip can leave an upload open on the bank that becomes draining. From
that flip on, the upload is treated as discarded, so its later matrices are
dropped and it ends without an end token. Its bank can then drain, and a
later upload that starts there is not marked complete by a stale token.

No matrix of an upload discarded at a flip is inside the channel path at
that time. A symbol whose descriptor carries a new channel is admitted only
when the channel FIFO, ``sit_qrd`` and the write sequencer of ``sit_chmem``
were empty in the cycle before (rule channel written below), and no channel
beat transfers in the cycle of the flip. Every matrix of the upload that was
completed before the flip has therefore been written into its bank while
that bank was still active and incomplete, and no column beat that
transfers after the flip is stored. A result that reaches ``sit_chmem``
always belongs to the upload that last started on its bank, so a bank that
drains and starts a new upload never receives a matrix of an earlier
upload. For this reason results carry no upload tag, and ``sit_chmem``
writes every result it accepts.

Admission
~~~~~~~~~

The admission rules are evaluated one cycle ahead into a register. The sos
beat offered in cycle t transfers only when every rule in the following
table holds.

====================  ========================================================
Rule                  Condition
====================  ========================================================
spacing               no symbol was admitted in t-1 or t-2
stable descriptor     ``pending_o`` is equal in t-2, t-1 and t
descriptor ready      in cycle t-1, ``commit_i.busy`` was low, or a
                      descriptor had been applied since reset and
                      :math:`(s - a) \,\mathrm{mod}\, 2^{16} \ge 2^{15}`,
                      with s = ``cur_sym_o`` and a = ``commit_i.apply_idx``
room                  fewer than V vectors are held in ingress after t-1
windows in order      if the last slot of symbol k-1 is at or after t,
                      :math:`t + D(k) \ge t_{last}(k-1) + C(k-1)`
K-best order          if symbol k or k-1 is K-best and the last slot of symbol
                      k-1 is at or after t, :math:`t + D(k) - X(k) \ge
                      t_{last}(k-1) - X(k-1) + C(k-1)`, with :math:`X =
                      L_{KB}` for K-best and :math:`X = 16 + 8 N_s` otherwise
two symbols           the last slot of symbol k-2 is before t
channel written       if the applying descriptor has a new channel: in cycle
                      t-1 the channel FIFO held no complete matrix and no
                      end token, none was added in t-1, and ``qrd_busy_i``
                      and ``chan_wr_busy_i`` were low
====================  ========================================================

The rule descriptor ready holds back a start to which a commit that is still
being checked or derived would apply, and lets any other start through.
After such a commit is accepted, its pending flag keeps the start back for
two more cycles under the rule stable descriptor, so the start transfers no
earlier than cycle s + 87 of a commit with its setup cycle in s, and the
descriptor applies to it. A start in cycle s + 1 is not yet held (Registers
and counters, section Simultaneous requests). A commit that fails its first
check is busy in cycle s + 1 only, so a start to which it would have
applied is held in cycle s + 2 and can transfer from cycle s + 3. One that
fails its second check holds such a start in cycles s + 2 and s + 3.

When no descriptor is applied or pending, only the rules spacing, stable
descriptor, descriptor ready and room apply, and the beat is discarded. Otherwise the pending descriptor applies when it
is pending and either none has been applied since reset or
:math:`(s - a) \,\mathrm{mod}\, 2^{16} < 2^{15}`, where s is ``cur_sym_o`` and a its
apply index. Every cycle in which a sos beat is offered and not taken
raises ``admit_hold``. The window of a symbol is tracked by counters that
start at admission and stop at the last slot, so no window reopens after an
idle input. Partial matrices do not delay a new channel. Their remaining
columns are written into the bank after it has become active, where its
symbols are erased until the upload ends.

Symbol and vector tags
~~~~~~~~~~~~~~~~~~~~~~

At admission in cycle t, ``apply_o`` pulses if the pending descriptor
applies, with ``apply_slot_o`` naming the older applied slot, and
``flip_o`` pulses if that descriptor has a new channel. ``cur_sym_o``
increments at the end of cycle t. The symbol fields are given in the
following table. They appear on ``sym_o`` with ``sym_valid_o`` in cycle
t+1.

==========  ==================================================================
Field       Value
==========  ==================================================================
sym_idx     ``cur_sym_o`` in cycle t
slot_base   0 for the first symbol after reset, then :math:`b(k-1) + N(k-1)`
n_vec       N of the applying descriptor
t_first     :math:`t + D`
cadence_c   C of the applying descriptor
desc_slot   ``apply_slot_o`` if a descriptor applies, else that of symbol k-1
bank        ``active_bank_i`` in cycle t+1
pool_sel    0 for the first symbol after reset, toggled at every admission
chan_bad    ``active_complete_i`` low in cycle t+1, or the stream or antenna
            count of the symbol's descriptor different from
            ``active_shape_i`` in cycle t+1
==========  ==================================================================

The symbol's descriptor is the one that applies at its admission, or the
one applied to symbol k − 1 when none applies.

An accepted vector with index n carries the tag in the following table.

==========  ==================================================================
Field       Value
==========  ==================================================================
slot        :math:`b(k) + n \,\mathrm{mod}\, 2^{16}`
sym_idx     that of its symbol
vec_idx     n, also the subcarrier it is rotated with
desc_slot   that of its symbol
bank        that of its symbol
pool_sel    that of its symbol
chan_bad    that of its symbol
t_slot      :math:`T_0 + D + nC \,\mathrm{mod}\, 2^{32}`
==========  ==================================================================

A vector that transfers in cycle t pulses ``vec_inc_valid_o`` with its bank
in cycle t+1, passes a multiply stage and an add stage, and is written into
the data FIFO at the end of cycle t+2. It is offered on ``vec_o`` from
cycle t+3 when the FIFO was empty. Events ``framing_err``, ``bank_err``,
``symbol_in`` and ``vector_in`` pulse in cycle t.

Channel banks
~~~~~~~~~~~~~

Each bank holds ``CFG.NUM_SUBCARRIERS`` x 4 words of two :math:`Q_1^H`
rows each (row pair r holds rows 2r and 2r + 1, row 2r in the lower 256
bits), one R record per subcarrier, a valid bit per subcarrier, a complete
flag, the shape of its upload and a count of vectors that ingress has tagged
with it and the scheduler has not yet dispatched or erased. After reset
both banks are free, bank 1 is active, and the counts and shapes are
zero. The transitions are given in the following table,
each taking effect at the end of the cycle named.

=========================================  ====================================
Event in cycle x                           Effect from cycle x+1
=========================================  ====================================
``upload_start_i``                         target bank loading, valid bits and
                                           complete flag cleared, shape set to
                                           ``upload_shape_i``
``flip_i``                                 target bank active, the old active
                                           bank draining if it was active,
                                           active pointer flipped
end token transfers from ``sit_qrd``       complete flag of its bank set,
                                           loading becomes loaded
draining bank with a count of zero         free, valid bits and complete flag
                                           cleared
=========================================  ====================================

A matrix result that transfers in cycle w is written as Q^H row pairs 0 to
3 in cycles w+1 to w+4 and its R record in cycle w+1, whatever its stream
count. The rows of a four-stream result above row 3 are zero. At the end of cycle w+4
its valid bit is set and, when it carries ``upload_last``, the complete flag
is set and loading becomes loaded. ``wr_busy_o`` is high in cycles w+1 to
w+4 and ``wr_ready_o`` is low in them. A bank is never written in a cycle in
which it is read. The states guarantee this. A bank receives writes only
from the upload that cleared its complete flag, until that upload ends, and
vectors of a symbol that starts while the flag is clear issue no reads. A
new upload can clear the flag again only after the bank has drained, when
every vector that read it has been dispatched or erased.

Both read ports return data and the valid bit of the addressed subcarrier
one cycle after the request. Reads of a subcarrier that was never written
return undefined data with the valid bit clear.

Rotation
~~~~~~~~

For every vector ``sit_rot`` reads row pairs 0 to 3 of :math:`Q_1^H` at
subcarrier ``vec_idx`` of the vector's bank in four consecutive cycles,
whatever the stream count, and forms, for each row k from 0 to 7, the sum of
eight complex products :math:`\sum_i q_{ki} y_i`. Sixteen complex
multipliers form the two rows of a pair in one cycle. A product of a Q1.14 entry and a Q3.12 sample has
26 fraction bits, and the sums are exact. Each real and imaginary sum x is
rounded to 16 fraction bits as :math:`\lfloor (x + 2^9) / 2^{10} \rfloor`
for :math:`x \ge 0` and :math:`\lfloor (x + 2^9 - 1) / 2^{10} \rfloor` for
:math:`x < 0`, which rounds half away from zero, and saturated to 28 bits.
The result is placed in ``ytilde[k]`` in sorted stream order.

A vector with ``chan_bad`` set issues no read and leaves with every
``ytilde`` zero. A vector whose valid bit, read with pair 0, is clear leaves
with ``chan_bad`` set and every ``ytilde`` zero.

The pipeline has a read stage, a register for the read data, a multiply
stage, a stage that forms the real and imaginary parts, three adder tree
stages and a rounding stage. A vector accepted in cycle a issues its reads
in cycles a+1 to a+4, and its result is written into a four-entry output
FIFO at the end of cycle a+11, so it is offered on ``rsp_o`` from cycle
a+12 when that FIFO was empty. The FIFO keeps its head in a register, which
is loaded at the clock edge at which a vector becomes the head, and
``rsp_o`` is driven straight from that register. While ``rsp_valid_o`` is
low, ``rsp_o`` holds an earlier vector or an unknown value and must not be
taken. ``req_ready_o`` is high again in cycle a+4, so vectors are accepted
at most once every four cycles. A vector is
accepted only while the vectors in flight and those in the output FIFO
number fewer than four.

Latencies
~~~~~~~~~

The cycle at which each output follows its input is given in the following
table.

=============================================  ====================  =====
From                                           To                    Cycle
=============================================  ====================  =====
sos beat transfers in cycle t                  ``apply_o``           t
sos beat transfers in cycle t                  ``flip_o``            t
first beat of a started upload in cycle t      ``upload_start_o``    t
data beat transfers in cycle t                 ``vec_inc_valid_o``   t+1
sos beat transfers in cycle t                  ``sym_valid_o``       t+1
data beat in cycle t, data FIFO empty          ``vec_valid_o``       t+3
last column or token queued in t, FIFO head    ``chan_valid_o``      t+1
rot accepts a vector in cycle a                ``rsp_valid_o``       a+12
read request in cycle x                        read data             x+1
matrix result transfers in cycle w             valid bit             w+5
end token transfers in cycle w                 complete flag         w+1
=============================================  ====================  =====

With every ready high, a vector whose beat transfers in cycle t reaches
``sit_sched`` in cycle t+15.
