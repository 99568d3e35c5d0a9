=====================================
Situla-SD Formal Proofs
=====================================

.. sectnum::

Method
======

The dispatch unit with its node pools, the tree search engine, the reorder
buffer and the admission rule of the input are proved
with SymbiYosys on reduced configurations. Each unit is instantiated in a
small wrapper under ``dv/formal`` that drives its inputs from free values,
restricts them to the behaviour that the interface specification allows of
the neighbouring units, and holds the properties as immediate assertions.
A full proof (engine ``abc pdr``) shows that a property holds in every
reachable state. A bounded proof (engine ``abc bmc3``) shows it for every
input sequence up to the stated number of cycles after reset, the depth,
and says nothing beyond it. Cover statements show that the cases the
properties speak about are reached, so that no result rests on
contradictory assumptions.

Where a datapath does not decide a property, its outputs are replaced by
free values (a cut point). The proof then holds for every value the datapath
could produce, which includes the values it does produce. The cut points
are listed with each unit.

Every property is also written as a concurrent assertion in a checker that
is bound into the unit of the top level, so that the bench can check it on
the full configuration. The checkers are listed in the
section Bench assertions.

All results are measured by ``make formal``, which runs ``dv/formal/run.sh``
and prints one line per proof. An undecided proof or a time-out counts as a
failure.

Configurations
==============

The reduced configurations are listed in the following table. Fields that
are not listed keep their values from ``SIT_CFG_SMALL``.

==============  ============================================================
Proof           Configuration
==============  ============================================================
Dispatch        2 engines of 2 contexts, QUEUE_DEPTH 4, ROB_DEPTH 64,
                ROB_SLACK 16
Search engine   2 contexts (the four pass slots are kept)
Reorder buffer  ROB_DEPTH 4, ROB_SLACK 2, symbols of 1 to 3 vectors,
                cadence 4 to 7, first slot 12 to 15 cycles after the symbol
                pulse
==============  ============================================================

Dispatch
========

The wrapper feeds arbitrary rotated vectors, R records, valid bits,
descriptors and slot pointers, and models the engine contexts as busy from
the cycle after their load until a free choice of the environment releases
them. Two vectors, A and B, are chosen freely among the accepted vectors
and marked in the low bits of their symbol index. Because A and B can be any
two vectors, a property stated for them holds for every pair.

The late test, the slot gate and the stop-time compare are cut points in
the order proof, so the order holds whatever the times are, and every head
can leave as a load or as an erasure. The products of
the prepare pipeline are cut points in both proofs, because they decide
nothing that is checked here. The progress proof keeps the slot gate open
(every slot 0, slot pointer 0), holds ``ers_ready_i`` high and keeps at
least one context free. A full proof of these properties did not finish
(section Limitations), so both are bounded.

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_a_once, a_b_once     a vector leaves (load or erasure beat 0) only     depth 25    pass
                       after it was accepted, and at most once
a_order                B never leaves before A                           depth 25    pass
a_single_leave         at most one vector leaves in a cycle              depth 25    pass
a_dec_pulse            ``vec_dec_valid_o`` pulses exactly when a         depth 25    pass
                       vector leaves
a_load_engine,         a load names an existing engine and context       depth 25    pass
a_load_ctx
a_load_free            no load goes to a busy context                    depth 25    pass
a_stop_busy            a deadline stop reaches only a busy context       depth 25    pass
a_no_budget_stop       without the pool environment,                     depth 25    pass
                       ``stop_o.budget`` is never raised
a_budget_busy          a budget stop reaches only a busy context         depth 25    pass
a_progress             while A waits, some vector leaves at least        depth 25    pass
                       every 12 cycles, so A leaves
=====================  ================================================  ==========  ======

Together, these properties mean that every accepted vector leaves the queue
exactly once, in order, as a load or an erasure. The cover task reaches an
erasure of A, a load of B after A has left, and a full queue while A waits.

Node pools
----------

The pool task (``POOL_ENV``) runs the same wrapper with one engine of two
contexts and a pooled descriptor in both applied slots, at least as large as
the first-leaf reserve of its symbol, as the commit check ensures. Symbols
of 8 to 64 vectors are admitted freely. The engine contexts follow the
search's own contract: a context passes only in its slot cycles, records
its first leaf with its L-th pass and reports it four cycles later, obeys a
budget pulse once it holds a leaf, and may end at any time, as a deadline
stop allows.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_pool_floor           an active pool never falls below its reserve by   depth 24    pass
                       more than the stated bound (the overshoot of the
                       exhausting cycle, the passes between the compare
                       and the obeyed pulse, and L passes of every
                       context still without a leaf)
=====================  ================================================  ==========  ======

The cover task reaches an exhausted pool, a budget pulse, a pass after the
pulse of a context without a leaf, and a first leaf after exhaustion. With
the allowed overshoot set to zero the proof finds a counterexample at step
17. With two engines a run to depth 30 did not finish within 25 minutes,
so the proof is bounded at one engine.

Search engine
=============

The wrapper loads contexts that are free, with ``n_levels`` of 2, 4, 6 or 8,
and drives the stop pulses and ``res_ready_i`` freely. Every data output of
the pass pipeline (PEDs, orders, indices, labels, residuals and centers)
and every output of the threshold unit (bound, thresholds and prune flags)
is a cut point. The valid bit, context, level and source of each pass stay exact.
The bounds below therefore hold for every outcome of the metric compares.

The properties are listed in the following table.

=======================  ==============================================  ==========  ======
Property                 Statement                                       Kind        Result
=======================  ==============================================  ==========  ======
a_levels_legal           a busy context holds 2, 4, 6 or 8 levels        full        pass
a_buffer_below           no buffer entry at or above ``n_levels`` is     full        pass
                         valid
a_forward_level          the forwarded node lies at or below the root    full        pass
a_select_level,          a pass expands a node at or below the root,     full        pass
a_select_buffer          and a buffer node strictly below it
a_expand_level,          every pass result belongs to a busy context     full        pass
a_expand_busy            whose search has not ended, inside its tree
a_no_pass_after_stop     after a deadline pulse to a busy context, no    full        pass
                         pass issues for it until its next load
a_stop_offered           five cycles after the pulse, the context is     full        pass
                         free or a result is on the port
a_stop_own_result        with no other context busy, five cycles after   full        pass
                         the pulse the port offers this context's
                         result or the context is free
a_result_owner,          a result is offered only for a busy context     full        pass
a_result_busy
a_valid_by_write         a buffer entry becomes valid only by the write  full        pass
                         of a pass, so a threshold round only clears
=======================  ==============================================  ==========  ======

The cover task reaches a valid buffer entry at level 7 of an eight-level
tree, a pass at level 0, and a stopped context whose result carries
``deadline_stop`` after more than two passes.

The result port belongs to the busy context with the lowest slot id, so a
stopped context behind an older search that is still running waits for it.
a_stop_offered is therefore stated for an idle port that belongs to the
stopped context, as in the search engine section.

Reorder buffer
==============

The wrapper admits symbols as the admission rules of the timing model allow
(windows in order, two symbols in flight, the pulse at least eight cycles
before the first close) and offers results for any vector of the two newest
symbols at any time, within the slot gate of the dispatch unit. The cycle
counter starts at zero. One slot W is chosen freely at reset, and its
result, if any, arrives once and carries W in its low LLR bits. The port is
held back freely.

Every LLR bit takes the same path through the RAM, the read buffer and the
port, so the checks compare the low 16 bits and the top byte of
``m_axis_tdata``, and the other LLR bits are left out of the model.

The properties are listed in the following table. A result of "none"
means that the case does not occur within the depth.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_symbol_room          every symbol pulse finds room in the symbol       depth 22    pass
                       queue
a_hold_valid,          a shown beat stays on the port, unchanged,        depth 22    pass
a_hold_data            until it transfers
a_first_beat,          beats leave in slot order: the next vector of     depth 22    pass
a_next_vector,         the symbol, or vector 0 of the next symbol after
a_next_symbol          ``tlast``
a_drop_restart,        a beat after a drop starts a later symbol at      depth 22    none
a_drop_forward         vector 0 (no drop occurs within the depth)
a_watch_once           the beat of W is shown at most once               depth 22    pass
a_watch_data,          a result of W accepted in time leaves with its    depth 22    pass
a_watch_flags          own LLRs, erasure and early_stop flags
a_watch_missing        without an accepted result, W leaves as a         depth 22    pass
                       missing erasure with zero LLRs
a_watch_last           ``tlast`` marks the last vector of the symbol     depth 22    pass
a_watch_on_time,       with ``m_axis_tready`` held high, the beat of W   depth 22    pass
a_watch_not_early      is shown exactly in the cycle of its slot
=====================  ================================================  ==========  ======

Together, the order properties and the on-time property mean that a slot
that is written and not dropped gives exactly one beat. The cover task, run
to 32 cycles, reaches a written and a missing beat of W, the last beat of a
second symbol, a beat shown after a drop (cycle 30), and a written W shown
after a drop.

Input admission
===============

The admission rule of ``sit_ingress`` is proved with its cycle counter
reduced to 8 bits (``CYCLE_W`` 8), so the counter wraps every 256 cycles and
the proof covers the states after any number of wraps. The wrapper drives
data beats, the pending descriptor, ``vec_ready_i`` and the busy inputs
freely and limits every descriptor to :math:`D + N C \le 127` with
:math:`N \ge 1`, so that a window fits in half of the reduced range, as
every window of the product fits in half of the 32-bit range. The
configuration is the small one with a data FIFO of 4 vectors.

A reference in the wrapper follows the timing model, not the unit. It keeps
the last slot of each of the two previous symbols as a counter value with a
flag that clears in the cycle after the counter equals that slot, and
evaluates every rule of the admission table of the input section for the
current cycle. The admission task offers data beats only. The flip task
also offers channel beats and follows the active bank.

Both tasks are full proofs by k-induction (engine ``smtbmc`` with
bitwuzla, induction depth 4). An ``abc pdr`` run of the admission task had
not finished after about four minutes and was stopped. The induction needs lemmas that tie the
counters of the unit to the reference, for example that a window counter
holds the last slot minus the cycle minus one while its slot lies ahead.
Every lemma is proved together with the properties.

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_admit_rules          for every offered start beat, ``s_axis_tready``   full        pass
                       equals the conjunction of the admission rules
                       (spacing, stable descriptor, room, windows in
                       order, two symbols, channel written)
a_t_first              every admitted symbol carries :math:`t + D`       full        pass
                       modulo :math:`2^{CYCLE\_W}`
a_flip_idle            a flip finds the channel FIFO, ``sit_qrd`` and    full        pass
                       the write sequencer empty in the cycle before,
                       and ``chan_valid_o`` low
a_no_stale             no matrix or end token of the bank that started   full        pass
                       draining at a flip is sent to ``sit_qrd`` before
                       an upload starts on that bank
=====================  ================================================  ==========  ======

The cover tasks use ``CYCLE_W`` 5, so that the counter wraps every 32
cycles within their depth of 48. They reach a start held by a window whose
last slot lies beyond the wrap (step 22), a start admitted so long after
the last slot of the symbol before that a plain compare would place that
slot in the future (step 20), a flip that discards the upload open on the
bank that starts draining (step 7), and a matrix of a new upload on a bank
after such a flip (step 8).

A copy of ``sit_ingress`` whose window counters keep counting down past
−1 instead of stopping there, the fault of design review row 15, was run
once by hand. It is a deliberate test bug on a copy and not part of ``make
formal``. It fails the induction, and a bounded run from reset at
``CYCLE_W`` 5 fails lemma l_last2_sign at step 18.

The checker ``sit_fv_ingress_sva.sv`` holds the admission, flip and stale
properties as concurrent assertions at the full counter width, with the
channel FIFO part of the channel rule taken from the unit's own empty flag.
It binds itself into ``sit_ingress``. The room rule of the reference, in
the proof and in the checker, counts vectors from the unit's accept event
and its output handshake.

Results
=======

The proofs measured by ``make formal`` are listed in the following table.
They run in parallel, each under a limit of 570 seconds, and the whole run
takes about seven minutes on eight processors. The times grow several-fold
when the proofs share the processors, and a proof that runs alone finishes
much sooner.

================  ==================  =====  ===========  ======
Proof             Kind                Depth  Time (s)     Result
================  ==================  =====  ===========  ======
sched_order       bounded             25     296          pass
sched_progress    bounded             25     255          pass
sched_cover       covers (3)          24     173          pass
sched_pool        bounded             24     73           pass
sched_pool_cov    covers (4)          24     ---          pass
tse               full proof          ---    401          pass
tse_cover         covers (4)          24     372          pass
reorder           bounded             22     368          pass
reorder_cover     covers (5)          32     405          pass
ingress_admit     full proof          ---    104          pass
ingress_flip      full proof          ---    100          pass
ingress_cover     covers (2)          48     49           pass
flip_cover        covers (2)          48     18           pass
================  ==================  =====  ===========  ======

Bench assertions
================

The checkers in the following table hold the same properties as
concurrent assertions, on the full configuration and the real neighbours of
each unit. They check every vector and every slot, not only A, B and W. The
file ``dv/formal/sit_fv_bind.sv`` binds them into the units, and
``dv/formal/sva.f`` lists the files for the bench. The ingress checker binds
itself.

=========================  =================  ===============================================
File                       Bound into         Properties
=========================  =================  ===============================================
sit_fv_sched_sva.sv        ``sit_sched``      order against a list of accepted tags, single
                                              leave, ownership, stops, progress while the
                                              gate is open, the erasure port ready and a
                                              context free
sit_fv_tse_sva.sv          ``sit_tse``        stack bounds, no pass after a stop, result
                                              within five cycles
sit_fv_reorder_sva.sv      ``sit_reorder``    hold, order, content of every slot, missing
                                              beats, ``tlast``, timing with the port ready
sit_fv_ingress_sva.sv      ``sit_ingress``    admission rules, idle channel path at a flip,
                                              no stale matrix after a flip
=========================  =================  ===============================================

Limitations
===========

The limits of these results are listed below.

* The dispatch and reorder proofs are bounded. A full proof with
  ``abc pdr`` was run for the dispatch order and progress properties for
  about 13 minutes, and for the reorder properties for about 7 minutes, and
  did not finish. These runs remain in the proof files (tasks
  ``order_prove``, ``progress_prove`` and ``prove``) and are not part of
  ``make formal``. Beyond the stated depth nothing is proved for these two
  units.
* At depth 22 the reorder proof covers the first two symbols, held and
  ready ports and written and missing slots, but no drop. A drop with
  ``ROB_SLACK`` 2 first appears on the port at cycle 30, so the drop
  properties (a_drop_restart, a_drop_forward) are not exercised by the
  bounded proof. The cover task shows that the case is reachable, and the
  bench assertions check it in tests that drop.
* All results hold for the reduced configurations only. The bench
  assertions carry the same properties to the full configuration, but only
  for the traffic of the tests.
* The search engine proof treats the pass arithmetic as free, so it says
  nothing about the metrics or the returned leaf. Those are checked against
  the reference model by the tests.
* The stop properties use the five-cycle bound of the search engine
  section. The constant ``STOP_BOUND`` of the package (8) is not referred to
  by any unit section and is not checked.
* The checkers are not yet in the bench file list, so ``make test`` does not
  run them. Adding ``-f dv/formal/sva.f`` to it enables them in every test.
  They were compiled with the bench and run in the simulator on the tests
  identity_hard and random_basic, where none of them fired.
