=====================================
Situla-SD Formal Proofs
=====================================

.. sectnum::

Method
======

The dispatch unit, the tree search engine and the reorder buffer are proved
with SymbiYosys on reduced configurations. Each unit is instantiated in a
small wrapper under ``dv/formal`` that drives its inputs from free values,
restricts them to the behaviour that the interface specification allows of
the neighbouring units, and holds the properties as immediate assertions.
A full proof (engine ``abc pdr``) shows that a property holds in every
reachable state. A bounded proof (engine ``abc bmc3``) shows it for every
input sequence up to the stated number of cycles after reset and says
nothing beyond. Cover statements show that the cases the properties speak
about are reached, so that no result rests on contradictory assumptions.

Where a datapath does not decide a property, its outputs are replaced by
free values (a cut point). The proof then holds for every value the datapath
could produce, which includes the values it does produce. The cut points
are listed with each unit.

Every property is also written as a concurrent assertion in a checker that
is bound into the unit of the top level, so that the bench checks it on
the full configuration in every test. The checkers are listed in the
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
                cadence 4 to 7, first slot 12 to 16 cycles after the symbol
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
the order proof, so the order holds whatever the times are. The products of
the prepare pipeline are cut points in both proofs, because they decide
nothing that is checked here. The progress proof keeps the slot gate open
(every slot 0, slot pointer 0), holds ``ers_ready_i`` high and keeps at
least one context free.

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_a_once, a_b_once     a vector leaves (load or erasure beat 0) only     full        RESULT_ORDER
                       after it was accepted, and at most once
a_order                B never leaves before A                           full        RESULT_ORDER
a_single_leave         at most one vector leaves in a cycle              full        RESULT_ORDER
a_dec_pulse            ``vec_dec_valid_o`` pulses exactly when a         full        RESULT_ORDER
                       vector leaves
a_load_engine,         a load names an existing engine and context       full        RESULT_ORDER
a_load_ctx
a_load_free            no load goes to a busy context                    full        RESULT_ORDER
a_stop_busy            a deadline stop reaches only a busy context       full        RESULT_ORDER
a_no_budget_stop       ``stop_o.budget`` is never raised                 full        RESULT_ORDER
a_progress             while A waits, some vector leaves at least        full        RESULT_PROGRESS
                       every 12 cycles, so A leaves
=====================  ================================================  ==========  ======

Search engine
=============

The wrapper loads contexts that are free, with ``n_levels`` of 2, 4, 6 or 8,
and drives the stop pulses and ``res_ready_i`` freely. Every data output of
the pass pipeline (PEDs, orders, indices, residuals and centers) is a cut
point. The valid bit, context, level and source of each pass stay exact.
The bounds below therefore hold for every outcome of the metric compares.

The properties are listed in the following table.

=======================  ==============================================  ==========  ======
Property                 Statement                                       Kind        Result
=======================  ==============================================  ==========  ======
a_levels_legal           a busy context holds 2, 4, 6 or 8 levels        full        RESULT_TSE
a_buffer_below           no buffer entry at or above ``n_levels`` is     full        RESULT_TSE
                         valid
a_forward_level          the forwarded node lies at or below the root    full        RESULT_TSE
a_select_level,          a pass expands a node at or below the root,     full        RESULT_TSE
a_select_buffer          and a buffer node strictly below it
a_expand_level,          every pass result belongs to a busy context     full        RESULT_TSE
a_expand_busy            whose search has not ended, inside its tree
a_no_pass_after_stop     after a deadline pulse to a busy context, no    full        RESULT_TSE
                         pass issues for it until its next load
a_stop_offered           five cycles after the pulse, the context is     full        RESULT_TSE
                         free or a result is on the port
a_stop_own_result        with no other context busy, five cycles after   full        RESULT_TSE
                         the pulse the port offers this context's
                         result or the context is free
a_result_owner,          a result is offered only for a busy context     full        RESULT_TSE
a_result_busy
=======================  ==============================================  ==========  ======

The cover task reaches a valid buffer entry at level 7 of an eight-level
tree, a pass at level 0, and a stopped context whose result carries
``deadline_stop`` after more than two passes.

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

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_symbol_room          every symbol pulse finds room in the symbol       BMC_DEPTH   RESULT_ROB
                       queue
a_hold_valid,          a shown beat stays on the port, unchanged,        BMC_DEPTH   RESULT_ROB
a_hold_data            until it transfers
a_first_beat,          beats leave in slot order: the next vector of     BMC_DEPTH   RESULT_ROB
a_next_vector,         the symbol, or vector 0 of the next symbol after
a_next_symbol          ``tlast``
a_drop_restart,        a beat after a drop starts a later symbol at      BMC_DEPTH   RESULT_ROB
a_drop_forward         vector 0
a_watch_once           the beat of W is shown at most once               BMC_DEPTH   RESULT_ROB
a_watch_data,          a result of W accepted in time leaves with its    BMC_DEPTH   RESULT_ROB
a_watch_flags          own LLRs, erasure and early_stop flags
a_watch_missing        without an accepted result, W leaves as a         BMC_DEPTH   RESULT_ROB
                       missing erasure with zero LLRs
a_watch_last           ``tlast`` marks the last vector of the symbol     BMC_DEPTH   RESULT_ROB
a_watch_on_time,       with ``m_axis_tready`` held high, the beat of W   BMC_DEPTH   RESULT_ROB
a_watch_not_early      is shown exactly in the cycle of its slot
=====================  ================================================  ==========  ======

Together, the order properties and the on-time property mean that a slot
that is written and not dropped gives exactly one beat.

COVER_ROB

Bench assertions
================

The checkers in the following table hold the same properties as
concurrent assertions, on the full configuration and the real neighbours of
each unit. The file ``dv/formal/sit_fv_bind.sv`` binds them into the units,
and ``dv/formal/sva.f`` lists the four files for the bench.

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
=========================  =================  ===============================================

Limitations
===========

LIMITATIONS
