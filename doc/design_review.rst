========================
Situla-SD Design Review
========================

.. sectnum::

Method
======

The plan was reviewed before design work by reviewers who had only the
requirements and the plan. They worked concrete cases through it, and each
fault below comes with its failing case. A second reading of the plan and the
requirements added the cases of the second table, and a reading of the
channel path added row 19. The two-phase soft search was reviewed in the
same way after it was specified, which added rows 20 and 21, and so were
yield stops, which added rows 22 to 24. The eight-stream design of release
2.0 (Architecture, section Eight streams) added rows 25 and 26, and the
K-best mode (Architecture, section K-best mode) added rows 27 to 30. The
commit hold at admission and the erasure queue of the dispatch unit added
rows 31 to 34. Every
fix is in the
specification, and every row names the test or run that covers it, or says
that none does. Test names are those of ``dv/tests/tests.list`` (``make
test``) unless another target is named.

First review
============

The faults of the first review are listed in the following table.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
1     The engine's node loop put a subtract before a      serious   The PED is formed as (z − g·s)² from a scaled       ``make synth`` of sit_tse at 1,876 ps
      multiply and a multiply before a subtract in one              residual kept beside every center, with g·s         (met); the engine bench
      stage, and the soft threshold recompute sat                   merged into the subtract. The leaf and prune        (``dv/tse/run.sh``) against exhaustive
      between stage 4 and the next stage 1.                         compares of stage 4 run in parallel. The soft       ML and max-log under the same metric,
                                                                    threshold unit follows stage 4 and prunes stored    both modes. The release-1.0 whole design
                                                                    nodes four cycles after a leaf, and passes before   met the clock by 34 ps (``make synth
                                                                    that use the previous bound, which never rises.     SYNTH_UNITS=sit_top``). The release-2.0
                                                                                                                        whole design misses it by 20 ps on the
                                                                                                                        engine's first-leaf flags, not on the
                                                                                                                        node loop (``make synth
                                                                                                                        SYNTH_UNITS=sit_top SYNTH_KEEP=sit_tse``)
2     A pool stop ends all 64 contexts at once with       serious   Results are granted oldest slot first across all    ``rev2_cap_stop`` (cap stops at C = 4
      C = 6, and round-robin arbitration delivers an                engines and the erasure port, one transfer per      with every context busy),
      engine's fourth result far past L_tail, so a                  four cycles, and an engine's port belongs to its    ``rev2_pool_stop_all`` (one pool stop of
      searched vector goes out as missing.                          oldest busy context. L_tail covers one transfer     all 64 contexts at C = 4)
                                                                    in progress plus its own.
3     A vector that arrives after its slot gets an        serious   ROB valid bits and slot tags are reset flops. A     ``rev3_late_input``,
      erasure result that is written into a reused ROB              write is accepted only before its slot closes, a    ``rev3_reset_skip``,
      entry and delivered as another vector, also after             later one is discarded and counted.                 ``err_late_vector``
      a reset.
4     A commit one symbol ahead misses its apply during   serious   The commit completes only after derivation. A       ``rev4_commit_ahead``,
      derivation and stays pending for 65,536 symbols,              pending descriptor applies at the first admitted    ``rev4_index_wrap``
      blocking every later commit.                                  symbol at or past its index over half the 16-bit
                                                                    range. A commit into the past half is rejected.
5     A bank becomes active while matrices are still      serious   Banks are free, loading, loaded, active or          ``rev5_upload_apply``,
      being written, a loaded bank is overwritten, or an            draining. An upload latches its bank, the flip      ``err_bank_busy``,
      upload held on the shared bus deadlocks behind the            symbol waits for every accepted matrix, an          ``err_chan_not_ready``,
      data beat that would free its bank.                           incomplete active bank erases its symbols, and an   ``chan_written``
                                                                    upload that finds no free or draining bank is
                                                                    discarded.
6     A descriptor that lowers D makes the output         serious   The first beat of a symbol is held until its        ``rev6_lower_d``,
      windows of two symbols overlap, and the two-                  window starts after the previous one ends and the   ``err_admit_hold``
      symbol rule depended on search progress.                      last slot of the symbol before that has passed.
7     The deadline comparator waits on a vector until     serious   Every context has its own stop time and equality    ``rev7_deadline_all``
      its result leaves, so every later stop slips and              comparator, so a stop never waits for another
      the tail allowance is exceeded after about 100                context. This replaces the single comparator of
      vectors.                                                      the plan.
8     The egress raised tvalid only with tready, and a    minor     tvalid rises at the slot whatever tready does,      ``rev8_wait_valid``,
      drop discarded the beat already shown.                        and a shown beat stays until it is taken.           ``rev8_drop_shown``, handshake
                                                                                                                        assertions of the testbench
9     Pools chosen by symbol parity are shared by two     minor     The pool is chosen by a bit that toggles at every   ``rev9_pool_skip``
      symbols in flight once a symbol is skipped.                   admitted symbol (``pool_sel`` of the tag).
10    An LLR that rounds to zero has no sign.             minor     A nonzero-bit magnitude of 0 is raised to 1.        ``soft_round_zero``; scoreboard sign
                                                                                                                        check on every non-erased LLR
11    A 16-beat slack FIFO of wide beats would need a     minor     The slack lives in the ROB, and dispatch is gated   ``backpressure``
      one-port macro that cannot push and pop in one                by slot time, so backpressure never moves a
      cycle.                                                        dispatch.
12    A pass that stores back a sibling needs its         minor     Stage 3 forms the children center of the stored-    engine bench (``dv/tse/run.sh``)
      children center, which no stage formed.                       back sibling.
====  ==================================================  ========  ==================================================  ==========================================

Second review
=============

The cases of the second reading are listed in the following table.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
13    A flip to a bank that received no new upload        serious   A bank's valid bits are cleared when it becomes     ``flip_no_upload``
      still holds an old packet's valid records, so the             free, and a flip to a bank that is not complete
      packet is detected with the wrong channel.                    erases its symbols as channel-not-ready.
14    The metric rebuilt from R normalized by a tiny      serious   The R record holds the unnormalized R. Residuals    engine bench near-singular cases, QRD
      r_kk loses the interference of the upper streams.             are updated with R·K, and normalized centers only   bench singular cases (``dv/qrd/run.sh``)
                                                                    propose candidates.
15    After more than 2^31 idle cycles an old window      serious   Each symbol's window is tracked by a flag that is   ``long_idle`` (a short idle gap);
      end appears to lie in the future and the next                 cleared when its last slot passes, and the time     ``make formal`` ``ingress_admit``, the
      symbol is held for seconds.                                   comparison applies only while it is set.            admission rule proved across the wrap
                                                                                                                        of an 8-bit cycle counter
16    Nothing defines where an upload ends, so one bad    serious   Uploads carry first and last markers. An upload     ``upload_bad_last``, ``err_chan_outside``
      matrix can leave an upload open and misalign the              ends with its last matrix, written or discarded,
      banks.                                                        and a new first marker ends an open upload.
17    Siblings ordered by a rounded center but pruned by  serious   The sliced point is corrected once with z − g·s     engine bench near-singular and
      a separately rounded residual can abandon a                   and the zigzag direction is taken from it. A        off-center runs (``dv/tse/run.sh``,
      closer sibling.                                               pass checks with the same distance that the         modes 5 and 6) against exhaustive ML
                                                                    corrected point lies within one unit of z/g. If     and max-log, both modes
                                                                    it does not, the siblings are unordered and are
                                                                    judged by their parent's PED, so any center
                                                                    error is safe.
18    Waiting beats that span two symbols leave the       minor     The symbol of the oldest waiting beat is dropped    ``drop_two_symbols``
      dropped symbol undefined.                                     and later symbols are kept. The beat on the port
                                                                    does not count towards the 16.
19    A matrix of an upload discarded at a channel flip,  serious   None needed in the RTL. The flip symbol is held     ``rev19_discarded_matrix``;
      already inside the QR unit, is written into its               until the channel FIFO, the QR unit and the         ``make formal`` ``ingress_flip``
      bank after that bank has drained and a new upload             channel memory's write sequencer are empty, and
      started there.                                                later beats of the discarded upload are dropped,
                                                                    so no such matrix exists. The input section
                                                                    states the rule.
====  ==================================================  ========  ==================================================  ==========================================

Two-phase soft search
=====================

The two-phase soft search was reviewed against the requirements, the
architecture and the specification (Interface Specification, Tree search,
sections Context state, Pass, Soft mode, Search phases and Pass timing, and
Dispatch, section Budget pools). The cases of the following table were
worked through the rules pass by pass, and cycle by cycle where the timing
matters. None of them gives a wrong leaf, a wrong metric, a lost stop or a
changed budget. In the table :math:`t_s` is the slot cycle in which a
context in phase 1 first has no node, and pass n is issued in cycle
:math:`t_n`. The engine bench (``dv/tse/run.sh``) places the stops of a
share of its soft loads against :math:`t_s` in the runs with a target
percentage. Its reference checks the outcome of each case on every load that
reaches it, and against exhaustive ML wherever the tree is small enough for
the exhaustive check.

====  ==================================  ==========================================================  ========================================
Case  Worked case                         Outcome under the rules                                     Covered by
====  ==================================  ==========================================================  ========================================
1     deadline pulse in cycle             A pulse counts from the next slot cycle, so the root pass   engine bench, deadline at :math:`t_s`,
      :math:`t_s`                         issues at :math:`t_s` and the search ends at :math:`t_s +   leaf checked against exhaustive ML
                                          4` by a deadline stop in phase 2. Phase 2 holds the ML
                                          path then, so it cannot end naturally in that slot.
2     deadline pulse 1 to 4 cycles        The stop holds at :math:`t_s`, no root pass issues, and     engine bench, deadline 1 to 9 cycles
      before :math:`t_s`                  the search ends there by a stop with no node                before :math:`t_s`
                                          (``deadline_stop`` set), holding the exhaustive ML leaf.
3     budget pulse in phase 1 without a   The pulse waits for the first leaf and the context stops    engine bench, budget pulses 1 to 8
      leaf                                in the next slot cycle, as in hard mode. If phase 1 ends    cycles after the load
                                          at that leaf, the stop falls on :math:`t_s`.
4     budget pulse in phase 1 with a      The context stops in the next slot cycle, at :math:`t_s`    engine bench, budget at :math:`t_s - 1`,
      leaf, at :math:`t_s - 1` and at     without a root pass for a pulse before :math:`t_s`, and at  at :math:`t_s` and in phase 2
      :math:`t_s`                         :math:`t_s + 4` after the root pass for a pulse in
                                          :math:`t_s`.
5     cap equal to the passes of phase    The stop holds at :math:`t_s`, so the search ends with      engine bench, cap at and one above the
      1, and one above                    ``budget_stop``, while a hard search with the same cap      passes of phase 1
                                          ends naturally. One pass more lets the root pass issue.
6     round n in flight, root pass at     Round n lands with the root pass's writes. No entry was     engine bench, every switch. The
      :math:`t_n + 4`                     valid after pass n and the root's entry is written at that  reference checks that phase 1 ends in
                                          edge, so nothing is pruned. The root pass uses the Λ from   the slot cycle in which the hard search
                                          before round n (PED_MAX after a single leaf), which costs   of the same load ends.
                                          passes only.
7     round n in flight, root pass at     Round n lands with the writes of the pass at :math:`t_n +   as case 6
      :math:`t_n + 8`                     4`, whose keys are at most the radius after pass n, so
                                          nothing is pruned.
8     rounds of phase 1                   Every key that a phase-1 pass writes or keeps is at most    engine bench. The reference counts a
                                          the radius after the pass (steps 1, 4, 5 and 6), and every  prune by a phase-1 round as a failure.
                                          threshold is at least the radius, so no round of phase 1
                                          prunes.
9     leaf of equal metric and smaller    Cannot occur. Phase 1 prunes strictly and applies the tie   engine bench mode 3 (exact ties) with
      index in phase 2                    rule, so it accepts the smallest index of the smallest      targets
                                          metric. The ML leaf met again in phase 2 is not accepted
                                          and differs from the ML in no bit.
10    unordered children in both phases   Keys are parent PEDs in both phases and phase 1 is the      engine bench modes 5 and 6 with targets,
                                          hard search, so no rule changes.                            unordered children counted per phase
11    BPSK Q levels                       The single point is expanded in both phases and has no      engine bench modes 7 and 8
                                          bit, so it adds nothing to Λ.
12    phase 1 ending at its first leaf    One BPSK stream whose second point of level 1 is pruned at  engine bench mode 8, phase 1 ending at
                                          pass 2 switches at pass 3 with Λ = PED_MAX. The second      its first leaf counted
                                          point is written at the edge where round 2 lands, no later
                                          round lands before the slot that expands it, and the
                                          search takes five passes against three for the
                                          single-phase search, with the same result.
13    early-stop LLR modes with a stop    ``early_keep`` clear gives ±clip with the ML signs, and     ``soft_early_drop``, ``soft_early_keep``
      in phase 2                          set gives the metrics found, each at least its exact
                                          value.
14    dispatcher reserve and first leaf   The first leaf still comes after L passes and raises        engine bench (one first-leaf pulse per
                                          ``first_leaf_o`` once. The root pass records no first leaf  load), ``pool_first_leaf_soft``,
                                          because the leaf is kept, so the release, the reserve of L  ``rev2_pool_stop_all``
                                          passes and the bound of R − V are unchanged. A
                                          context in phase 2 holds a leaf and obeys a budget pulse.
15    unlimited budget                    Phase 1 leaves every λ̄ at or above its exact value, and     engine bench. The reference compares the
                                          phase 2 keeps every node within a bound at least its exact  two searches on every unlimited soft
                                          threshold, so the result equals that of the single-phase    load, and both with exhaustive ML and
                                          search. Only the pass counts differ.                        max-log.
16    deadlines, L_tail and L_leaf        The stop conditions hold in both phases, so a deadline      engine bench, ``rev7_deadline_all``
                                          still ends a search in the first slot cycle after its
                                          pulse, and the first leaf still takes L passes from the
                                          load. L_tail = 40 and :math:`L_{leaf} = 16 + 4L` stay
                                          valid.
17    accuracy, throughput and graceful   At the product rate the passes of a vector are set by its   ``accuracy_qam16_4x4_soft`` (counts
      limits                              deadline, so the throughput is unchanged. The accuracy      deadline stops),
                                          test gives about 1,000 passes per vector, and phase 1 adds  ``throughput_qam4096_4x4_soft``,
                                          the passes of the hard search to every soft search. On the  ``graceful_target_qam64_4x4``
                                          1,630 unlimited soft loads of the engine bench the
                                          two-phase search took 344,456 passes against 287,996 for
                                          the single-phase search, 72,221 of them in phase 1 (``bash
                                          dv/tse/run.sh``). The root vector adds 21 flops per
                                          context, because the rest of it stays in the parent store
                                          of the top buffer level.
====  ==================================  ==========================================================  ========================================

The faults found are listed in the following table. Both are statements of
the specification that the new rules made false. Both need a change of its
wording only, which the Tree search section now carries. Neither needs a change of the RTL beyond the two-phase
rule itself.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
20    A soft load whose phase 1 has no node at            minor     Fixed: Pass timing lets a context issue a           engine bench, every switch (phase 1
      :math:`t_s` and no stop. Pass timing says that a              pass when it has a node or is in phase 1 of a soft  checked against the hard search, the root
      context issues a pass only if it has a node, so               search, so the root pass of Search phases is the    pass against its slot cycle)
      the search ends naturally at :math:`t_s`, while               only reading.
      Search phases issues the root pass there.
21    A soft load whose first leaf pass leaves an entry   minor     Fixed: Soft mode says that both                     engine bench, every soft load (phase 1
      with a key above the new radius. Soft mode says               statements hold for phase 2. Phase 1 prunes         against the hard search, unlimited loads
      that nothing is pruned before the first round                 against the radius, and phase 2 visits again what   against exhaustive max-log)
      takes effect and that a pass always compares                  it pruned.
      against a bound at least its node's exact one,
      while step 6 of phase 1 prunes the entry at once
      against the radius.
====  ==================================================  ========  ==================================================  ==========================================

Yield stops
===========

Yield stops were reviewed against the requirements, the architecture and
the specification (Dispatch, sections Dispatch rules, Deadline stops, Budget
pools and Yield stops, Tree search, sections Pass timing and Result, and
Output, section Result arbitration). In the tables below the unit yields in
cycle u, so the budget pulse arrives in u + 1, and the yielded search ends in
slot cycle :math:`t_F`. With an idle arbiter its beat 0 is offered in
:math:`t_F + 1`, its beats are taken in :math:`t_F + 3` to :math:`t_F + 6`,
and the context is free in :math:`t_F + 7`, so in u + 9 at the earliest.
The engine bench (``dv/tse/run.sh``) checks ``yield_valid_o`` and
``yield_ctx_o`` in every cycle and gives yields as the dispatcher does, a
budget pulse in the cycle after an offer, in the runs with a yield rate.
Against the engine with yield stops its 48 four-stream runs passed 41,520
checks with no failure (``bash dv/tse/run.sh``, part of ``make test``). The
offer was high in 926,977 cycles and matched the reference in every cycle.
Of 1,197 yields, 870 ended by the budget pulse, 273 by a deadline pulse
beside it, 7 at the cap and 47 naturally, and 1,083 of the yielded leaves
were checked against exhaustive ML. The top-level test ``pool_yield`` runs
yields through the dispatcher under the pooled and the cap policy and
compares every beat, the BUDGET counter and POOL_EXHAUSTED with the model.
No test aims at a case below whose coverage reads none.

The cases of the following table were worked through the rules cycle by
cycle. None of them gives a wrong leaf, a lost or doubled stop, a changed
budget or a moved output beat.

====  ==================================  ==========================================================  ========================================
Case  Worked case                         Outcome under the rules                                     Covered by
====  ==================================  ==========================================================  ========================================
1     deadline pulse of the yielded       Both pulses have arrived before the first slot cycle after  engine bench yield runs, deadline pulse
      context in u or in u + 1            u + 1, so the search ends there with ``deadline_stop`` set  in u, u + 1 or u + 2 on one yield in
                                          and ``budget_stop`` clear. The dispatcher raises its        four
                                          ``deadline_stop`` event as usual. A deadline in u + 2 that
                                          falls on that slot cycle has no effect, and the search
                                          ends by the budget.
2     phase 2 ends naturally in u or      The offer is formed from the state at the start of u, so    engine bench yield runs (yields that end
      u + 1                               it is high in :math:`t_F` itself. The pulse comes in        naturally are counted); row 24
                                          :math:`t_F` or after it and has no effect. The context
                                          frees on its own and ``sent`` stays set.
3     yielded result behind older         The yielded vector is the oldest busy one of its engine,    ``rev2_pool_stop_all``,
      results at the LLR unit, and        and later loads carry higher slots, so its port offers it   ``rev7_deadline_all`` (both without
      L_tail                              at :math:`t_F + 1`. The arbiter grants it only when no      yields)
                                          older result is a candidate, so it can delay an older
                                          result by the one transfer in progress that L_tail already
                                          holds, as a natural end can. An older result that ends
                                          early is only granted earlier. With all 64 contexts
                                          stopped at once the i-th oldest result is still granted
                                          by its deadline plus 10, and the terms of L_tail = 40 are
                                          unchanged. The yielded context may wait up to 63
                                          transfers, about 260 cycles, while its head waits.
4     head leaves as a late erasure       Y is cleared when the head leaves, the yielded context      none (row 23)
      while Y is set                      frees later and goes to the next head. A yield in u whose
                                          head has :math:`t_{disp} \le` u + 9 can never serve that
                                          head.
5     yielded context frees after the     Y is cleared at that load, and the next head may yield      none (row 23)
      head was loaded elsewhere           again before the first yielded context frees. Every head
                                          causes at most one yield, and a freed context serves the
                                          head that waits when it frees.
6     two symbols in flight               A head of symbol k + 1 under any policy can yield a         none
                                          context of a pooled symbol k that is in phase 2, which
                                          keeps its exhaustive ML decision. A context of a symbol
                                          whose pool is inactive is never yielded. When a pool is
                                          loaded in u, its old symbol holds no context by the
                                          two-symbol rule, so no stale member is yielded.
7     pool exhausted in u, the cycle of   A yield needs E clear in u and a budget stop needs E set,   none
      the yield                           so the two never meet on one context in one cycle. The
                                          yielded context is pulsed in u + 1 and the other members
                                          in u + 2, once each, because ``sent`` is set by the yield.
8     cap and unlimited policies, hard    Their pools are inactive, so none of their contexts is      engine bench (no offer in hard mode or
      mode                                yielded. A hard search has no phase 2 and is never          phase 1, every cycle)
                                          offered.
9     oldest busy context as the only     The port of an engine belongs to its oldest busy context,   engine bench yield runs (offer compared
      candidate                           so the yielded context is never held back by an older       with the oldest busy context)
                                          search of its engine. An engine whose oldest busy context
                                          is in phase 1 or has ended offers nothing, even with a
                                          younger context in phase 2.
10    yield, reload, yield again          A load is yielded at most once (``sent``). A reloaded       engine bench yield runs
                                          context is in phase 1 and is not offered until its
                                          hard-mode search has ended, so every yield ends a search
                                          that holds its exhaustive ML leaf and no loop can run
                                          without progress. The lowest engine is taken first, which
                                          only decides whose LLR magnitudes are cut.
11    Y never released                    A waiting head leaves once a context frees or as a late     none
                                          erasure at :math:`t_{disp}`, and the slot gate, once open,
                                          stays open. Y is cleared then.
12    yield in a load cycle               The context loaded in that cycle shows ``ctx_free_i``       none
                                          high, so the condition that every context is busy fails.
13    reorder buffer and output timing    A yield only moves a result earlier, and the slot gate      none
                                          still decides dispatch, so D, C and the ROB window are
                                          unchanged.
14    early-stop LLR modes                A yielded result has ``budget_stop`` set. With              ``soft_early_drop``,
                                          ``early_keep`` clear it gives ±clip with the ML signs,      ``soft_early_keep`` (both without
                                          with it set the metrics found, each at least its exact      yields)
                                          value. Its hard decision is the exhaustive ML one, so the
                                          bit error rate of the vector is that of the unlimited
                                          search.
15    pool registers                      A search in phase 2 has been released at its first leaf     engine bench (one first-leaf pulse per
                                          and charges nothing after its stop, so R, V and the bound   load)
                                          of R − V are unchanged.
====  ==================================  ==========================================================  ========================================

The faults found are listed in the following table. All three need a change
of the wording only, which the Dispatch section, the register map and the
exceptions table now carry.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
22    Reset values of the registers (pooled, pool         minor     Fixed: the exceptions table, counter 8              ``pool_yield`` (BUDGET equal to the
      102,400, cap 65,535), 4x4 64-QAM soft at 1,024                and interrupt bit 8 name a yield beside the cap     model's yield stops, POOL_EXHAUSTED 1,
      vectors per 6,400 cycles. No pool is exhausted                and the pool, and Yield stops says that             on 4x4 16-QAM soft with pools of its
      and no cap reached, yet every yield ends with                 POOL_EXHAUSTED tells an undersized pool. A          own)
      ``budget_stop``, so counter 8 and interrupt bit 8             separate flag and counter would need RTL.
      count it. The exceptions table counts only cap
      and pool stops there.
23    Head H1 yields in u, another context frees in       minor     Fixed: every head gives rise to at most             none (a statement only)
      u + 3 and takes H1, Y is cleared, and head H2                 one yield, and a freed context serves the head
      yields again in u + 5 while the first yielded                 that waits when it frees.
      context frees in u + 9 at the earliest. Yield
      stops says that at most one yield waits for its
      context at a time and that the head takes the
      context the yield frees.
24    A search in phase 2 that ends naturally in u or     minor     Fixed: a search that ends naturally in              engine bench yield runs (yields that end
      u + 1. Yield stops says that it ends after the                the cycle of the yield or of the pulse keeps        naturally are counted and checked)
      pulse with ``budget_stop`` set, while Pass timing             ``budget_stop`` clear. The sentence on a yield
      ignores a pulse in :math:`t_F` or later, so it                and a budget stop of one cycle can go, because
      ends naturally with ``budget_stop`` clear.                    the two cannot meet.
====  ==================================================  ========  ==================================================  ==========================================

Eight streams
=============

The eight-stream design of release 2.0 was reviewed by one reviewer who had
only the requirements, the plan and the release-1.0 specification. The reviewer
worked an 8x8 symbol end to end, switches between four and eight streams
with an upload in flight and a bank draining, and the budget and register
limits at eight streams. The faults found are listed in the following
table.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
25    The eight-stream build is synthesized at 1,876 ps   serious   The engine budget is 2.5 times the release-1.0      ``make synth`` of the sixteen-level engine
      and then as a whole on a machine of 24 GiB. One               engine. The flow is hierarchical, with the engine   alone (met) and of the whole design with
      context holds about 21,400 bits at 16 levels                  synthesized once and kept as one block in the       the engine kept as one block, both at
      against 8,100 at 8, so an engine has about 94,000             whole-design run. The sixteen-level engine is       1,876 ps. Their figures are in the
      registers and 540,000 cells and the design about              synthesized alone at 1,876 ps before the other      measured results (sections Units alone
      9.9 million cells, which needs about 28 GB for a              units are built on it, with the node choice moved   and Whole design).
      flat synthesis. Release 1.0 met the clock by 34 ps            out of stage 1 and each level's coefficients
      on engine paths that sixteen levels widen (node               arranged at load.
      select from 10 to 18 sources, store reads 2.4
      times, coefficient choice from 3 pairs to 7, a
      16-level encoder and threshold maxima), and a
      fifth stage would break one pass per cycle with
      four contexts.
26    Commit of eight streams of 64-QAM with N_vec =      minor     STREAMS widens to 4 bits (bit 3 of CFG was free).   ``eight_pool_reserve`` (commit and apply
      1,024 and the pooled budget. A 3-bit STREAMS field            Every count is sized for 16 levels, 8 streams and   of an eight-stream, 1,024-vector
      stores 8 as 0 and the commit fails with code 3.               a first-leaf reserve of 15 bits. PARAMS2, MOD_HI    descriptor with the pooled budget, reserve
      Widened alone, each next count of release 1.0                 and SIGMA2_4 to SIGMA2_7 sit at offsets that        against the model),
      wraps in turn: a 4-bit level count (16 becomes 0),            release 1.0 leaves unmapped, so every register of   ``eight_commit_errors``,
      a 3-bit pool stream count and a 14-bit first-leaf             release 1.0 keeps its offset and format.            ``regs_eight_map``
      reserve (16,384 becomes 0, so the reserve
      vanishes). PARAMS has no free bits, and SIGMA2
      registers of streams 4 to 7 cannot follow that of
      stream 3, because the next offset is taken.
====  ==================================================  ========  ==================================================  ==========================================

Each top-level test of the eight-stream rules checks every output beat, its
cycle and every APB response against the reference model. The tests are
listed in the following table. Whether each passes is recorded in the
README and in the measured results.

==========================  ==========================================================================
Test                        Stimulus and check
==========================  ==========================================================================
``eight_identity_hard``     8x8 identity channel, hard output
``eight_qam64_throughput``  8x8 64-QAM soft at 1,024 vectors per 6,400 cycles with the default budget:
                            no erased, missing or leafless beat, and zero variation of D and C
``eight_qpsk_accuracy``     8x8 QPSK with unlimited budget on at least 4,096 vectors: hard decisions
                            equal to floating-point exhaustive ML on at least 99.9 %, LLRs within 1
                            LSB of floating-point max-log on at least 99 % of unclipped bits
``eight_mixed_mod``         eight streams of mixed modulation from BPSK to 64-QAM, BPSK beside 64-QAM
``eight_near_singular``     8x8 near-singular channel with a tiny R diagonal
``eight_ties``              exact metric ties at eight streams
``eight_mode_switch``       four streams to eight at a programmed symbol, with the eight-column upload
                            written while the four-stream bank serves vectors in the engines, and back
                            to four
``eight_shape_mismatch``    a descriptor that changes the stream or antenna count without a new
                            channel: every vector erased with channel-not-ready and counted
``eight_commit_errors``     commits of five to eight streams with a stream above 64-QAM (code 10) and
                            of more than eight streams (code 3)
``eight_framing_errors``    an eight-column matrix without column 7, columns out of order, and a
                            column of 4 or more in a four-column upload: each a framing error with the
                            subcarrier left invalid
``eight_pool_reserve``      pooled budget at eight streams and 1,024 vectors, with the reserve of
                            16,384 passes and the pool commit check
``eight_reset_mid``         reset in mid-traffic of an eight-stream symbol, then an APB access and an
                            input beat in the first cycle after it
``eight_ber_qam64``         8x8 64-QAM with the default budget: BER against the search that nothing
                            stops, reported without a limit
``regs_eight_map``          PARAMS2, MOD_HI and SIGMA2_4 to SIGMA2_7: reset values, access types and
                            byte strobes
``eight_noise_refused``     commits of five to eight streams in soft or MMSE mode with the noise
                            variance of a used stream at zero (code 5), and zero noise variances
                            accepted in hard mode without MMSE and on streams above the count
``gen_file@mixed_6x8``      generated case of six streams of BPSK and 64-QAM on eight antennas at
                            32 dB, two symbols of 16 vectors, hard decisions also against
                            floating-point exhaustive ML
``gen_file@mmse_7x8``       generated case of seven QPSK streams on eight antennas with MMSE at
                            25 dB, two symbols of 16 vectors, hard decisions also against
                            floating-point exhaustive ML
==========================  ==========================================================================

K-best mode
===========

The K-best mode (Architecture, section K-best mode) was reviewed by one
reviewer who had only the requirements and the plan. The reviewer worked a
K-best symbol at the product rate, mode changes between depth-first and
K-best, the lane rate, the latency, the ROB window and the memory ports.
The equivalence with the depth-first search for 2x2 QPSK, the lane-rate
commit check and the arbiter bound at C = 6 held. The faults found are
listed in the following table. The plan had at first replaced the windows
rule by a rule on dispatch deadlines, and rows 28 to 30 concern a lane whose
constants, boundary and first children were not yet placed.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
27    K-best symbol 9 (D = 1,500, T0 = 0, C = 6) has its  serious   The windows rule stays, and the K-best order row    ``kbest_mode_change``,
      last latest dispatch at 6,498. Depth-first symbol             is added: when either symbol is K-best, the first   ``kbest_two_modes``
      10 (D = 600) arrives at 6,400 with its first                  latest dispatch time of symbol k is at least the
      latest dispatch at 6,920, so a rule on dispatch               last one of symbol k − 1 plus C(k − 1).
      deadlines alone admits it, and its first slot at
      7,000 falls before beats 917 to 1,023 of symbol
      9. Between two symbols of one mode such a rule
      also loses one cadence.
28    Lane constants in one single-port RAM: at K = 16    serious   One single-port RAM per stream row, each with one   ``dv/kbest/run.sh`` (one load per lane
      a lane takes a vector every 16 cycles, writes                 write per load and two reads per 16-cycle frame     every 16 cycles), ``kbest_qam64_8x8``
      eight rows and serves 16 stage reads in that time,            on fixed phases. The clip radii travel with the
      24 accesses on one port, so three lanes miss                  vector. The depth is the vectors in flight,
      C = 6. The last stage's clamp also needs every                :math:`L_{KB}/16`.
      stream's clip radius.
29    Each stage boundary on one port with only the       serious   The next-child state sits in flops beside each      ``dv/kbest/run.sh``, ``make synth`` of
      frontier PEDs in flops: a stage writes a survivor             PED, the children center is formed before the       sit_kbest alone
      every cycle, and the stage below reads the                    survivor is written, so each survivor is written
      winner's entry and writes back its next child's               once, and the boundary is a 1R1W register file.
      state, one read and two writes per cycle.
30    At K = 16 a slot must start vector v + 4 with the   serious   A fill path between the stages forms each           ``dv/kbest/run.sh`` (offer exactly
      first children of its 16 parents as v ends, but               survivor's first child as it is emitted, into a     L_KB after the load),
      nothing forms them and the slot's PED flops are               second frontier bank per slot. Its depth is part    ``kbest_qam64_8x8`` (no erased beat)
      held by v. Filling them in the slot's own cycles              of the stage period of 80 cycles and of
      halves the lane rate (three lanes miss C = 6),                :math:`L_{KB}` = 1,344.
      and L_KB near 2,050 exceeds the ROB window.
====  ==================================================  ========  ==================================================  ==========================================

One choice was made after the review. A K-best vector is loaded exactly at
:math:`t_{kb}` rather than as early as the ROB window allows, so that its
result is offered at its stop deadline and a lane never offers more than
one result at a time (Architecture, section Dispatch and timing).

Commit hold and erasure queue
=============================

Two changes were reviewed before their RTL was written, by one reviewer who
had only the requirements, the architecture and the specification. The
first holds a symbol start while a commit that would apply to it is checked
or derived, and checks the apply index a second time in s + 2. The second
lets channel and late erasures leave the queue head at once into an erasure
queue, so that an erasure waiting for its slot gate or for the erasure port
no longer holds the K-best heads behind it. The reviewer worked starts in
every cycle from s to s + 87 of a commit, commits refused in either check,
a commit while one is pending, the first descriptor after reset, the wrap
of the symbol index, the arbitration of the erasure port, the reorder
window, bank draining and pool releases, and mixes of depth-first and
K-best symbols in both configurations. The faults found are listed in the
following table.

====  ==================================================  ========  ==================================================  ==========================================
No.   Failing case                                        Severity  Fix                                                 Covered by
====  ==================================================  ========  ==================================================  ==========================================
31    Default configuration, one K-best symbol at C = 6   serious   The queue holds 128 entries. The specification      ``erasure_queue_run`` (full configuration)
      with subcarriers 300 to 499 not uploaded and the              bounds the entries that wait for the port by
      input ahead of the cadence. The erasures are sent             :math:`1{,}344 \cdot (2/C - 1/4)`, 112 at C = 6,
      from their gate while three lanes' results hold               and those that wait for their gate by 80 in the
      the LLR unit, so they leave at one per 12 cycles              reduced configuration (Dispatch, section Erasure
      and a queue of 64 fills. Head 500 and about 115               queue).
      valid K-best heads behind it pass their t_kb.
32    A late depth-first erasure that finds the queue     minor     An erasure that finds the queue empty, its gate     ``erasure_queue_prompt``
      empty entered it and was sent a cycle later, so a             open and the erasure port free is sent in its
      result that reached the reorder buffer 6 cycles               decision cycle, and ``ers_next_valid_o`` also
      before its slot now arrives 5 cycles before it and            names an erasure decided in that cycle, so such an
      turns into a missing beat.                                    erasure leaves as in release 2.0.
33    Reduced configuration, a depth-first symbol of 64   minor     The bound of entries that wait for their gate is    model self-test (two symbols of channel
      channel erasures with a distant slot followed by              taken over the two symbols in flight, 80 entries,   erasures, 80 entries wait),
      a K-best symbol of erasures: 80 entries wait for              below the depth of 128.                             ``erasure_queue_shape``
      their gate, more than the 39 that the text gave
      for one K-best symbol.
34    A commit that fails its first check is busy in      minor     The one-cycle hold behind a failing commit is       ``commit_hold_refused``,
      s + 1, so a start in s + 2 is held for a cycle.               specified (Input, section Admission). The top-      ``commit_hold_check_cycle``
      The top-level admission row also held a start in              level row now speaks of the cycle before, as the
      s + 1, where the input rule admits it with the                input rule does.
      previous descriptor.
====  ==================================================  ========  ==================================================  ==========================================
