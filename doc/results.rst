==========================
Situla-SD Measured Results
==========================

.. sectnum::
   :depth: 2

.. contents::
   :depth: 1
   :local:

Targets and status
==================

The customer's targets are measured on the RTL with the top-level
testbench, the reference model and the vector generator. Every test named
below is a line of the top-level test list and runs under ``make test``. It
can be run alone with ``bash dv/run_tests.sh SIMULATOR NAME``, where the
simulator is the one the make include names. The block is built
for hard output only, so the soft-output part of each target cannot be
measured yet. Each figure comes from one run of its test on the tree of
commit 02f22f5, and a change of the RTL needs a new run.

The targets and the figures measured are listed in the following table.

==========================  ====================================  =====================================  ========================================
Target                      Customer's figure                     Measured                                Test (``make test``)
==========================  ====================================  =====================================  ========================================
Throughput, soft mode       1,024 vectors per 6,400 cycles        not measured, no soft output            none
                            sustained, 4x4 4096-QAM soft
Throughput, hard mode       same rate, hard output                1,024 vectors per 6,400 cycles, none    ``throughput_qam4096_4x4``
                                                                  erased or missing, test passes
Timing                      zero cycles of variation in D and     0 cycles in D and in C over 1,370       ``random_*``, ``timing``
                            in the cadence                        beats (section 4)
Accuracy, hard decisions    at least 99.9 % equal to float        99.932 % (20,466 of 20,480), test       ``accuracy_qam16_4x4``
                            exhaustive ML, 20,000 vectors         passes
Accuracy, LLRs              within 1 LSB of float max-log on      not measured, no soft output            none
                            99 % of unclipped bits
Graceful limits             BER under the default budget within   not measured, no pooled budget and no   none
                            1.2x of the unlimited budget,         soft output
                            4x4 64-QAM
==========================  ====================================  =====================================  ========================================

Accuracy
========

The test ``accuracy_qam16_4x4`` drives 20 symbols of 1,024 vectors (20,480
vectors) written by the vector generator in the full configuration. The
conditions are listed in the following table.

==================  ==========================================================
Condition           Value
==================  ==========================================================
Shape               4 streams, 4 antennas, 16-QAM on every stream
Channel             i.i.d. CN(0,1) Rayleigh, one draw per subcarrier, so
                    1,024 channel draws each carry 20 vectors
SNR                 17 dB, σ² = 4 / 10^1.7
Detection           MMSE off, unlimited budget, hard output
Timing              D = 4,000, C = 16
Generator seed      81
==================  ==========================================================

The SNR of 17 dB lies between the 15 dB and 20 dB points of the fixed-point
study, where the symbol error rate of the float exhaustive ML decision is
0.17 and 0.018 (Situla-SD Fixed-Point Study, section 4x4 16-QAM). Decisions
are therefore far from error-free, and the RTL must reproduce the ML
decision also where ML itself is wrong. The cadence of 16 cycles was chosen
to give every vector a long search window, so that the deadline rarely
stops a search. Most of the run time of the test is the generator's
exhaustive ML over 65,536 candidates for each of the 20,480 vectors.

The hard decision of every output beat is read back from the signs of its
LLRs through the label tables (a negative LLR is a bit of 1), and the point
indices are compared with those of the generator's floating-point
exhaustive ML on the same quantized inputs. An erased beat or a beat that
matches no generated vector counts as a disagreement. Every beat is also
compared with the reference model, and the model compares its own
unlimited searches with its fixed-point exhaustive ML.

The result is listed in the following table.

====================================  ========================================
Quantity                              Value
====================================  ========================================
Vectors driven and shown              20,480
Hard decisions equal to float ML      20,466 (99.932 %)
Target                                at least 99.9 %
Decisions that differ from float ML   14
Of these, stopped at the deadline     8
Erased beats                          0
Beats that differ from the model      0
====================================  ========================================

Every beat equals the reference model. Of the 14 decisions that differ
from float ML, 8 come from searches stopped at their deadline even with
C = 16. The other 6 come from searches that finished, and the model's
unlimited searches all equal its fixed-point exhaustive ML in this run, so
these are differences between the fixed-point and the floating-point
metric. The 20,472 searches that finished agree with float ML on 20,466
vectors (99.971 %).

The LLR part of the target (1 LSB of the float max-log LLR on 99 % of the
unclipped bits) is not measured, because the block gives hard output only.
The generator already writes the float max-log LLRs of every vector
(``expected.txt``), so the measurement needs only the soft output.

Throughput
==========

The test ``throughput_qam4096_4x4`` offers symbols of 1,024 vectors exactly
6,400 cycles apart, start to start, in the full configuration. The
conditions are listed in the following table.

==================  ==========================================================
Condition           Value
==================  ==========================================================
Shape               4 streams, 4 antennas, 4096-QAM on every stream
Channel             i.i.d. Rayleigh with entries CN(0, 0.25), one draw per
                    subcarrier, so the received signal power per antenna is 1
SNR                 40 dB
Detection           MMSE off, unlimited budget (the search ends at its
                    deadline), hard output
Timing              D = 600, C = 6, so 1,024 vectors take 6,144 cycles
Symbols             4, back to back, after one channel upload
==================  ==========================================================

Every output beat is counted as finished (no flag), stopped early at its
deadline (early_stop) or erased (erasure, with or without missing). The test
fails when a symbol does not start exactly 6,400 cycles after the previous
one, when a symbol has fewer than 1,024 beats, when any beat is erased or
missing, or when the late-dispatch, no-leaf, late-result or missing counter
is not zero.

The result is listed in the following table.

====================================  ========================================
Quantity                              Value
====================================  ========================================
Symbol start to start                 6,400 cycles, every symbol
Beats per symbol                      1,024, first to last 6,138 cycles
Vectors shown                         4,096
Finished                              3,655
Stopped at the deadline               441
Erased or missing                     0
Late dispatch, no leaf, late result   0, 0 and 0
Smallest margin (counter)             20 cycles
Beats that differ from the model      0
====================================  ========================================

Every symbol was admitted exactly 6,400 cycles after the previous one, and
every vector was shown in its slot with a detection result, so the block
sustains 1,024 vectors per 6,400 cycles in hard mode at 4x4 4096-QAM. The
search of about one vector in nine was stopped at its deadline and returned
the best leaf found by then, as the unlimited budget at C = 6 allows.

This is a hard-mode figure. The customer's throughput target is stated for
soft mode, whose search keeps counter-hypothesis metrics and is not built,
so the soft-mode target remains unmeasured.

Timing
======

``make test`` prints the deviation of every output beat from
:math:`T_0 + D + nC` and of every step between consecutive beats from C,
over the random tests with the sink always ready. Over 1,370 beats of six
random tests both deviations were 0 cycles, and all seven random tests
passed. The two tests of this document showed 24,576 further beats, also
with no deviation.

Not measured
============

The following targets are not measured, for the reasons given.

* Accuracy of the LLRs, because the block has no soft output.
* Soft-mode throughput, because the block has no soft output.
* Graceful limits, because the pooled budget is not built (the pooled
  policy behaves as the per-vector cap) and the bit error rate at the
  output of a soft detector cannot be taken from hard output alone.
