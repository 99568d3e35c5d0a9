=====================================
Situla-SD Formal Proofs
=====================================

.. sectnum::

Method
======

The dispatch unit with its node pools and its lane loads, the lane rule of
the K-best search, the tree search engine, the reorder buffer, the
admission rule of the input and the registered head of the shared FIFO are
proved with SymbiYosys on reduced configurations. Each unit is instantiated in a
small wrapper under ``dv/formal`` that drives its inputs from free values,
restricts them to the behaviour that the interface specification allows of
the neighbouring units, and holds the properties as immediate assertions.
A full proof shows that a property holds in every reachable state. It is
found either by ``abc pdr`` or by k-induction (engine ``smtbmc`` with
bitwuzla), for which the wrapper states lemmas that tie the unit's state to
its own bookkeeping, each proved together with the properties. A bounded
proof (engine ``abc bmc3``) shows a property for every input sequence up to
the stated number of cycles after reset, the depth, and says nothing beyond
it. Cover statements show that the cases the
properties speak about are reached, so that no result rests on
contradictory assumptions.

Where a datapath does not decide a property, its outputs are replaced by
free values (a cut point). The proof then holds for every value the datapath
could produce, which includes the values it does produce. The cut points
are listed with each unit.

Every property is also written as a concurrent assertion in a checker
that is bound into the unit of the top level, the dispatch rate in the
form of section Dispatch rate, so that the bench can check it on
the full configuration. The checkers are listed in the
section Bench assertions.

All results are measured by ``make formal``, which runs ``dv/formal/run.sh``
and prints one line per proof. An undecided proof or a time-out counts as a
failure. The runner starts the longest proofs first and keeps at most four
processors busy (``FORMAL_JOBS``), counting a k-induction as two because
its base case and its induction step run at once.

Tasks of one sby file whose script lines and source files are the same
elaborate the same model, for example ``tse`` and ``tse_cover``. The
runner builds each such model once per run with the script of the sby
file, just ahead of the first proof that needs it, and every proof of the
model reads it back as RTLIL. The mode, depth, engine and properties of
each proof are those of its own task. A proof whose model does not build
counts as a failure, and the runner prints one line per model with its
build time.

Configurations
==============

The reduced configurations are listed in the following table. Each unit
reads only a few fields of the configuration struct, and the fields that
the table leaves out are those of ``SIT_CFG_SMALL`` wherever the unit
under proof reads them.

===============  ============================================================
Proof            Configuration
===============  ============================================================
Dispatch         2 engines of 2 contexts, QUEUE_DEPTH 4, ROB_DEPTH 64,
                 ROB_SLACK 16, in every task including the pools. Three
                 lanes in the order and spacing tasks, one elsewhere. An
                 erasure queue of 128 entries, 4 in the erasure queue tasks
Lane rule        1, 2, 3 and 4 lanes
K-best lane      one ``sit_kbest_lane`` of the product, leaves of the last
                 stage cut
Search engine    one engine of 2 contexts (the four pass slots are kept)
Reorder buffer   ROB_DEPTH 4, ROB_SLACK 2, symbols of 1 to 3 vectors,
                 cadence 4 to 7, first slot 12 to 15 cycles after the symbol
                 pulse
Reorder drop     ROB_DEPTH 4, ROB_SLACK 1, symbols of 1 to 3 vectors,
                 cadence 4, first slot 12 cycles after the symbol pulse,
                 results for W only
Input admission  DATA_FIFO_VECTORS 4, cycle counter of 12 bits (5 bits in
                 the wrap cover tasks)
FIFO head        4-bit words, depth 4 and depth 3
===============  ============================================================

Dispatch
========

The wrapper feeds arbitrary rotated vectors, R records, valid bits,
descriptors and slot pointers, and models the engine contexts as busy from
the cycle after their load until a free choice of the environment releases
them. In the order, cover and spacing tasks every applied descriptor may
take the K-best policy in any cycle, and three lanes follow the lane rule
of the K-best search section: lane i is free in cycle d exactly when it was
not loaded in the cycles d − 14 to d. A vector leaves the head in its
decision cycle as a context load, a lane load or an erasure, and the
wrapper sees it in the cycle after, when the load copy ``load_o`` still
holds it and the load, the lane load or the erasure event is raised. Beat
0 of an erasure result is presented in the cycle of its event when the
erased vector finds the erasure queue empty, its gate open and the port
free, and later from the queue otherwise. Two vectors, A and B, are chosen freely among the accepted vectors
and marked in the low bits of their symbol index. Because A and B can be any
two vectors, a property stated for them holds for every pair.

The late test, the slot gates of the head and of the oldest erasure queue
entry, and the stop-time compare are cut points in the order proof, so the
order holds whatever the times are, every head can leave as a load or as
an erasure, and an erasure can wait in its queue for any number of cycles.
The products of
the prepare pipeline are cut points in both proofs, because they decide
nothing that is checked here. The progress proof keeps both slot gates open
(every slot 0, slot pointer 0), holds ``ers_ready_i`` high and keeps at
least one context free. It keeps the K-best policy out, because a K-best
head waits at the head for its t_kb by rule. A full proof of these
properties did not finish
(section Limitations), so both are bounded at depth 25. That depth lets A
enter behind a full queue, pass the six prepare stages and the head buffer
and leave as a load or an erasure, with B following, and lets the queue
pointers and the head buffer wrap. It does not cover longer histories, for
example a context that stays busy for more than 25 cycles. The erasure
queue holds its 128 entries in both tasks and cannot fill within that depth,
so the erasure queue tasks (section Erasure queue) run the same properties
with a queue of four entries.

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_a_once, a_b_once     a vector leaves the head (load, lane load or      depth 25    pass
                       erasure) only after it was accepted, and at most
                       once
a_order                B never leaves the head before A                  depth 25    pass
a_single_leave         at most one vector leaves the head in a cycle     depth 25    pass
a_dec_pulse            ``vec_dec_valid_o`` pulses exactly when a         depth 25    pass
                       vector leaves the head
a_ers_a_once,          beat 0 of the erasure result of A (of B) is       depth 25    pass
a_ers_b_once           presented only after A (B) left the head as an
                       erasure, at most once, and with the kind (late
                       or channel) of that erasure event
a_ers_order            the erasure result of B never comes before that   depth 25    pass
                       of A when both are erased
a_ers_decided          every erasure result follows an erasure event     depth 25    pass
                       that has no result yet
a_ers_capacity         no more erasure events wait for their results     depth 25    pass
                       than the erasure queue holds
a_load_engine,         a load names an existing engine and context       depth 25    pass
a_load_ctx
a_load_free            no load goes to a busy context                    depth 25    pass
a_kb_lane_exists,      a lane load names an existing lane that was       depth 25    pass
a_kb_lane_free         free in the cycle before
a_kb_no_engine_load    no context load comes with a lane load            depth 25    pass
a_stop_busy            a deadline stop reaches only a busy context       depth 25    pass
a_no_budget_stop       without the pool environment,                     depth 25    pass
                       ``stop_o.budget`` is never raised
a_budget_busy          a budget stop reaches only a busy context         depth 25    pass
a_progress             while A waits, some vector leaves the head at     depth 25    pass
                       least every 12 cycles, so A leaves
a_ers_progress         while an erasure event has no result yet, a new   depth 25    pass
                       erasure result is presented at least once in
                       every four cycles
=====================  ================================================  ==========  ======

Together, these properties mean that every accepted vector leaves the queue
exactly once, in order, as a context load, a lane load or an erasure,
across both modes, and that the erasure results follow in the order of
the erasures. The cover task reaches an erasure result of A (step 12), a
load of B after A has left, a lane load of B after A has left (step 13), a
full queue while A waits, two sixteen-level loads two cycles apart, a load
of B while the erasure of A waits in its queue (step 13), and the erasure
results of A and B in that order (step 16).

Erasure queue
-------------

The erasure queue tasks (``ersq_bmc`` and ``ersq_cover``) run the order
task with an erasure queue of four entries, set by the parameter
``ERS_DEPTH`` of the wrapper and of the unit, so that the queue fills within
the depth. Cut points, properties, engine and depth are those of the order
task. Both tasks pass (section Erasure queue proofs). The cover task
reaches, at step 20, an erasure head B that waits for room in the full
queue while the erasure of A waits in it, and at step 22 the erasure event
of B after that wait.

The two tasks are not in the list of ``make formal`` and were run by hand
with SymbiYosys (``sby sit_fv_sched.sby ersq_bmc`` and ``ersq_cover``).
Four deliberate test bugs were run once by hand on copies, outside the
repository and not part of any target, and each failed as listed in the
following table.

=======================================  ============  ===========================
Fault in the copy                        Task          Failed property
=======================================  ============  ===========================
the unit pushes into a full erasure      ersq_bmc      a_ers_capacity, step 22
queue
the register of the oldest entry         order_bmc     a_ers_a_once, step 18
reloads the entry that is sent
the erasure of the decision is sent      order_bmc     a_ers_a_once, step 17
while the queue holds entries
the wrapper allows two idle cycles       progress_bmc  a_ers_progress, step 20
between erasure results instead of
three
=======================================  ============  ===========================

The concurrent assertions of the unit check the queue in the bench: no
push into a full queue, the count against both pointers, the register of
the oldest entry against the entry at the read pointer, every entry sent
from the queue against a model in decision order and entered before the
cycle in which it is sent, a direct send only from an empty queue and
never also pushed, an erasure head with room leaving at once, a sent
result inside the slot gate, a new result only when the port is free, and
the next-erasure slot placed on the port after the last beat.

Deadline margin
---------------

The deadline task (``DEADLINE``) keeps the late test and the stop-time
compare exact and leaves only the slot gates of the head and of the
erasure queue free. Its properties compare
every load and every deadline pulse with the times that the interface
specification derives from the slot time that the load carries
(:math:`t_{disp} = t_{slot} - 56 - 4L` and :math:`t_{stop} = t_{slot} -
40`). Differences of cycle values are compared as signed numbers, so the
counter may start anywhere and wrap.

======================  ================================================  ==========  ======
Property                Statement                                         Kind        Result
======================  ================================================  ==========  ======
a_disp_in_time          a load comes no later than the cycle in which     full        pass
                        ``cycle`` equals :math:`t_{disp}` of its vector
a_stop_at_deadline      a deadline pulse comes in the cycle in which      full        pass
                        ``cycle`` equals :math:`t_{stop}` of the vector
                        its context holds
a_stop_margin           a deadline pulse comes at least                   full        pass
                        :math:`L_{leaf}(L) = 16 + 4L` cycles after the
                        load of its context
======================  ================================================  ==========  ======

The proof is a k-induction of depth 4. Its lemmas state that the timing
fields of every prepare stage and of every occupied head buffer entry
match the slot time and level count of the same entry, that the stored stop
time of every loaded context is :math:`t_{stop} - 1`, and that the pointers
of the head buffer agree with its count. The cover task reaches a load in
the cycle of :math:`t_{disp}` itself.

Together with the first-leaf property of the search engine (section First
leaf), this shows that the error case "deadline reached before any leaf" of
the interface specification cannot occur in the built design: the pulse
comes at least 16 + 4L cycles after the load, and a search without a
pulse in its first 4L cycles holds its first leaf 4L + 4 cycles after the
load. The test
err_no_leaf_bound drives many searches into their deadlines and checks that
the no-leaf counter stays at zero.

Dispatch rate
-------------

The rate task (``RATE``) shows that the unit loads contexts at the rate of
the rotation unit, one vector in four cycles, for every stream count. It
keeps the slot gates open, holds ``ers_ready_i`` high and keeps at least one
context free, as the progress task does. Every vector is searchable
(``tag.chan_bad`` clear and its subcarrier valid), and both applied
descriptors may take any stream count from 1 to 8 in every cycle, so
consecutive loads can have different level counts, up to sixteen. The
input runs in one of two modes, chosen freely in the first cycle and then
held. At the rotation rate a vector is handed over at most once in four
cycles. With a backlog a vector is offered in every cycle, so the queue
fills.

Every vector arrives at least 146 cycles before its slot, so no head is
late. That lead is the latest dispatch time of a sixteen-level search
(56 + 4 · 16 cycles before the slot), the ten cycles from acceptance to
load and 16 cycles of margin. The bounded and cover tasks keep the late
test exact under this assumption. The full proof holds the late test low
as a cut point instead, so that no cycle or slot time remains in its model.
An ``abc pdr`` run with the exact late test, of the rotation-rate
properties alone, had not finished after 11 minutes and was stopped.

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_rate_ready           at the rotation rate, ``vec_ready_o`` is high     full        pass
                       in every cycle
a_rate_latency         at the rotation rate, a load comes in cycle       full        pass
                       w + 10 exactly when a vector was accepted in
                       cycle w
a_rate_interval        with a backlog, every load after the first        full        pass
                       comes at most four cycles after the one before
a_rate_no_erasure      no erasure is issued                              full        pass
=====================  ================================================  ==========  ======

The full proof is found by ``abc pdr``. The bounded task checks the same
properties with the exact late test to depth 40. A load comes ten cycles
after the acceptance of its vector, so that depth holds about thirty cycles
of loads.

Because every load follows the acceptance of its vector by exactly ten
cycles, the loads repeat the spacing of the input, and a vector every four
cycles gives a load every four cycles whatever the stream counts. The
cover task reaches, for each stream count from 1 to 8, two loads of
:math:`2 N_s` levels four cycles apart (step 16), a full queue under a
backlog (step 14), and two loads three cycles apart under a backlog (step
21). The order cover task reaches two sixteen-level loads two cycles apart
(``c_wide_back_to_back``), the peak rate that the dispatch rules allow.

The rate holds while a context is free at every decision. Whether the
engines free their contexts that fast depends on the searches and is not
part of the proof. The rate properties rest on the input modes of the
wrapper. The bench checker holds the rate in two forms that need no input
mode. Both apply while a context is free and the head is searchable, in
time and inside the slot gate. With vectors waiting in the queue for nine
cycles, loads follow each other at most four cycles apart
(``a_sched_rate``), and every load comes at most ten cycles after its
acceptance or four cycles after the load before it, whichever is later
(``a_sched_rate_latency``). No top-level test holds a backlog with a free
context for nine cycles, so the first form has not fired in simulation.

Lane loads
----------

A K-best head is decided in the cycle before its t_kb and loads the lowest
free lane. That a lane is then free rests on the admission rules: the t_kb
of any two K-best vectors lie at least the shortest K-best cadence apart
(``kb_cadence_min``, 16 cycles for one lane, 8 for two, 6 for three and 4
for four). The free-lane task shows it in one full proof on the dispatch
unit with three lanes. The spacing task and the lane rule tasks, which
showed it before in two parts, are kept, and the lane rule tasks also cover
one, two and four lanes.

The spacing task (``KB_PAIR``) runs the wrapper with three lanes, free
descriptors and the late test and the t_kb compare exact. The slot gates
and the stop-time compare are cut points. A and B are marked as in the
order task but may be accepted in either order, and their t_kb are assumed
at least ``kb_cadence_min`` apart (and less than :math:`2^{30}`). Because A
and B can be any two vectors, the properties below hold for every pair.

==========================  ================================================  ==========  ======
Property                    Statement                                         Kind        Result
==========================  ================================================  ==========  ======
a_kb_load_at_t_kb           a lane load comes in the cycle in which           full        pass
                            ``cycle`` equals t_kb of its vector
a_kb_load_after_decision,   a lane load comes exactly in the cycle after a    full        pass
a_kb_lowest_lane            K-best decision (head valid, K-best, no channel
                            erasure, ``cycle`` equal to t_kb − 1) that found
                            a free lane, to the lowest lane free then
a_kb_spacing                in the decision cycle d of B, a lane load of A    full        pass
                            in an earlier cycle L has
                            :math:`|d + 1 - L| \ge` ``kb_cadence_min``
==========================  ================================================  ==========  ======

The proof is a k-induction of depth 4. Its lemmas state that every prepare
stage, the queue read, every valid queue word and every occupied head
buffer entry that carries the mark of A or B holds the slot time recorded
for it, that the stored t_kb − 1, stop time and latest dispatch time of
every stage and head entry follow from its own slot time, and that a lane
load of A came at t_kb of A. The cover task reaches a decision of B with a
lane load of A exactly ``kb_cadence_min`` cycles before its own load (step
17).

The lane task (``sit_fv_lanes``) models the lanes by the lane rule, a free
choice of decisions, and a load of the lowest free lane in the cycle after
each decision that finds one, as the dispatch unit makes it. A decision is
assumed only where no lane load lies in the ``kb_cadence_min`` − 1 cycles
before its own load, which is what a_kb_spacing gives.

======================  ================================================  ==========  ======
Property                Statement                                         Kind        Result
======================  ================================================  ==========  ======
a_lane_at_decision      every decision finds a free lane, for 1, 2, 3     full        pass
                        and 4 lanes
======================  ================================================  ==========  ======

The four tasks are full proofs by ``abc pdr``. The cover task reaches, with
three lanes, a decision with two lanes taken (step 14). A run by hand of
the three-lane task with the spacing assumption lowered to 5 cycles, a
deliberate fault of the assumption and not part of ``make formal``, failed
a_lane_at_decision at step 17.

Free lane at every decision
~~~~~~~~~~~~~~~~~~~~~~~~~~~

The free-lane task (``KB_FREE``) runs the wrapper as the spacing task does,
with three lanes that follow the lane rule, free descriptors, the late test
and the t_kb compare exact, and the slot gates and the stop-time compare as
cut points. No vector is watched. A vector is known to be a K-best vector
only once it has sampled its descriptor, and a channel erasure only once its
R record is back, so the wrapper states the spacing in stage 3 of the
prepare pipeline. Every vector that reaches stage 3 as a K-best vector
without a channel erasure is assumed to have a t_kb at least
``kb_cadence_min`` after that of the last such vector before it, as a
signed difference modulo :math:`2^{32}`. The queue and the pipeline keep
the arrival order, so the assumption holds every pair of these vectors
apart.

The assumption is what the interface specification guarantees for two
K-best vectors u and v, v arriving later. In one symbol their slots lie a
multiple of the cadence C apart, and the commit check keeps C at or above
the shortest cadence (Registers, section Commit, code 12). If v belongs to
the next symbol, the K-best order rule (Input, section Admission) places
the t_kb of its first vector at least C after that of the last vector of
u's symbol. If the last slot of u's symbol came before the admission of
v's symbol, which the two symbols rule ensures whenever the symbols lie two
or more apart, the delay D of at least 1,504 cycles (code 12) places t_kb
of v more than 1,504 cycles after t_kb of u. A channel erasure never
reaches a lane, so leaving it out keeps the spacing of the other vectors.

The properties are listed in the following table.

==========================  ================================================  ==========  ======
Property                    Statement                                         Kind        Result
==========================  ================================================  ==========  ======
a_kb_lane_at_decision       in every K-best decision cycle (head valid,       full        pass
                            K-best, no channel erasure, ``cycle`` equal to
                            t_kb − 1), ``kb_lane_free_i`` is not zero
a_kb_free_after_decision,   a lane load comes exactly in the cycle after a    full        pass
a_kb_free_lowest            decision that found a free lane, to the lowest
                            lane free then
==========================  ================================================  ==========  ======

The proof is a k-induction of depth 4 (engine ``smtbmc`` with bitwuzla).
Its lemmas state the following:

* the K-best entries without a channel erasure in the head buffer and in
  stages 4 to 6, oldest first, each lie ``kb_cadence_min`` after the one
  before, the first of them after the last such entry that left the head,
  and the t_kb recorded for the spacing assumption is that of the youngest,
* while the last lane load was decided less than 16 cycles ago, the t_kb
  of the last such entry that left the head lies between that decision and
  the current cycle, since a later one can only leave as a late erasure,
* the lane loaded last has 15 cycles less the cycles since its decision
  left of its busy time, no lane has more, and two busy lanes differ by at
  least ``kb_cadence_min``,
* the occupancy counts the queue read, the six stages and the head buffer,
  and every K-best entry holds t_disp equal to t_kb.

The cover task (``lanefree_cover``) asks for a decision with exactly one
free lane. Its own run did not decide it (section New and changed proofs).
A run by hand of ``abc bmc3`` on a copy of the wrapper in which the cover
is an assertion of its negation found such a decision at step 23. The copy
is not part of ``make formal``.

Because the free-lane task checks the free lane on the dispatch unit
itself, the step that joined the spacing task and the lane rule tasks, that
each lane load follows a decision (a_kb_load_after_decision) so that
a_kb_spacing gives the assumption of the lane task at every decision, is no
longer needed for three lanes.

Node pools
----------

The pool task (``POOL_ENV``) runs the same wrapper with two engines of two
contexts each and a pooled descriptor in both applied slots, at least as large as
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

Symbols go to either pool, so both pools can be active at once, with
contexts of both engines charging them in the same cycle. The bound grows
with the engines (77 passes for two engines of two contexts and sixteen
levels). The cover
task reaches an exhausted pool, a budget pulse, a pass after the pulse of
a context without a leaf, a first leaf after exhaustion, and both pools
active with member contexts in each while one of them is exhausted. With
one engine and the allowed overshoot set to zero the proof found a
counterexample at step 17.

The pool proof is bounded at depth 24. That depth holds the load of a pool,
its exhaustion, the budget pulses that follow and the passes of contexts
still without a leaf, which is the sequence that sets the bound, and a
second symbol on the other pool. Longer runs, for example several
exhaustions of one pool, are not covered. A full proof needs invariants of
the three-stage charge pipeline and of every context's pass count and was
not attempted.

K-best lane
===========

The wrapper ``sit_fv_kbest`` holds one ``sit_kbest_lane`` of the product.
It loads the lane only in a cycle after one in which ``free_o`` was high, as
the dispatch unit does, and takes every result beat at the latest in the
third cycle of its offer, so a result has left before the next one of the
lane falls due. Two loads, A and then B, are marked in the low bits of
their symbol index as in the dispatch proofs.

The leaves that the last stage hands to the leaf unit (``surv_valid``,
``surv_set``, ``surv_rank``, ``surv_ped`` and ``surv_path``) are cut points.
The stage chain, the fill paths, the root child and the stream-constant
RAMs then leave the model, and the properties hold for any leaves the
search gives. The vector RAM, the live bits, the frame schedule, the leaf
slots and the result queue stay exact.

The properties are listed in the following table.

======================  ================================================  ==========  ======
Property                Statement                                         Kind        Result
======================  ================================================  ==========  ======
a_kb_a_on_time,         beat 0 of the result of A (of B) is offered only  none        ---
a_kb_b_on_time          in the cycle :math:`t_L + L_{KB}` of its load,
                        and only once
a_kb_a_offered,         in that cycle the result of A (of B) is on the    none        ---
a_kb_b_offered          port as a new beat 0
a_kb_order              the result of B never comes before that of A      none        ---
a_kb_mark_legal         no result carries a mark that no load carried     none        ---
======================  ================================================  ==========  ======

No proof of these properties was reached, and no K-best lane task is part
of ``make formal``. A bounded proof must reach beyond 1,345 cycles to say
anything, and neither engine came near that depth. With the vector RAM
mapped to flip-flops (about 4,900 of them), ``abc bmc3`` had reached step
44 after about 20 s, with each step taking longer than the one before.
With the RAM kept as an array, ``smtbmc`` with yices took about 2 s per step
at step 13. The wrapper also states lemmas for a k-induction: the schedule
registers as functions of the cycle, the pending load and its write, the
load time and mark of every live frame of the RAM, the vector held by each
of the four leaf slots, the order, release times and due flags of the three
queue entries, the result port, and the way of A and B through the lane.
Its base case passes at depth 2. Every run of the induction step found a
counterexample to a lemma, after 1 to 15 minutes with yices at depth 2,
and the lemmas were made stronger after each. The last run ended after 6
minutes with a counterexample to the lemma that places B in its live frame
once its constants are written (l_watch_live), which was not resolved.
The bench checker ``sit_fv_kbest_sva.sv`` holds the same properties for
every lane result of the top-level tests.

Split proof
-----------

A second attempt splits the lane at the start of a vector in the leaf unit,
so that neither part holds more than two frames of the vector RAM. Both
parts are written as tasks of ``sit_fv_kbest.sby``, and neither has passed.

The frame store task (``front_prove``, wrapper ``sit_fv_kbest_front``) holds
the whole lane with the same leaf cut points and, in addition, the output of
the vector RAM as a cut point. Frame F is chosen freely at reset and G is the
frame before it. After a read of F or G the RAM output is assumed to hold the
release time and mark last written to that frame, which the wrapper keeps,
and it is free after every other read. One load, A, is marked and goes to
frame F. The slot event of a frame f is the cycle 16f + 1202 + (f mod 4),
taken modulo 2,048, and slot f mod 4 has its event every 16 cycles of the
frame count.

The leaf task (``leaf_prove``, wrapper ``sit_fv_kbest_leaf``) holds one
``sit_kbest_leaf`` without the lane. Its environment raises the end of a slot
at every event of that slot that follows a start, and may start a vector at
any event. A started vector carries a release time 75 to 90 cycles after
its frame cycle 16f + 1202, and at least 16 cycles after the release time
of the vector started at the event before, if that event lies at most 17
cycles back. One started vector, A, is marked.

The properties of the two parts are listed in the following table.

======================  ================================================  ==========  ======
Property                Statement                                         Kind        Result
======================  ================================================  ==========  ======
a_front_start_event,    a start and an end of the lane come only at a     none        ---
a_front_end_event       slot event, with the slot of that event
a_front_window          a start of F carries a release time 75 to 90      none        ---
                        cycles after the frame cycle of F
a_front_spacing         a start of F that follows a start of G carries    none        ---
                        a release time at least 16 cycles after that of
                        G
a_front_end             the end of F comes exactly when F was started     none        ---
                        64 cycles before
a_front_watched,        the first start of F after the load of A comes,   none        ---
a_front_mark            carries the mark of A and the release time
                        :math:`t_L + L_{KB}`, and no other start of F
                        carries the mark
a_leaf_on_time,         beat 0 of the result of A is offered exactly in   none        ---
a_leaf_offered,         the cycle of its release time, once, and no
a_leaf_other            other result is offered then
======================  ================================================  ==========  ======

The two parts compose as follows. Because F and A are free, the frame store
properties give, at every event, the environment that the leaf task
assumes: starts and ends only at events, the window and the spacing of
the release times, and an end for every start 64 cycles later. The leaf
task then places every started result at its release time, and the frame
store task gives every load a start with the release time
:math:`t_L + L_{KB}` and its own tag. Because the release times of the
started vectors are at least 16 cycles apart and increase in start order,
the results leave in the order of their loads. No tool checks this step.

Both tasks build in under a minute, and their base cases pass at depth 2.
The frame store induction at depth 2 ended in a counterexample after about
40 s in each of eleven runs, and a lemma was added or corrected after each
run. The last run ended in a counterexample to a_front_mark itself, which
was not examined. For the leaf task, the induction with yices ended in
counterexamples to a slot lemma and a slot order lemma at depth 4 and to a
queue lemma at depth 2. After the lemmas were corrected, one run at each
depth was stopped after 10 minutes without a result. With bitwuzla the run
at depth 2 was stopped after about 3 minutes, and one at depth 1 with
boolector failed on 6 lemmas at once. An ``abc pdr`` run of the
leaf task was stopped at frame 78 after 388 s. The RAM assumption of the
frame store task states the behaviour of the RAM model and is not proved
there. The cover tasks of both parts (``leaf_cover`` and ``front_cover``)
have not been run.

Third attempt
-------------

A third attempt, to be split into smaller parts each closed by ``abc pdr``,
did not get past its first steps, and nothing in this section is proved.
Two runs were made. A bounded run of the whole lane with ``abc bmc3`` at
depth 1,400, with the lemmas left out and the vector RAM kept, did not
build its model: the AIG of the vector RAM macros exceeded the memory
limit of 5 GB while the design was mapped, so no step was checked. The
task ``queue_pdr`` runs ``abc pdr`` on the leaf task with its induction
lemmas removed, so that only a_leaf_on_time, a_leaf_offered and
a_leaf_other are checked. It was stopped undecided at frame 79 after
about 1,950 s of the solver (73 minutes wall clock, 0.7 GB peak), on the
leaf unit of revision f872829, before the leaf state was registered one
stage ahead. The further parts (load and write of a frame, the contract
of the vector RAM, the start and end events of a watched frame) were not
written.

Search engine
=============

The wrapper loads contexts that are free, with any even ``n_levels`` from 2
to 16, the sixteen levels of the eight-stream build, and drives the stop pulses and ``res_ready_i`` freely. Every data output of
the pass pipeline (PEDs, orders, indices, labels, residuals and centers)
and every output of the threshold unit (bound, thresholds and prune flags)
is a cut point. The valid bit, context, level and source of each pass stay exact.
The bounds below therefore hold for every outcome of the metric compares.

The properties are listed in the following table.

=======================  ==============================================  ==========  ======
Property                 Statement                                       Kind        Result
=======================  ==============================================  ==========  ======
a_levels_legal           a busy context holds an even level count from   full        pass
                         2 to 16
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
tree and at level 15 of a sixteen-level tree, a pass at level 0, and a stopped context whose result carries
``deadline_stop`` after more than two passes.

The result port belongs to the busy context with the lowest slot id, so a
stopped context behind an older search that is still running waits for it.
a_stop_offered is therefore stated for an idle port that belongs to the
stopped context, as in the search engine section.

First leaf
----------

The leaf task (``LEAF``) runs the same wrapper with the same cut points and
checks only the properties below. The bound of a soft search is an output
of the threshold unit and therefore a cut point. The task assumes that it
stays at PED_MAX while a soft context has no leaf, as the search engine
section states for every round before the first, and the bench assertion
a_tse_leaf_bound checks that assumption on the full design.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_leaf_no_end          a busy context without a leaf and without a       full        pass
                       deadline pulse has not ended its search
a_leaf_issue           such a context issues a pass in every one of      full        pass
                       its slot cycles
a_leaf_level           that pass expands the forwarded node, one level   full        pass
                       below the node of the context's previous pass,
                       or the root for the first pass after the load
a_leaf_result          a result without a leaf belongs to a context      full        pass
                       that received a deadline pulse
=====================  ================================================  ==========  ======

A context has one slot cycle in every four, and its first comes within
four cycles after the load. By the properties above, its passes expand the
levels L, L − 1 and so on, one per slot cycle, so its L-th pass issues no
later than 4L cycles after the load and expands a node of level 1,
whose best child is a leaf. With no leaf yet the leaf rule accepts it, and
the leaf is held four cycles after the pass. A deadline pulse in or after
the cycle of the L-th pass therefore finds a leaf, and a result without a
leaf needs a pulse less than 4L cycles after the load. Besides the twins of
the four properties, the bench assertions a_tse_leaf_in_time and
a_tse_leaf_result check this conclusion directly in every test. The cover task reaches the first leaf of a
four-level search in the last allowed cycle, and a no-leaf result after an
early pulse.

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

The properties are listed in the following table. The column Drop gives
the result of the drop task, and a result of "none" means that the case
does not occur within the depth of the bounded task.

=====================  ==============================================  ========  ========
Property               Statement                                       Bounded   Drop
=====================  ==============================================  ========  ========
a_symbol_room          every symbol pulse finds room in the symbol     pass      pass
                       queue
a_hold_valid,          a shown beat stays on the port, unchanged,      pass      pass
a_hold_data            until it transfers
a_first_beat,          beats leave in slot order: the next vector of   pass      pass
a_next_vector,         the symbol, or vector 0 of the next symbol
a_next_symbol          after ``tlast``
a_drop_restart,        a beat after a drop starts a later symbol at    none      pass
a_drop_forward         vector 0
a_drop_count           the symbols left out between two shown beats    pass      pass
                       equal the drops between them, so every drop
                       takes exactly one whole symbol
a_watch_skip           a beat shown after W while W was never shown    none      pass
                       is vector 0 of a later symbol and carries
                       ``prev_dropped``
a_watch_once           the beat of W is shown at most once, and        pass      pass
                       never after a later beat
a_watch_foreign        no beat other than the beat of W carries the    pass      pass
                       result of W
a_watch_data,          a result of W accepted in time leaves with its  pass      pass
a_watch_flags          own LLRs, erasure and early_stop flags
a_watch_missing        without an accepted result, W leaves as a       pass      pass
                       missing erasure with zero LLRs
a_watch_last           ``tlast`` marks the last vector of the symbol   pass      pass
a_watch_on_time,       with ``m_axis_tready`` held high, the beat of   pass      pass
a_watch_not_early      W is shown exactly in the cycle of its slot
=====================  ==============================================  ========  ========

Together, the order, skip and once properties mean that every slot gives
exactly one beat unless its symbol is dropped, and a dropped symbol gives
no beat after the drop. Because W is any slot, the data properties mean
that no beat carries the result of another vector. With ``m_axis_tready``
held high every slot is shown at its own cycle, so no slot is lost there.

The bounded task runs to depth 22, which covers the first two symbols with
held and ready ports and written and missing slots, but no drop. With
``ROB_SLACK`` 2 the first beat after a drop is shown at cycle 30 at the
earliest, as a cover run to depth 32 found, beyond the depth that the
bounded task reaches in the time of ``make formal``.

The drop task (``DROP_ENV``) therefore uses ``ROB_SLACK`` 1, the shortest
cadence and lead, and offers the result of W only, so that every other slot
leaves as a missing beat. The first beat after a drop is then shown at
cycle 25. The drop task is bounded at depth 27, which holds that drop and
that beat with W in the dropped symbol or in a later one, as its cover task
shows (all three drop covers at step 26). A second drop lies beyond the
depth. An ``abc pdr`` run of the drop task was stopped after about 8
minutes without a result.

The cover task, run to 20 cycles, reaches a written and a missing beat of
W and the last beat of a second symbol. The drop cover task reaches, at
step 26, a beat shown after a drop, a written W shown after a drop, and W
left out by a drop.

Input admission
===============

The admission rule of ``sit_ingress`` is proved with its cycle counter
reduced to 12 bits (``CYCLE_W`` 12), so the counter wraps every 4,096 cycles
and the proof covers the states after any number of wraps. The wrapper
drives data beats, the pending descriptor, the commit handoff
(``commit_i``), ``vec_ready_i`` and the busy inputs freely, every
descriptor may take the K-best policy, and every
descriptor is limited to :math:`D + N C + L_{KB} \le 2{,}047` with
:math:`N \ge 1`. A window and the K-best lead then fit in half of the
reduced range, as they do in half of the 32-bit range of the product, so
no margin of the K-best order rule wraps. The configuration is the small
one with a data FIFO of 4 vectors.

A reference module, ``sit_fv_ingress_ref``, follows the timing model, not
the unit, and is used by both the proof wrapper and the bench checker. It
keeps the last slot of each of the two previous symbols as a counter value
with a flag that clears in the cycle after the counter equals that slot,
and evaluates every rule of the admission table of the input section for
the current cycle. Whether the channel path is idle (the channel FIFO
empty, ``sit_qrd`` and the write sequencer not busy) is taken from the
unit's own flags, one cycle late, in the proof and in the checker alike.
The rule descriptor ready is a register of the reference, loaded in every
cycle from the commit handoff, the symbol index and the applied flag of that
cycle, so that a start is judged by the values of the cycle before it. The
admission task offers data beats only. The flip task also offers channel
beats and follows the active bank.

The flip task also proves that the channel FIFO sends every matrix as
columns 0 to C − 1 in order, where C is 4 or 8 as the matrix's own stream
count gives, and that an end token follows a complete matrix
(``a_column_order``, also a concurrent assertion of the bench checker as
``a_ingress_column_order``). Its cover ``c_wide_matrix`` reaches the last
column of an eight-column matrix.

Both tasks are full proofs by k-induction (engine ``smtbmc`` with
bitwuzla, induction depth 4). An ``abc pdr`` run of the admission task had
not finished after about four minutes and was stopped. The induction needs lemmas that tie the
counters of the unit to the reference, for example that a window counter
holds the last slot minus the cycle minus one while its slot lies ahead.
Every lemma is proved together with the properties. For the K-best order
rule the lemmas state that the unit's K-best flag and stream count of the
current symbol equal the reference's, that the candidate's K-best flag,
order flag and stream count follow the pending or current descriptor, and
that the candidate margin equals :math:`D(k) + X(k-1) - X(k)`.

The properties are listed in the following table.

=====================  ================================================  ==========  ======
Property               Statement                                         Kind        Result
=====================  ================================================  ==========  ======
a_admit_rules          for every offered start beat, ``s_axis_tready``   full        pass
                       equals the conjunction of the admission rules
                       (spacing, stable descriptor, descriptor ready,
                       room, windows in order, K-best order, two
                       symbols, channel written)
a_t_first              every admitted symbol carries :math:`t + D`       full        pass
                       modulo :math:`2^{CYCLE\_W}`
a_flip_idle            a flip finds the channel FIFO, ``sit_qrd`` and    full        pass
                       the write sequencer empty in the cycle before,
                       and ``chan_valid_o`` low
a_no_stale             no matrix or end token of the bank that started   full        pass
                       draining at a flip is sent to ``sit_qrd`` before
                       an upload starts on that bank
=====================  ================================================  ==========  ======

The K-best order rule is held in the reference as the interface
specification writes it, :math:`T_0(k) + D(k) - X(k) \ge t_{last}(k-1) -
X(k-1) + C(k-1)` with :math:`X = L_{KB}` for a K-best symbol and
:math:`X = 16 + 8 N_s` otherwise, applied while the last slot of symbol
:math:`k-1` has not passed and either symbol is K-best. The K-best cover
task runs at ``CYCLE_W`` 12 to depth 20 and reaches a K-best start after a
depth-first symbol that only the order rule holds (step 7). After a K-best
symbol the rule is never stricter than the windows rule, so no cover is
set there.

The wrap cover tasks use ``CYCLE_W`` 5 and no K-best descriptor, so that the
counter wraps every 32 cycles within their depth of 48. They reach a start held by a window whose
last slot lies beyond the wrap (step 22), a start admitted so long after
the last slot of the symbol before that a plain compare would place that
slot in the future (step 20), a flip that discards the upload open on the
bank that starts draining (step 7), and a matrix of a new upload on a bank
after such a flip (step 8). The admission cover task also reaches a start
held by a commit in progress alone with no descriptor applied or pending,
which the unit discarded as a framing error before the rule (step 3), such
a start after a descriptor was applied (step 7), and a start admitted in the
cycle after a busy commit whose apply index lies ahead (step 7).

Two copies of ``sit_ingress`` were run once by hand against the admission
task, one without the rule descriptor ready and one that lets a start
through during a commit whose apply index lies ahead even when no
descriptor has been applied. Both failed a_admit_rules at step 3 of the
base case. They are deliberate test bugs on copies and not part of ``make
formal``.

A copy of ``sit_ingress`` whose window counters keep counting down past
−1 instead of stopping there, the fault of design review row 15, was run
once by hand. It is a deliberate test bug on a copy and not part of ``make
formal``. It fails the induction, and a bounded run from reset at
``CYCLE_W`` 5 fails lemma l_last2_sign at step 18.

The checker ``sit_fv_ingress_sva.sv`` holds the admission, flip and stale
properties as concurrent assertions at the full counter width, on the same
reference module. It binds itself into ``sit_ingress``. The room rule of
the reference counts vectors from the unit's accept event and its output
handshake.

FIFO head
=========

The rotation unit's output buffer is a ``sit_fifo`` with ``REGISTERED_HEAD``
set, which presents its head from a register instead of the read pointer
select. The wrapper ``sit_fv_fifo`` drives one copy of each form from the
same free inputs and compares them, the plain select serving as the
reference. The data width is 4 bits, and every bit of the head follows the
same logic. The proofs run at depth 4, that of the output buffer, and at
depth 3, where the pointer wrap is not a power of two.

Both tasks are full proofs by ``abc pdr``. The properties are listed in the
following table.

=============  ================================================  ==========  ======
Property       Statement                                         Kind        Result
=============  ================================================  ==========  ======
a_fifo_ready   ``in_ready`` of both forms is equal               full        pass
a_fifo_valid   ``out_valid`` of both forms is equal              full        pass
a_fifo_count   ``count`` of both forms is equal                  full        pass
a_fifo_head    while ``out_valid`` is high, ``out_data`` of      full        pass
               both forms is equal
=============  ================================================  ==========  ======

The cover task reaches a push and a pop with one word held, where the
written word becomes the head at once (step 3), a push and a pop with two
words held (step 4) and a pop from the full FIFO (step 6). Two copies of
``sit_fifo`` were run once by hand against the proof task, one loading the
head from the input only into an empty FIFO and one reloading the old head
on a pop. Both failed a_fifo_head. They are deliberate test bugs on copies
and not part of ``make formal``.

In the bench the concurrent assertion a_head_matches of ``sit_fifo`` checks
that an offered head equals the entry at the read pointer, which holds by
construction where the head is not registered.

Mutant row 41
=============

Mutant row 41 is a deliberate test bug applied to a copy of ``sit_sched``:
the registered deadline pulse ``stop_q`` resets to one instead of zero. Its
equivalence proof (``dv/mutants/sit_eq_sched.eqy``, 2 engines of 2
contexts, a queue of 4, an erasure queue of 4) brings out only the tag and
the level count of a load, and leaves out the coefficient fields (``g``,
``a``, ``a_norm``, ``center``, ``resid`` and the other prepared fields).

With the erasure queue at its full 128 entries, its entries form one
partition of 10,112 bits. In one run of the row, SAT did not settle that
partition within its minute and SMT had not settled it after 13 minutes,
when the run was stopped. The wrapper therefore reduces the erasure queue
to 4 entries, and the row passed in 295 s of wall time with 145
partitions, in one call of ``dv/mutants/run.sh poppy 41`` on two
processors of a loaded machine. In the RTL the pulse register drives only
``stop_o`` and ``events_o``, so the depth of the erasure queue plays no
part in this row.

The fields cannot be watched again at that size within the time of a
mutant run. Both runs below used the faulted copy and the set-up of the
mutant runner, one at a time, while other jobs loaded the machine.

======================  ====================================================  =========
Wrapper outputs         Outcome                                               Wall (s)
======================  ====================================================  =========
tag and level count     pass, 122 partitions                                  882
every field of a load   stopped at the limit of 2,400 s with 5 of 131         2,402
                        partitions proved. Reading and partitioning took
                        14 minutes, and the partition of the load port was
                        not settled by SAT (stopped after about 2 minutes)
                        nor by SMT in the remaining 24 minutes.
======================  ====================================================  =========

A fan-out query of the elaborated faulted copy at the same size, run once
by hand with Yosys (``select w:*stop_q* %co* o:* %i`` after ``flatten``
and ``chformal -remove``), finds only ``stop_o`` and ``events_o`` among the
outputs reached from the pulse register through any number of cells and
registers, and the fan-in of ``load_o`` holds no ``stop_q``. No field of a
load can therefore differ between the two copies. The query is not part of
``make mutants``.

Results
=======

The proofs of ``make formal`` are listed in the following table. They
were measured in the two-processor run of continuous integration on commit
a29f001 (``make ci`` under ``taskset -c 0,1``, README, Continuous
integration time), with the other six processors idle. Each proof held one
of the two processors, which the unit benches, the top-level tests and the
mutant rows shared, so the times are upper figures. The wall time of a
proof does not hold the build of its model, which is listed in the second
table. All 24 proofs passed, and the suite took 3,876 seconds of wall
time. The default limit of a proof is 3,000 seconds (``LIMIT``).

================  ============  =====  ==========  ======
Proof             Kind          Depth  Wall (s)    Result
================  ============  =====  ==========  ======
tse_cover         covers (7)    24     222         pass
tse_leaf          full proof    ---    123         pass
tse               full proof    ---    133         pass
sched_rate        full proof    ---    182         pass
reorder_drop      bounded       27     150         pass
sched_rate_cov    covers (10)   24     56          pass
sched_rate_bmc    bounded       40     102         pass
sched_pool_cov    covers (9)    24     87          pass
sched_pool        bounded       24     141         pass
drop_cover        covers (6)    27     65          pass
sched_deadline    full proof    ---    40          pass
reorder           bounded       22     48          pass
sched_progress    bounded       25     25          pass
ingress_admit     full proof    ---    41          pass
ingress_flip      full proof    ---    38          pass
sched_dl_cover    covers (1)    16     16          pass
sched_order       bounded       25     23          pass
ingress_cover     covers (2)    48     28          pass
sched_cover       covers (4)    24     17          pass
reorder_cover     covers (3)    20     15          pass
flip_cover        covers (3)    48     7           pass
fifo_head         full proof    ---    2           pass
fifo_head_odd     full proof    ---    1           pass
fifo_cover        covers (3)    12     1           pass
================  ============  =====  ==========  ======

The 16 models of the same run are listed in the following table, each with
the proofs that read it. Their builds took 924 seconds of wall time in all.

================================  ========  ========
Proofs                            Wall (s)  User (s)
================================  ========  ========
tse tse_cover                     213       124
tse_leaf                          146       137
sched_rate                        92        86
drop_cover reorder_drop           5         4
sched_rate_bmc sched_rate_cov     66        63
sched_pool sched_pool_cov         103       93
sched_deadline sched_dl_cover     97        88
reorder reorder_cover             5         5
sched_progress                    88        84
ingress_admit                     4         3
ingress_flip                      8         6
sched_cover sched_order           86        81
ingress_cover                     3         2
flip_cover                        6         5
fifo_cover fifo_head              1         0
fifo_head_odd                     1         0
================================  ========  ========

An earlier run of ``FORMAL_JOBS=2 bash dv/formal/run.sh``, before the
dispatch unit's erasure condition was written once and before the RAM
wrappers lost their single-row read select, also passed all 24 proofs,
with 3,591 seconds of processor time in the solvers and Yosys.

New and changed proofs
----------------------

The proofs that were added or changed for the K-best mode were run
together once with ``FORMAL_JOBS=2 taskset -c 0,1 bash dv/formal/run.sh``
and their names, on commit 244e518 of the dispatch unit, while other jobs
loaded the machine. All 12 passed in 391 seconds of wall time on the two
processors, model builds included, within the 10 minutes that continuous
integration allows them. The ingress proofs now run at ``CYCLE_W`` 12 and
the order tasks with K-best descriptors and three lanes, so their times
differ from those of the table above (41, 38, 23 and 17 s there). The
wall times are listed in the following table. The 33 proofs of ``make
formal``, the free-lane proof included, have not been run together since.

================  ============  =====  ==========  ======
Proof             Kind          Depth  Wall (s)    Result
================  ============  =====  ==========  ======
sched_spacing     full proof    ---    19          pass
ingress_admit     full proof    ---    60          pass
ingress_flip      full proof    ---    58          pass
sched_order       bounded       25     83          pass
sched_cover       covers (5)    24     42          pass
spacing_cover     covers (1)    24     35          pass
ingress_kb_cov    covers (1)    20     10          pass
lanes_4           full proof    ---    39          pass
lanes_3           full proof    ---    8           pass
lanes_2           full proof    ---    4           pass
lanes_1           full proof    ---    1           pass
lanes_cover       covers (1)    40     2           pass
================  ============  =====  ==========  ======

The models of the same run took 47 s (sched_spacing and spacing_cover),
85 s (sched_order and sched_cover), 11 s (ingress_flip), 2 s (ingress_admit
and ingress_kb_cov) and at most 1 s for each lane rule model. The other
dispatch tasks (progress, pool, deadline and rate), which read the changed
wrapper, were run once more on one processor and all passed.

The free-lane proof (``sched_lanefree``) was added later and measured
alone with ``FORMAL_JOBS=2 taskset -c 0,1 bash dv/formal/run.sh
sched_lanefree`` on the same commit of the dispatch unit, while other jobs
loaded the machine. It passed in 86 seconds of wall time, 55 s of them in
the build of its model and 31 s in the proof. Its cover task is not in the
list of ``make formal`` and was run by hand with SymbiYosys
(``sby sit_fv_sched.sby lanefree_cover``) under a wall-clock limit of
1,500 s, of which it spent about 13 minutes stopped while the other
dispatch tasks ran. It had checked steps 0 to 17 without reaching the cover
and was still on step 18 at the limit, so its result is undecided. The
hand run of the negated cover (section Lane loads) took about 6 minutes on
one processor. The results are listed in the following table.

================  ============  =====  ==========  ======
Proof             Kind          Depth  Wall (s)    Result
================  ============  =====  ==========  ======
sched_lanefree    full proof    ---    31          pass
lanefree_cover    covers (1)    28     1,500       undecided
================  ============  =====  ==========  ======

The twelve other tasks of ``sit_fv_sched.sby`` in ``make formal`` read the
changed wrapper and were run once after the change with ``FORMAL_JOBS=2
taskset -c 2-7 bash dv/formal/run.sh`` and their names. All 12 passed in
531 seconds of wall time.

Descriptor ready rule
---------------------

The five tasks of ``sit_fv_ingress.sby`` read the reference with the rule
descriptor ready and the wrapper with the commit handoff. They were run
together once with ``FORMAL_BUILD=build/formal FORMAL_JOBS=2 taskset -c 2,3
bash dv/formal/run.sh`` and their names, on commit af81141, while other
jobs shared the machine. All five passed in 99 seconds of wall time, model
builds included, and the four models took 2 to 3 s each. The results are
listed in the following table.

================  ============  =====  ==========  ======
Proof             Kind          Depth  Wall (s)    Result
================  ============  =====  ==========  ======
ingress_admit     full proof    ---    38          pass
ingress_flip      full proof    ---    36          pass
ingress_cover     covers (5)    48     20          pass
ingress_kb_cov    covers (1)    20     4           pass
flip_cover        covers (3)    48     5           pass
================  ============  =====  ==========  ======

Erasure queue proofs
--------------------

The 13 dispatch tasks of ``make formal`` were run again after the dispatch
unit gained its erasure queue, with ``FORMAL_BUILD=build/formal
FORMAL_JOBS=2 dv/formal/run.sh`` and their names, while other jobs loaded
the machine. All 13 passed in 622 seconds of wall time on at most two
processors, model builds included. The eight models took 48 to 71 s each.
The two erasure queue tasks are not in that list and were run by hand with
SymbiYosys, side by side, so their times include the build of their model.
The results are listed in the following table.

================  ============  =====  ==========  ======
Proof             Kind          Depth  Wall (s)    Result
================  ============  =====  ==========  ======
sched_rate        full proof    ---    144         pass
sched_rate_cov    covers (10)   24     36          pass
sched_rate_bmc    bounded       40     57          pass
sched_pool_cov    covers (11)   24     68          pass
sched_pool        bounded       24     121         pass
sched_deadline    full proof    ---    23          pass
sched_spacing     full proof    ---    13          pass
sched_lanefree    full proof    ---    29          pass
sched_progress    bounded       25     16          pass
sched_dl_cover    covers (1)    16     10          pass
sched_order       bounded       25     38          pass
sched_cover       covers (7)    24     31          pass
spacing_cover     covers (1)    24     12          pass
ersq_bmc          bounded       25     78          pass
ersq_cover        covers (9)    24     86          pass
================  ============  =====  ==========  ======

Search engine model build
-------------------------

The three search engine tasks build the same large model, and most of
their processor time went into that build and, in the cover task, into
the trace files. Two settings of ``sit_fv_tse.sby`` were changed for that
reason, and the properties, assumptions, engines and depths stayed as they
were.

* After ``memory_map`` the script runs ``opt -fast -full`` instead of
  ``opt -full``. On the same flattened design the fast form took 40 s
  instead of 118 s of processor time, because the full form spends most of
  its time in ``opt_reduce``. After ``techmap`` the two netlists differ by
  three gates (46,486 against 46,483 cells, the same flip-flops).
* The cover task writes no VCD (``vcd off``). Each trace is still written
  as a witness file and a testbench. In the CI run of 21 December 2026 the
  VCD files of the first six traces took 614 of the 1,675 seconds of the
  cover engine's wall-clock time, and the task was stopped at the limit of
  3,000 s while it wrote the seventh.

The pieces that were measured are listed in the following table, all on
a loaded machine. The first row was measured once by hand with Yosys on one
processor. The second compares the Yosys logs of the CI run with those of a
run of ``make formal`` (``FORMAL_JOBS=6``, processors 2 to 7) on the new
settings, for ``tse`` and ``tse_leaf`` before and all three tasks after.
The third row comes from the log of the CI run.

==============================  ===========  ==========  ===================
Piece                           Before (s)   After (s)   Measured by
==============================  ===========  ==========  ===================
model build after flatten,      118          40          Yosys by hand, same
``memory_map`` to                                        flattened design
``opt_clean -purge``
whole model build of each       275 to 280   143 to 147  ``.ci/run`` and
task, user time                                          ``make formal``
VCD files of the first six      614 of       none        ``.ci/run``, log of
traces, engine wall-clock time  1,675                    ``tse_cover``
==============================  ===========  ==========  ===================

Each of the three tasks runs the build once. Under the load of the second
row its system time rose from about 6 s to 37 s, which leaves a saving of
about 100 s of processor time per task. With the models shared (section
Method), ``tse`` and ``tse_cover`` run the build once between them.

The processor time of the whole tasks is listed in the following table,
as SymbiYosys reports it for all its processes. The CI column comes from
the CI run of 21 December 2026, the overview column from Situla-SD,
section Continuous integration time, and the After column from the run of
``make formal`` above, in which each of the three took about 2,800 s of
wall time. All three were taken on loaded machines, so they differ
by more than the change alone explains. The three tasks passed.

==========  ==================  ==============  =============  ======
Proof       CI run, before (s)  Overview (s)    After (s)      Result
==========  ==================  ==============  =============  ======
tse_cover   stopped at 3,000 s  632             420            pass
            of wall time
tse_leaf    490                 354             389            pass
tse         523                 426             372            pass
==========  ==================  ==============  =============  ======

Other solvers were tried on the cover task with the model already built,
side by side with yices on the same loaded processors. Engine ``smtbmc``
with bitwuzla needed about four times the wall-clock time of yices to reach
step 5, and boolector about twice that of yices to reach step 2, so both
runs were stopped and yices was kept. The other proofs and the other engine
options (``abc pdr`` settings, ``btor btormc``, ``--nopresat``) were not
compared.

Bench assertions
================

The checkers in the following table hold the same properties as
concurrent assertions, on the full configuration and the real neighbours of
each unit. They check every vector and every slot, not only A, B and W. The
file ``dv/formal/sit_fv_bind.sv`` binds them into the units, and
``dv/formal/sva.f`` lists the files for the bench. The ingress checker binds
itself.

=========================  ===================  ===============================================
File                       Bound into           Properties
=========================  ===================  ===============================================
sit_fv_sched_sva.sv        ``sit_sched``        order of the vectors leaving the head against
                                                a list of accepted tags, erasure results in
                                                the order of the erasures against a list of
                                                erased tags, single load, ownership, stops,
                                                progress while the gate is open, a context
                                                free and the erasure queue has room, load by
                                                :math:`t_{disp}`,
                                                deadline pulse at :math:`t_{stop}` and at
                                                least 16 + 4L cycles after the load, pool
                                                floor, dispatch rate with a backlog and load
                                                latency while a context is free and the
                                                head can be dispatched, lane load at t_kb
                                                and only after a K-best decision, to the
                                                lowest free lane, a free lane and the
                                                shortest K-best cadence to the last lane
                                                load at every K-best decision
sit_fv_kbest_sva.sv        ``sit_kbest_lane``   every result in load order, beat 0 offered
                                                exactly :math:`L_{KB}` cycles after its
                                                load, no load left without its result
sit_fv_tse_sva.sv          ``sit_tse``          stack bounds, no pass after a stop, result
                                                within five cycles, one pass per slot cycle
                                                down the forwarded path before the first
                                                leaf, first leaf 4L + 4 cycles after the
                                                load without an early pulse, no no-leaf
                                                result without one, soft bound at PED_MAX
                                                before the first leaf
sit_fv_reorder_sva.sv      ``sit_reorder``      hold, order, one whole symbol per drop,
                                                content of every slot, missing beats,
                                                ``tlast``, timing with the port ready
sit_fv_ingress_sva.sv      ``sit_ingress``      admission rules with the K-best order and
                                                the rule descriptor ready, idle channel
                                                path at a flip, no stale matrix after a
                                                flip
=========================  ===================  ===============================================

The bench file list includes ``dv/formal/sva.f``, so every top-level test
runs the checkers. The tests identity_hard, random_basic, err_deadline,
err_no_leaf_bound, err_drop, rev8_drop_shown and drop_two_symbols passed
with them in the simulator of the make include (``dv/run_tests.sh`` with
these names). The three drop tests drop 1 to 3 symbols, and
err_no_leaf_bound ends 17 searches at their deadlines. To show that the
bound checkers run, a copy of three checkers was built once by hand with
one deliberately wrong assertion each (the drop count, the cycle of the
deadline pulse and the soft bound). All three fired in err_deadline, and
the first and the last also in err_drop. The copy is a test bug outside
the repository and not part of any target. The ingress checker with the
rule descriptor ready has not yet been run in a top-level test.

The K-best checks were run with the tests kbest_equiv_depth_first,
kbest_two_modes, kbest_late, random_kbest and identity_hard on the reduced
build and kbest_qam64_8x8, kbest_mode_change and identity_hard@full on the
full build, in the simulator of the make include (``dv/run_tests.sh`` with
these names), and all passed. kbest_two_modes and kbest_mode_change are the
tests that change between the depth-first and the K-best mode. The
checkers counted 96 K-best decisions and 96 lane results in
kbest_equiv_depth_first, 96 and 96 in kbest_two_modes, 56 and 56 in
kbest_late, 72 and 72 in random_kbest, and 3,072 and 3,072 over the three
lanes in kbest_qam64_8x8. The last two checks of the lane load (after a
decision, to the lowest free lane) were added after these runs, and
kbest_two_modes, kbest_late, kbest_equiv_depth_first and kbest_qam64_8x8
passed again with them.

The erasure checks of the dispatch checker (erasure results in the order
of the erasures, no result without an erasure, at most
``ERS_QUEUE_DEPTH`` erasures without a result, and progress while the
erasure queue has room) and the erasure queue assertions of the unit were
run with 25 tests in the simulator of the make include: identity_hard,
err_chan_not_ready, err_chan_column, err_chan_outside, err_late_vector,
err_late_dispatch, the four erasure_rate tests, rev3_late_input,
kbest_equiv_depth_first, kbest_k_values, kbest_k_change, kbest_mixed,
kbest_near_singular, kbest_ties, kbest_two_modes, kbest_bank_swap,
kbest_commit_errors, kbest_late, kbest_shape, kbest_reset_mid,
random_kbest and random_kbest@full. None of these checks fired. Two of
the tests, err_late_dispatch and erasure_rate_late, fail against the
reference model, whose late heads still wait at the head for the slot gate
and the erasure port. Run to their end on a copy of the bench without the
scoreboard's limit of 20 errors, both hold their own checks (at least one
late erasure, no late result and no missing beat), and no assertion fired.

To show that the new checks fire, four copies of the RTL were built once
by hand with one deliberate fault each and run with
kbest_equiv_depth_first. They are test bugs outside the repository and not
part of any target.

=======================================  ===============================================
Fault in the copy                        Checks that fired
=======================================  ===============================================
lane release time one cycle late         a_kb_result_time, a_kb_result_due
lane busy for 30 cycles after a load     a_sched_lane_at_due
dispatch unit loads a K-best head as     a_sched_lane_after_decision, and the existing
soon as a lane is free, without waiting  a_sched_lane_at_t_kb
for t_kb − 1
dispatch unit decides a K-best head in   a_sched_lane_spacing, a_sched_lane_at_due, and
any cycle of the 32-cycle block of its   the existing a_sched_lane_at_t_kb
t_kb − 1
=======================================  ===============================================

Limitations
===========

The limits of these results are listed below.

* The dispatch order and progress proofs, the pool proof and the bounded
  reorder task are bounded. Full proofs with ``abc pdr`` of the order and
  progress properties (about 13 minutes) and of the reorder properties
  (about 7 minutes) did not finish, and neither did the ``abc pdr`` run of
  the drop task (about 8 minutes). These runs remain in the proof files
  (tasks ``order_prove``, ``progress_prove``, ``prove`` and ``drop_prove``)
  and are not part of ``make formal``. A k-induction of these properties needs lemmas
  for the position of A and B in every queue entry and pipeline stage, and
  for every record, buffer and valid bit of the reorder buffer, and was not
  written. Beyond the stated depths nothing is proved for them.
* The drop task holds for ``ROB_SLACK`` 1, the shortest cadence and lead,
  and results for W only. Other slacks, cadences and leads across a drop,
  and data of other slots across a drop, are checked by the bench
  assertions in the tests that drop, not by a proof.
* All results hold for the reduced configurations only. The bench
  assertions carry the same properties to the full configuration, but only
  for the traffic of the tests.
* The search engine proof treats the pass arithmetic as free, so it says
  nothing about the metrics or the returned leaf. Those are checked against
  the reference model by the tests.
* The stop properties use the five-cycle bound of the search engine
  section.
* ``make formal`` has not been timed on idle processors. In the measured
  run the three search engine tasks used 1,604 of the 3,591 seconds of
  processor time, and the longest of them took 1,147 seconds of wall time.
* The full rate proof holds the late test low, and the bounded one reaches
  depth 40 with the exact test. Both need a free context at every decision
  and vectors that arrive at least 146 cycles before their slots.
* The first-leaf proof assumes the soft bound at PED_MAX before the first
  leaf, because the threshold unit is a cut point. The bench assertion
  a_tse_leaf_bound checks it in every test, which is not a proof.
* The delivery of a K-best lane (every result exactly :math:`L_{KB}`
  cycles after its load, once, in order) is not proved, neither fully nor
  to a bounded depth, in one part or in the two parts of section Split
  proof. It is checked by the bench checker in the tests only.
* The dispatch order across context loads, lane loads and erasures is
  bounded at depth 25, like the order of the depth-first traffic. A free
  lane at every K-best decision is a full proof on the dispatch unit for
  three lanes only (free-lane task). For one, two and four lanes it rests
  on the lane rule tasks and the step given in section Lane loads, which no
  tool checks.
* The free-lane task holds every vector that reaches stage 3 as a K-best
  vector without a channel erasure to the spacing. A vector that samples a
  rewritten descriptor slot is late by the descriptor rule and would leave
  as an erasure, but the proof holds it to the spacing as well. The signed
  difference also reads two consecutive K-best vectors whose t_kb lie
  :math:`2^{31}` cycles or more apart, after a long idle input, as out of
  order, so such traffic is outside the proof.
* The erasure queue fills only in the erasure queue tasks, which run with
  four entries instead of 128, are bounded at depth 25 and are not part of
  ``make formal``. The order tasks hold the queue at 128 entries, of which
  a run of 25 cycles uses only a few. A queue of many entries is checked
  only by the assertions of the unit and of the bench checker in the
  tests, whose deepest queue, measured once by hand with a probe on a copy
  of the bench, held 20 entries (erasure_rate_c4, 8 in kbest_shape).
* The cover task of the free-lane proof, a decision with exactly one free
  lane, is undecided. The case is shown reachable only by the hand run of
  a copy with the negated cover, which is not part of any target.
* The input admission proofs drive the commit handoff freely. That
  ``sit_regs`` holds ``commit_o.busy`` high in the cycles of the register
  section and checks the apply index again in cycle s + 2 is checked by
  concurrent assertions of ``sit_regs`` in simulation, not proved.
* The input admission proofs run at ``CYCLE_W`` 12 with windows and the
  K-best lead in half of the reduced range. The wrap covers run at
  ``CYCLE_W`` 5 without K-best descriptors, because the K-best lead does not
  fit that range.
