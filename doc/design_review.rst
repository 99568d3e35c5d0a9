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
channel path added row 19. Every fix is in the
specification, and every row names the test or run that covers it. Test
names are those of ``dv/tests/tests.list`` (``make test``) unless another
target is named.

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
                                                                    threshold unit follows stage 4 and prunes stored    both modes. The whole design misses
                                                                    nodes four cycles after a leaf, and passes before   the clock by 141 ps outside the engine
                                                                    that use the previous bound, which never rises.     (open)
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
