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
simulator is the one the make include names. Each figure comes from one run
of its test on the tree that carries this document, and a change of the RTL
needs a new run.

The targets and the figures measured are listed in the following table.

==========================  ====================================  =====================================  ========================================
Target                      Customer's figure                     Measured                                Test (``make test``)
==========================  ====================================  =====================================  ========================================
Throughput, soft mode       1,024 vectors per 6,400 cycles        1,024 vectors per 6,400 cycles, none    ``throughput_qam4096_4x4_soft``
                            sustained, 4x4 4096-QAM soft          erased, missing or without a leaf;
                                                                  every search ends at its deadline,
                                                                  3,899 of 4,096 in phase 2
Throughput, hard mode       same rate, hard output                1,024 vectors per 6,400 cycles, none    ``throughput_qam4096_4x4``
                                                                  erased or missing
Timing                      zero cycles of variation in D and     0 cycles in D and in C over every       ``random_*``, ``timing`` and the target
                            in the cadence                        beat (section 5)                        tests
Accuracy, hard decisions    at least 99.9 % equal to float        100.000 % (20,480 of 20,480) in soft    ``accuracy_qam16_4x4_soft``,
                            exhaustive ML, 20,000 vectors         mode, 99.946 % in hard mode             ``accuracy_qam16_4x4``
Accuracy, LLRs              within 1 LSB of float max-log on      100.000 % (192,365 of 192,365           ``accuracy_qam16_4x4_soft``
                            99 % of unclipped bits                unclipped LLRs)
Graceful limits             BER under the default budget within   ratio 1.041 at 22 dB, 1.073 at 24 dB    ``make -C dv/model graceful`` and
                            1.2x of the unlimited budget,         and 1.159 at 26 dB on the model over    ``graceful_replay_qam64_4x4``;
                            4x4 64-QAM                            768 symbols per point, whose stimulus   ``graceful_target_qam64_4x4``
                                                                  the block repeats in every beat and
                                                                  cycle; 1.064, 1.087 and 1.119 on two
                                                                  symbols per point, and on another
                                                                  stimulus 1.212 at 26 dB, missed
                                                                  (section 4)
==========================  ====================================  =====================================  ========================================

The four-stream figures above were measured again on the release-2.0 tree
(commit a2b8241) in a two-processor run of continuous integration, on the
simulator in the full configuration, and gave the same figures as release
1.0: 99.946 % and 100.000 % of the decisions, 192,365 of 192,365 LLRs,
four 4096-QAM symbols at 6,400 cycles with none erased or missing, and
1.064, 1.087 and 1.119 on the two-symbol graceful test, whose replay of the
model-only stimulus matched in every access, transfer and beat. The RTL
changes after that commit touch the erasure path, the assertions and
declarations only. The clock of the whole design is given in section
Clock.

Accuracy
========

The test ``accuracy_qam16_4x4_soft`` drives 20 symbols of 1,024 vectors
(20,480 vectors) written by the vector generator in the full configuration.
The conditions are listed in the following table.

==================  ==========================================================
Condition           Value
==================  ==========================================================
Shape               4 streams, 4 antennas, 16-QAM on every stream
Channel             i.i.d. CN(0,1) Rayleigh, one draw per subcarrier
SNR                 20 dB
Detection           MMSE off, unlimited budget, soft output
LLR format          scale 1.0 (``llr_scale`` 256), clip 32
Timing              D = 16,000, C = 64
Generator seed      82
==================  ==========================================================

The cadence of 64 cycles gives every search a window of about a thousand
passes, so that no search is stopped by its deadline, and the test counts
the deadline stops to show it. The hard decision of every beat is read back
from the signs of its LLRs through the label tables and compared with the
generator's floating-point exhaustive ML on the same quantized inputs. The
LLRs are compared with the floating-point max-log LLRs defined in the
output section of the specification (Accuracy reference). Every beat is
also compared with the reference model.

The result is listed in the following table.

=========================================  ====================================
Quantity                                   Value
=========================================  ====================================
Vectors driven and shown                   20,480
Searches stopped at the deadline           0
Hard decisions equal to float ML           20,480 (100.000 %), target 99.9 %
Unclipped LLRs within 1 LSB of float       192,365 of 192,365 (100.000 %),
                                           target 99 %
Clipped LLRs with the sign of float        135,315 of 135,315
Beats that differ from the model           0
=========================================  ====================================

The hard-mode test ``accuracy_qam16_4x4`` keeps the earlier conditions
(17 dB, D = 4,000, C = 16, generator seed 81). It gives 20,469 of 20,480
decisions equal to float ML (99.946 %). Of the 11 that differ, 8 come from
searches stopped at their deadline at C = 16.

Throughput
==========

The tests ``throughput_qam4096_4x4_soft`` and ``throughput_qam4096_4x4``
offer symbols of 1,024 vectors exactly 6,400 cycles apart, start to start,
in the full configuration, in soft and in hard mode. The conditions are
listed in the following table.

==================  ==========================================================
Condition           Value
==================  ==========================================================
Shape               4 streams, 4 antennas, 4096-QAM on every stream
Channel             i.i.d. Rayleigh with entries CN(0, 0.25), one draw per
                    subcarrier, so the received signal power per antenna is 1
SNR                 40 dB
Detection           MMSE off, unlimited budget (the search ends at its
                    deadline)
Timing              D = 600, C = 6, so 1,024 vectors take 6,144 cycles
Symbols             4, back to back, after one channel upload
==================  ==========================================================

A test fails when a symbol does not start exactly 6,400 cycles after the
previous one, when a symbol has fewer than 1,024 beats, when any beat is
erased or missing, or when the late-dispatch, no-leaf, late-result or
missing counter is not zero. The results are listed in the following table.

====================================  ===================  ===================
Quantity                              Soft mode            Hard mode
====================================  ===================  ===================
Symbol start to start                 6,400 cycles         6,400 cycles
Vectors shown                         4,096                4,096
Finished                              0                    4,053
Stopped at the deadline               4,096                43
Stopped by the budget                 0                    0
Stopped in phase 1 (model)            197                  43
Stopped in phase 2 (model)            3,899                none
Erased or missing                     0                    0
Late dispatch, no leaf, late result   0, 0 and 0           0, 0 and 0
Smallest margin (counter)             24 cycles            19 cycles
Beats that differ from the model      0                    0
====================================  ===================  ===================

The block sustains 1,024 vectors per 6,400 cycles in both modes. A soft
search of a 4096-QAM tree takes far more than the hundred passes that each
vector has at this rate, so every soft search is stopped at its deadline and
gives the best leaf and the metrics found by then, as the timing model
intends. The test prints the searches that finished and that were stopped
from the beat flags and the counters, and the phase of each stopped search
from the model, whose beats the block matched. Of the 4,096 soft searches,
3,899 were stopped in phase 2 and so return the ML decision, and 197 were
stopped in phase 1, before the hard-mode search had ended. A hard search
has phase 1 only.

Graceful limits
===============

The customer's target compares the bit error rate under the default budget
with that of the unlimited budget at the same SNR, 4x4 64-QAM. The
unlimited budget is the search that no deadline, cap or pool ends, whose
decision equals exhaustive ML under the same fixed-point metric. The model
gives it for every vector the block detects.

Search effort
-------------

The passes that a search needs when nothing stops it were counted with the
model alone, by the following command and by the same with ``--mmse 1``.

``make -C dv/model passes PASSES_ARGS="--vectors 4000 --seed 1 --mmse 0"``

Each vector has its own
Rayleigh channel with entries CN(0, 0.25) and noise drawn as the top-level
tests draw them, and goes through the model's QR decomposition, rotation,
prepare step and search. The clips in nats are set by the register pairs in
the following table.

===========  =============  ====
Clip         ``llr_scale``  CLIP
===========  =============  ====
7.9 nats     4096           127
15.9 nats    2048           127
31.8 nats    1024           127
100 nats     256            100
===========  =============  ====

The pass counts without MMSE are listed in the following table. Hard mode
is also the cost of phase 1 of a soft search, and in every vector phase 1
took exactly the passes of the hard-mode search of the same load. The soft
rows give the whole two-phase search. The last two columns give the mean
and the 99th percentile of the single-phase soft search of the previous
engine specification, measured by the same command on commit 4e7aa0b.

======  ===============  ========  ======  ======  =======  ========  =============  =============
SNR     Search           Mean      P90     P99     Max      Over 100  Single, mean   Single, P99
======  ===============  ========  ======  ======  =======  ========  =============  =============
22 dB   hard (phase 1)   50.8      55      342     27,326   4.5 %
22 dB   soft, 7.9 nats   226.9     450     1,512   28,136   56.1 %    219.3          1,589
22 dB   soft, 15.9 nats  632.8     1,335   3,848   29,322   91.3 %    640.2          4,273
22 dB   soft, 31.8 nats  2,197.6   4,438   11,547  34,584   99.9 %    2,241.2        12,189
22 dB   soft, 100 nats   12,551.5  25,748  57,844  146,701  100.0 %   12,717.6       59,560
24 dB   hard (phase 1)   60.1      43      316     89,429   3.7 %
24 dB   soft, 7.9 nats   138.3     230     872     89,830   26.1 %    130.4          825
24 dB   soft, 15.9 nats  287.6     580     1,699   90,325   61.3 %    287.7          1,800
24 dB   soft, 31.8 nats  900.8     1,867   5,034   92,044   96.1 %    921.2          5,188
24 dB   soft, 100 nats   6,803.6   13,203  32,443  219,193  100.0 %   6,915.1        33,513
26 dB   hard (phase 1)   20.2      30      140     6,595    2.0 %
26 dB   soft, 7.9 nats   57.9      114     461     6,795    11.6 %    49.2           413
26 dB   soft, 15.9 nats  112.7     239     863     6,905    27.6 %    106.1          858
26 dB   soft, 31.8 nats  338.3     789     2,404   10,035   71.8 %    337.1          2,421
26 dB   soft, 100 nats   3,055.5   6,399   15,753  45,152   100.0 %   3,084.5        15,995
======  ===============  ========  ======  ======  =======  ========  =============  =============

The pass counts with MMSE are listed in the following table, in the same
form.

======  ===============  ========  ======  ======  =======  ========  =============  =============
SNR     Search           Mean      P90     P99     Max      Over 100  Single, mean   Single, P99
======  ===============  ========  ======  ======  =======  ========  =============  =============
22 dB   hard (phase 1)   18.7      36      79      386      0.6 %
22 dB   soft, 7.9 nats   165.4     345     859     3,159    53.8 %    153.7          835
22 dB   soft, 15.9 nats  534.9     1,125   2,749   7,735    91.1 %    527.0          2,799
22 dB   soft, 31.8 nats  1,986.2   4,030   9,364   22,083   100.0 %   1,987.6        9,311
22 dB   soft, 100 nats   11,473.1  23,618  52,569  126,284  100.0 %   11,493.7       52,840
24 dB   hard (phase 1)   16.2      31      83      382      0.5 %
24 dB   soft, 7.9 nats   82.5      182     488     1,294    23.4 %    72.5           446
24 dB   soft, 15.9 nats  220.1     497     1,305   5,552    60.4 %    212.2          1,294
24 dB   soft, 31.8 nats  801.2     1,699   4,429   27,220   96.2 %    799.5          4,470
24 dB   soft, 100 nats   6,429.0   12,530  29,202  217,117  100.0 %   6,446.0        29,703
26 dB   hard (phase 1)   13.1      24      68      173      0.5 %
26 dB   soft, 7.9 nats   46.1      97      297     838      9.4 %     37.6           271
26 dB   soft, 15.9 nats  96.9      210     648     2,318    25.9 %    89.4           646
26 dB   soft, 31.8 nats  312.4     722     2,009   7,787    71.5 %    307.4          2,041
26 dB   soft, 100 nats   2,943.2   6,180   14,548  34,523   100.0 %   2,950.3        14,559
======  ===============  ========  ======  ======  =======  ========  =============  =============

The bit error rates of the same runs are listed in the following table.
They do not depend on the clip or on the search mode, because the first
leaf is the same in both modes and the complete search is exhaustive ML.

======  =====================  ==================  =====================  ==================
SNR     First leaf, no MMSE    ML, no MMSE         First leaf, MMSE       ML, MMSE
======  =====================  ==================  =====================  ==================
22 dB   0.08667                0.05440             0.07978                0.05793
24 dB   0.05795                0.02352             0.05258                0.02573
26 dB   0.03444                0.00795             0.03000                0.00818
======  =====================  ==================  =====================  ==================

At the product rate the 16 engines give 100 passes per vector (four
contexts each, one pass per context every four cycles, 6.25 cycles per
vector). For the hard-mode search, and so for phase 1, the gap is in the
tail. Nine searches in ten need at most 55 passes, but 2.0 % to 4.5 % need
more than 100 without MMSE, and single searches on near-singular channels
need up to 89,429. The means of 50.8 and 60.1 passes at 22 and 24 dB are
set by those few searches. MMSE shortens the tail to at most 386 passes and
0.5 % to 0.6 % over 100, at a higher ML bit error rate. For the whole soft
search the gap is in the mean. Every clip of 15.9 nats or more needs more
than 100 passes on average at every SNR, and so does 7.9 nats at 22 and
24 dB.
The two-phase search costs about as many passes as the single-phase one.

Target test
-----------

The test ``graceful_target_qam64_4x4`` runs two symbols of 1,024 vectors at
each of 22, 24 and 26 dB, 4x4 64-QAM, soft mode, without MMSE and at the
LLR operating point recommended in the output section of the specification
(LLR scale and clip), ``llr_scale`` 2048 and clip 127. The budget
registers keep their reset values (pooled, 102,400 passes per symbol, cap
65,535). Symbols start exactly 6,400 cycles apart at C = 6 and D = 2,000,
on one channel drawn per subcarrier. The block's bit error rate is that of
its LLR signs against the transmitted bits, and the reference is the
model's search that nothing stops, for the same prepared vector. The test
fails at a ratio above 1.2. It simulates 65,033 cycles and took about four
minutes on the simulator.

The figures with yield stops (Dispatch, Yield stops) were measured with
``bash dv/run_tests.sh SIMULATOR graceful_target_qam64_4x4``, which runs the
test on the simulator of ``make test``. Those without yields come from the
same test on the two-phase engine before yield stops were added (commit
4ac14f5), and a run of the block of that commit against the model with
yields gave the same block bit errors. The stimulus and the reference are
the same in every run. The results are listed in the following table.

======  =====================  ======================  =====  ======================  =====  =====
SNR     BER, unstopped search  BER, without yields     Ratio  BER, with yields        Ratio  Limit
======  =====================  ======================  =====  ======================  =====  =====
22 dB   0.05428 (2,668)        0.06278 (3,086)         1.157  0.05776 (2,839)         1.064  1.2
24 dB   0.02313 (1,137)        0.02799 (1,376)         1.210  0.02515 (1,236)         1.087  1.2
26 dB   0.00789 (388)          0.01031 (507)           1.307  0.00883 (434)           1.119  1.2
======  =====================  ======================  =====  ======================  =====  =====

With yield stops the block meets the target at all three points on this
stimulus, and every beat equals the model's. The coverage build of
``make coverage`` runs the same test under Verilator, whose random
generator draws other channels and noise from the same seed. On that
stimulus the ratios were 1.038 at 22 dB, 1.045 at 24 dB and 1.212 at 26 dB
(532 block errors against 439), so the 26 dB point missed the limit. Two
symbols per point give only about 400 reference errors at 26 dB, too few
to decide the target there, and the larger sample below was measured for
it. The test is marked ``known_failure``, and a run that misses only the
target is reported and counted apart.

Without yield stops the test missed at 24 and 26 dB, because
searches in phase 2 held their contexts up to the deadline and shortened
the windows of the later vectors, so that 341 searches were stopped in
phase 1. A yield gives such a context to the waiting vector, and only 52
searches are stopped in phase 1. The search ends of the 6,144 vectors are
listed in the following table, as counted by the model and by the block's
counters.

==============================  ===================  ===================
Quantity                        Without yields       With yields
==============================  ===================  ===================
Searches finished               2,589                1,988
Stopped at the deadline         3,389                111
Stopped by the budget           166                  4,045
Stopped in phase 1              341                  52
Stopped in phase 2              3,214                4,104
Yields issued                   none                 4,076
Early-stop beats                3,555                4,156
DEADLINE counter                3,935                158
BUDGET counter                  166                  4,045
POOL_EXHAUSTED counter          1                    0
==============================  ===================  ===================

Every budget stop with yields is a yield, because no pool was exhausted. Of
the 4,076 yields, 31 reached a search that ended before the pulse took
effect, naturally or at its deadline, so that search counts as finished or
as a deadline stop. The deadline
counter counts every pulse to a context that still holds its vector, so it
also counts searches that had already ended. The BUDGET counter counts
yields together with cap and pool stops.

The test also runs the model alone on the same stimulus at every clip of
the table, and at the recommended clip with MMSE against the model's own
unstopped search with MMSE. These figures come from the model with yield
stops, not from the block. The ratios are listed in the following table,
beside those of the model without yields.

==================  =====  =====  =====  ========  =======  =======  ======  ====================
Clip                22 dB  24 dB  26 dB  Finished  Phase-1  Phase-2  Yields  Ratios without yields
                                                   stops    stops
==================  =====  =====  =====  ========  =======  =======  ======  ====================
7.9 nats            1.060  1.090  1.119  3,674     51       2,419    2,426   1.104, 1.185, 1.149
15.9 nats           1.064  1.087  1.119  1,988     52       4,104    4,076   1.157, 1.210, 1.307
31.8 nats           1.072  1.094  1.119  599       64       5,481    5,288   1.189, 1.221, 1.415
100 nats            1.079  1.088  1.119  15        67       6,062    5,707   1.202, 1.221, 1.497
15.9 nats, MMSE     0.999  1.000  1.000  2,260     1        3,883    3,815   1.031, 1.022, 1.000
==================  =====  =====  =====  ========  =======  =======  ======  ====================

With yields the clip matters far less, because a long phase 2 gives its
context to the next vector instead of holding it to the deadline. Every
clip stays within 1.2 at all three points, and at 26 dB the four clips
without MMSE give the same bit errors. With MMSE the unstopped search has
bit error rates of 0.05994, 0.03139 and 0.01379 on this stimulus, 1.10,
1.36 and 1.75 times those of the unstopped search without MMSE, so the
model with MMSE has more bit errors than the block without.

The yield rules themselves are checked beat by beat in the small
configuration by ``pool_yield``, which runs soft 16-QAM at C = 16 with a
clip of 100 so that all eight contexts fill with phase-2 searches. Its run
with ``bash dv/run_tests.sh SIMULATOR pool_yield`` gave 168 yields over the
three pooled symbols, of which one exhausted its pool, none in the symbol
under the cap policy, and every beat and counter equal to the model's.

Larger sample on the model
--------------------------

The ratio was also measured with the model alone on a larger sample, by
the following command. It runs ``sit_model_graceful`` once for each of the
seeds 1 to 96, three processes at a time, and pools the runs. It took
9.5 to 17.5 minutes on a shared machine. The figures in the table below
come from the present runner, which makes its first register access in
cycle 1 after its reset. Its 96 seeds were run with the same options in
three parts on a heavily loaded machine and pooled by the same summary
script. The runner before that change, whose every cycle was one earlier,
gave the same ratios, intervals and reference errors, and 5 to 24 more or
fewer errors under the default budget per point. The comparison of data
periods and the sample of seeds 101 to 112 below were measured with that
earlier runner.

``make -C dv/model graceful``

The runner makes the calls of the target test to the model and takes the
model's output beats in place of the block's. The register values, the
operating point, the single upload of one Rayleigh channel per subcarrier,
the starts exactly 6,400 cycles apart and the reference are those of the
test, and the sink is always ready. Each seed draws its own channel and 8
symbols of 1,024 vectors at each of 22, 24 and 26 dB, so every point rests
on 768 symbols. The channels and the noise have the distributions of the
bench but come from another random generator, so no seed repeats the
stimulus of a simulator run.

The model is the one that every top-level test compares with the block
beat by beat, LLRs, flags and output cycles included, and in the run of
``graceful_target_qam64_4x4`` above every beat of the block equaled the
model's. Without the block, the runner decides when an input beat
transfers. A symbol start transfers when the model's admission rules hold,
and a data beat without sos when fewer than V vectors are held in ingress,
by the model's reading of the rule in the input section of the
specification. Channel beats are sent at one matrix per 30 cycles, slower
than the QRD takes them, which shifts only the first start. The runner
makes its first register access in cycle 1 after its reset, as the bench's
driver does. The test ``graceful_replay_qam64_4x4`` compares this input
timing and every output beat with the block (Replay on the block, below).

The input timing matters little. On seeds 1 to 3 with 4 symbols per point,
data beats offered only in every fifth cycle changed the errors under the
default budget by at most 7 per seed and point (2,911 against 2,913 over
the three seeds at 26 dB) and left the reference errors unchanged. The two runs were made
by the following command, once with and once without ``GRACEFUL_ARGS``.

``make -C dv/model graceful GRACEFUL_SEEDS="1 2 3" GRACEFUL_SYMBOLS=4 GRACEFUL_ARGS="--data-period 5"``

Each seed is one batch of the interval, because the symbols of a seed
share its channel. The interval is the 95 % t interval of the ratio of
the summed errors over the 96 batches. The figures are listed in the
following table, each point with 18,874,368 bits.

======  =======  =====================  =====================  =====  ==============  ==========  =====
SNR     Symbols  BER, unstopped search  BER, default budget    Ratio  95 % interval   Seeds over  Limit
                                                                                      the limit
======  =======  =====================  =====================  =====  ==============  ==========  =====
22 dB   768      0.05334 (1,006,843)    0.05554 (1,048,251)    1.041  1.039 to 1.043  0 of 96     1.2
24 dB   768      0.02365 (446,378)      0.02538 (479,041)      1.073  1.070 to 1.077  0 of 96     1.2
26 dB   768      0.00784 (147,903)      0.00908 (171,391)      1.159  1.150 to 1.168  20 of 96    1.2
======  =======  =====================  =====================  =====  ==============  ==========  =====

On the model the target holds at all three points, and at 26 dB the upper
end of the interval lies 0.032 below the limit. The ratio at 26 dB depends
on the channel, however. Twenty of the 96 seeds exceed 1.2 on their own
channel, and so do 91 of the 384 batches of two consecutive symbols, the
sample of the target test. A run of that test therefore misses the 26 dB
point about one time in four, as it did on the coverage build's stimulus,
while the BER ratio over many channels stays within the target. No run
was made on the block with more than two symbols per point.

The search ends are in the same proportions as in the block's run of the
test. Of the 2,359,296 vectors of the sample, 33.0 % finished, 1.7 % were
stopped at the deadline and 65.3 % by a yield, and 0.81 % were stopped in
phase 1, against 32.4 %, 1.8 %, 65.8 % and 0.85 % there. No pool was
exhausted and no symbol was dropped.

A second sample with longer runs per channel, seeds 101 to 112 with 32
symbols per point, was measured by the following command in 6.3 minutes.

``make -C dv/model graceful GRACEFUL_SEEDS="$(seq -s ' ' 101 112)" GRACEFUL_SYMBOLS=32``

It gave ratios of 1.038, 1.065 and 1.139 at 22, 24 and 26 dB on 384
symbols per point, with 95 % intervals of 1.035 to 1.041, 1.057 to 1.072
and 1.113 to 1.164 over its 12 seeds, so longer runs on one channel do not
move the ratio.

Replay on the block
-------------------

The test ``graceful_replay_qam64_4x4`` offers the runner's own stimulus to
the block in the full configuration. Before the simulation the runner is
called as ``sit_model_graceful --seed 1 --symbols 2 --trace FILE`` (the
seed is that of the test list), and it writes every register access with
its setup cycle, every input beat with the cycle in which it was first
offered and the cycle in which it transferred, and every output beat with
the cycle in which it was first shown. After a reset the test makes the
same accesses and offers the same beats in the same cycles. It fails on
any access, transfer or output beat that does not fall in the runner's
cycle, and on any output beat whose TUSER, TLAST or LLRs differ from the
runner's. No offset is allowed, because the engines' slot phase follows
the cycle count from reset. The scoreboard also compares every beat with
the model, as in every test. The run of ``bash dv/run_tests.sh SIMULATOR
graceful_replay_qam64_4x4`` gave the results in the following table.

=====================================  =====================================================
Quantity                               Value
=====================================  =====================================================
Register accesses                      75, every one set up in the runner's cycle
Input beats                            10,240 (4,096 channel, 6 symbol starts, 6,138 data),
                                       every one transferred in the runner's cycle
Beats held by the input rules          1 symbol start for 164 cycles, 6,084 data beats for
                                       18,246 cycles in all
Output beats                           6,144, every one shown in the runner's cycle with
                                       the runner's TUSER, TLAST and LLRs
Offset to the runner's cycles          0
Run time                               108 s on a shared machine
=====================================  =====================================================

Every input beat, the data beats held by the input rule included,
transferred in the runner's cycle, so the model's reading of the input
rule holds on this stimulus, and every output beat equaled the runner's.
The figures of the larger sample above are therefore those of the block
under the same stimulus rules. On this seed the runner's two-symbol
ratios were 1.049, 1.045 and 1.246 at 22, 24 and 26 dB, another
two-symbol sample above the limit at 26 dB. The test checks equality with
the runner and not the target.

Equal deadlines
---------------

The test ``graceful_qam64_4x4`` keeps the earlier comparison. It runs the
same shape back to back at C = 6 and D = 2,000 with ``llr_scale`` 256 and
clip 100, and compares the block with a second model that takes the same
calls with the budget policy set to unlimited. That model has the same
deadlines as the block and no pool, so it is not the unlimited budget of
the target, whose search nothing stops. The comparison shows what the pool
costs or gains under equal deadlines. The second model has no yields,
because its pool is inactive. The test prints its figures as those of the
model with the same deadlines and no pool. The results of ``bash
dv/run_tests.sh SIMULATOR graceful_qam64_4x4`` without and with yield stops
are listed in the following table.

======  ======================  ======================  =====  ======================  =====  ======================
SNR     BER, same deadlines,    BER, without yields     Ratio  BER, with yields        Ratio  BER, search without a
        no pool                                                                               stop
======  ======================  ======================  =====  ======================  =====  ======================
22 dB   0.05756 (2,829 errors)  0.06000 (2,949 errors)  1.042  0.05485 (2,696 errors)  0.953  0.05223 (2,567 errors)
24 dB   0.03090 (1,519 errors)  0.03090 (1,519 errors)  1.000  0.02708 (1,331 errors)  0.876  0.02441 (1,200 errors)
26 dB   0.01044 (513 errors)    0.01044 (513 errors)    1.000  0.00783 (385 errors)    0.750  0.00706 (347 errors)
======  ======================  ======================  =====  ======================  =====  ======================

With yields the deadline counter reads 445, the budget counter 5,725 and
the pool-exhausted counter 1, where the block without yields gave 5,900
and 249. Against the search without a stop the ratios are 1.05, 1.11 and
1.11 with yields, 1.15, 1.27 and 1.48 without them, and the single-phase
engine gave 1.7 to 5.1. Every beat of the run with yields equals the
model's.

Timing
======

``make test`` prints the deviation of every output beat from
:math:`T_0 + D + nC` and of every step between consecutive beats from C,
over the random tests with the sink always ready. Over 1,370 beats of six
random tests both deviations were 0 cycles. The target tests above showed
no deviation over their 37,888 further beats.

Eight streams
=============

The requirements give no figure for eight streams, so the eight-stream build
is measured by acceptance checks of its own, at the thresholds of the
four-stream targets where one exists. Each is a line of the top-level test
list and was run with ``bash dv/run_tests.sh SIMULATOR NAME`` on the
simulator, on the tree that carries this document. The results are listed
in the following table.

==========================  =========  =============================================  ==========================
Check                       Build      Measured                                       Test
==========================  =========  =============================================  ==========================
8x8 64-QAM soft, default    full       3 symbols of 1,024 vectors at 6,400 cycles,    ``eight_qam64_throughput``
budget, product rate                   none erased, missing or without a leaf, 0
                                       cycles of deviation in D and C; every one of
                                       the 3,072 searches was stopped early
8x8 QPSK, unlimited budget  reduced    hard decisions equal to NumPy's float          ``eight_qpsk_accuracy``
                                       exhaustive ML on 4,096 of 4,096 vectors
                                       (100 %, threshold 99.9 %), 17,235 of 17,235
                                       unclipped LLRs within 1 LSB of float max-log
                                       (100 %, threshold 99 %)
8x8 64-QAM, default budget  full       one symbol at 30 dB, BER 1.758e-2 against 0    ``eight_ber_qam64``
against the unstopped                  for the search that nothing stops, reported
search                                 without a limit
Pooled budget, 8 streams    full       a pool of 16,383 passes is refused with the    ``eight_pool_reserve``
                                       budget code, 16,384 accepted, and 2,048
                                       beats equal the model
==========================  =========  =============================================  ==========================

The BER of the eight-stream search under the default budget is far above
that of the unstopped search, because 16-level 64-QAM trees need far more
passes than a dispatch window of the product rate gives. The BER figure
rests on one symbol. The other eight-stream tests (identity channel, mixed
modulation, near-singular channel, ties, mode switches, shape mismatch,
commit and framing errors, reset in mid-traffic and the register map) check
every beat, its cycle and every APB response against the model and have no
figure of their own.

K-best mode
===========

The requirements give no figure for the K-best mode either, so it is
measured by acceptance checks of its own. Each is a line of the top-level
test list and was run with ``bash dv/run_tests.sh SIMULATOR NAME`` on the
simulator, with K = 16 unless stated. The results are listed in the
following table.

==========================  =========  =============================================  ============================
Check                       Build      Measured                                       Test
==========================  =========  =============================================  ============================
8x8 64-QAM at C = 6         full       3 symbols of 1,024 vectors (3,072 beats),      ``kbest_qam64_8x8``
                                       none erased or missing, 0 cycles of
                                       deviation in D and C
4x4 4096-QAM at C = 6       full       2,048 vectors, none erased or missing          ``kbest_qam4096_4x4``
K at least the leaf count   reduced    2x2 QPSK, one 16-QAM stream and three BPSK     ``kbest_equiv_depth_first``
                                       streams: 96 of 96 beats equal to those of the
                                       depth-first search with an unlimited budget
                                       on the same stimulus
8x8 64-QAM bit error rate   reduced    16 symbols of 64 vectors at 30 dB (49,152      ``kbest_ber_qam64_8x8``
                                       bits): 17 errors (3.46e-4) for K-best, 969
                                       (1.97e-2) for the depth-first search under
                                       the reset budget on the same stimulus, 0 for
                                       the search that nothing stops, reported
                                       without a limit
==========================  =========  =============================================  ============================

The bit error rate test runs on the reduced build, because a K-best result
depends neither on the lane count nor on the engines. Its depth-first figure
is therefore that of two engines at C = 16, not that of the default build at
the product rate. The other K-best tests (K of 1, 2, 7 and 16 on one
channel, mixed modulations, a near-singular channel, ties, changes of mode
and of K, a bank swap with vectors in the lanes, two modes in flight, the
commit codes, a late vector, shape mismatch, a reset in mid-traffic and the
random K-best draws) check every beat, its cycle and every APB response
against the model and have no figure of their own.

The lane bench (``dv/kbest/run.sh``, part of ``make test``) checks
``sit_kbest`` alone in both builds against an independent fixed-point
reference in Python: every result beat, its offer exactly 1,344 cycles
after the load, and the free flag of every lane in every cycle, for about
6,400 loads of 2 to 16 levels, K from 1 to 16, every modulation, ties, full
lists against exhaustive max-log, loads at the lane rate in every lane and
resets at every phase of the lane schedule.

Clock
=====

``make synth`` synthesizes against the ASAP7 slow corner at 1,876 ps, with
the delays at the ports of ``syn/sit.sdc``. The slack of record is the
synthesis estimate printed at the end of each log, which includes wires,
the clock tree and buffers at the ports. Each run also writes its worst
endpoints, the paths behind the estimate and the worst endpoints of each
unit to ``build/synth``. Runs 1 to 4 of the whole design took place on a
machine shared with other jobs (a load of about 30 on 8 cores), run 5 and
the units under a load of about 5, so the run times are upper figures.

Units alone
-----------

Each unit was synthesized alone by one call of ``make synth
SYNTH_THREADS=2``, which takes the ten units one after another, on the
tree that carries this document. The call took 3.7 minutes on a lightly
loaded machine. Each unit's inputs arrive at 30 % of the period, as the
constraints set for the ports of the top. The figures are listed in the
following table.

=============  ==========  ========  ===========  ==========  ========  ==========================================
Unit           Slack (ps)  Cells     Registers    Area (um²)  Run time  Latest path
=============  ==========  ========  ===========  ==========  ========  ==========================================
sit_qrd        +20         389,238   65,613       56,925.8    93 s      a half product of the QR row unit
sit_tse        +2          221,890   38,533       30,897.8    59 s      an adder chain of the expand stages
sit_sched      +26         107,331   16,925       26,742.9    30 s      a product of the prepare pipeline
sit_llr        +38         51,065    5,285        6,976.4     13 s      the metric difference of the LLR unit
sit_regs       +5          27,928    8,050        4,775.5     5 s       the divider of the derivation
sit_rot        +30         27,023    5,066        4,180.9     8 s       the partial sums after the products
sit_reorder    +5          22,036    6,288        7,386.3     4 s       the late check of an input beat
sit_ingress    +10         22,888    6,318        3,401.7     4 s       a span end, from its input
sit_chmem      +72         19,842    3,568        135,112.3   8 s       a bank's vector count, from its input
sit_mon        +224        2,479     512          354.3       1 s       the margin minimum, from its input
=============  ==========  ========  ===========  ==========  ========  ==========================================

The units changed for eight streams were synthesized again alone, one
call of ``make synth SYNTH_UNITS=UNIT`` each, on a machine loaded by other
jobs. The figures are listed in the following table, whose dispatch,
register and channel memory rows come from the later runs of commit
d2b0291 (below). The table above is that of the release-1.0 tree.

=============  ==========  ========  ===========  ===========  ==========================================
Unit           Slack (ps)  Cells     Registers    Area (um²)   Latest path
=============  ==========  ========  ===========  ===========  ==========================================
sit_qrd        +38         825,933   138,207      121,139.7    a half product to the sum stage of a row
sit_tse        +7          515,925   99,628       72,850.0     a stage-2 product to stage 3
sit_sched      +5          316,926   43,944       65,783.3     a product of the prepare pipeline, from
                                                               a coefficient to its scaled product
sit_llr        +19         54,106    5,472        7,429.8      the multiplier of an entry to its partial
                                                               products
sit_rot        +19         50,551    8,616        7,750.4      an adder stage after the products
sit_regs       +6          36,933    10,383       6,271.0      the divider of the derivation
sit_chmem      +7          39,655    5,680        313,704.8    the read bank register to the Q^H read
                                                               data outputs
sit_ingress    +17         31,279    8,882        4,706.8      not taken
=============  ==========  ========  ===========  ===========  ==========================================

The dispatch and LLR units were measured again after the erasure port
gained its waiting erasure (``make synth SYNTH_UNITS="sit_sched sit_llr"
SYNTH_THREADS=2``), the LLR row of the table from that run. Before that
change the dispatch unit gave +46 ps with 321,816 cells and the LLR unit
+10 ps with 54,124 cells. The dispatch unit's latest path did not move,
and synthesis reports that it trades the spare time of a loose clock for
area, so its slack moves with small changes of its RTL.

After those runs the channel memory's write sequencer was changed, both
RAM wrappers lost their read row select where they hold one macro row,
the dispatch unit named its erasure condition once, and the dispatch and
register units took their first-leaf reserve widths from the package. The
RAM wrappers are used by the channel memory, the dispatch unit and the
reorder unit, and by no other unit. The engine and the QR unit use
neither wrapper. The whole design holds all three users and was not
synthesized again. The four units were synthesized again on commit
d2b0291, one call of ``make synth SYNTH_UNITS=UNIT SYNTH_THREADS=2`` per
unit, one after another, under ``taskset -c 4,5`` while other jobs kept
the machine at a load average of 8 to 17 on 8 cores. The run time is the
one that the call prints, and the peak memory that of the whole call by
``/usr/bin/time -v``, within 3 MB of the peak in the synthesis report.
The figures are listed in the following table, with the earlier row of
each unit.

=============  ==========  ========  =========  ==========  ========  ===========  ===================================
Unit           Slack (ps)  Cells     Registers  Area (um²)  Run time  Peak memory  Earlier row
=============  ==========  ========  =========  ==========  ========  ===========  ===================================
sit_sched      +5          316,926   43,944     65,783.3    254 s     1,219 MB     +10 ps, 318,536 cells
sit_regs       +6          36,933    10,383     6,271.0     9 s       189 MB       +2 ps, 36,962 cells
sit_chmem      +7          39,655    5,680      313,704.8   12 s      272 MB       +3 ps, 34,348 cells
sit_reorder    +5          22,036    6,288      7,386.3     6 s       145 MB       +5 ps, 22,036 cells (release 1.0)
=============  ==========  ========  =========  ==========  ========  ===========  ===================================

Every unit meets the clock, so no path list of a miss is given. To
separate the effect of each change from other differences between trees,
the channel memory, dispatch and register units were also synthesized
with the same call in an exported copy of the tree before their changes.
The runs of the channel memory and the dispatch unit gave their earlier
rows exactly.

The write sequencer change adds 5,307 cells (15 %) and 404 um² of logic to
the channel memory, mostly small inverters, AND-OR and OR-AND gates and
150 large buffers. The registers are the same, and the two of the pair
count lose their reset. On commit f865925, before the change, the unit
gave +3 ps and 34,348 cells, with the latest path from a bank's vector
count input. Its latest path now runs from the read bank register
``qh_read_bank_q`` through an inverter to 256 loads and the bank
multiplexer to ``qh_rd_data_o`` (+7.3 ps). The same outputs led the fenced
run of the second layout attempt (Layout, Attempts).

The dispatch unit gave +10 ps and 318,536 cells on commit 56028ba, before
the reserve widths were derived, and on commit 660c223, before the erasure
condition was named. With the naming alone the unit holds 1,610 fewer
cells and 148.5 um² less area, and its slack falls from +10 to +5 ps. By
its text the change keeps the function of the three flags, and the latest
path lies in the prepare pipeline, which the change does not touch
(``u_prepare.s5_a`` to ``u_prepare.s6_an_prod``, +4.6 ps, and the next
three paths between the same stages at +13.2 to +22.7 ps). The register
unit gives the same figures on commit 56028ba as on d2b0291, so the
derived widths leave its netlist as it was, and its earlier row came from
an earlier tree.

The reorder unit gives the figures of release 1.0 exactly. In this
configuration every instance of the two wrappers holds more than one
macro row (the reorder buffer two rows of register files, the dispatch
queue eight, the channel memory's Q^H store sixteen rows of SRAM macros
and its R store four), so the wrapper change does not reach these
netlists. It removes the one-bit row select of each instance in the
reduced configuration, where every instance holds one row, and ``make
synth`` does not build that configuration.

The sixteen-level engine holds 2.33 times the cells of the 1.0 engine
synthesized alone, within the budget of 2.5 times. The QR unit holds 2.1
times its 1.0 cells, because eight row processors serve 8x8 matrices.

The engine was synthesized alone once more with ``make synth
SYNTH_UNITS=sit_tse SYNTH_THREADS=3`` under ``taskset -c 2-7``, beside run 6
of the whole design (below) and on its tree. It gave the cells, registers
and slack of the table, and the area of the engine row comes from this
run. The call took 469 s on a loaded machine and peaked at 1.7 GiB of
memory by ``/usr/bin/time -v``.

The engine estimate was +32 ps before its slot phase was copied (below),
and the tool's log notes that it trades the spare time of a loose clock
for area. The rotation unit holds 294 more registers than before, the head
of its output buffer.

The K-best lane, its leaf unit and the changed QR unit were synthesized
alone, each by ``make synth SYNTH_UNITS=UNIT SYNTH_THREADS=2`` on a
machine loaded by other jobs. The synthesis recipe has no configuration
choice, so the lane (``sit_kbest_lane``) stands for the single lane of the
reduced build. The slack is the estimate that the log prints at its end.
The figures are listed in the following table.

==============  ==========  ========  =========  ==========================================
Unit            Slack (ps)  Cells     Registers  Macros and latest path
==============  ==========  ========  =========  ==========================================
sit_kbest_lane  +35         806,623   187,205    22 fakeram7_256x256, 35 fakeregfile_128x64;
                                                 a stage's cycle-1 set, shared by every
                                                 stage, before repair
sit_kbest_leaf  +44         87,223    17,983     none; the leaf slot to the accept decision
sit_qrd         +8          853,967   145,125    none; a product of a row lane to its first
                                                 adder stage (area 125,557.7 um²)
==============  ==========  ========  =========  ==========================================

The lane took two attempts at its budget of 600,000 cells. The first gave
914,166 cells and 209,196 registers, with a path of −622 ps before repair
from the cycle copy through a fill's address subtract to a RAM address.
The second registered every RAM request a cycle ahead, formed the first
child from one product and four adds, and kept the first children of a
slot in a store with one index instead of a second frontier bank, which
gave the row above. Further changes reached 694,926 cells (a shifting
chain for the first children, the even level's residual and center formed
by the fill of the odd level above), but they left a set register of every
stage unknown after reset, which failed an assertion of the stage in every
top-level test on the simulator, so the lane was returned to the tree of
the row above. The frontier of four vectors with 40-bit PEDs, about 96,000
registers per lane, remains, so the lane misses the budget by 34 %. The
QR unit's result leaves output registers with its port timing unchanged,
and its diagonal cell holds no product wider than 16x16 bits per stage.
The release-2.0 QR unit gave +38 ps with 825,933 cells in the same call.

The three-lane K-best unit of the default build was synthesized alone with
``make synth SYNTH_UNITS=sit_kbest``, first on the landed RTL and then
after two retimings. The leaf unit takes the slot's radius, best path and
leaf flag into registers with the leaf, and each fill registers the row
fields of its products with the lattice points, so that no slot select
reaches the leaf compares or the fill multipliers. The K-best lane bench
(26 runs) and nine K-best top-level tests pass after the change. The runs
are listed in the following table. The slack is that of the estimate in
the log, and the worst path before repair is that of ``results.txt``.

=========================  ==========  =========  =========  ===========  ========  ======  ==========================================
Run                        Slack (ps)  Cells      Registers  Area (um²)   Peak      Time    Latest path of the estimate
=========================  ==========  =========  =========  ===========  ========  ======  ==========================================
landed RTL, flat           −160        2,476,587  561,660    572,649.5    6.5 GB    141 s   leaf slot to the accept decision
retimed, flat              −161        2,444,447  580,326    571,943.0    5.6 GB    239 s   a child unit's start to its difference
retimed, lanes kept        −144        2,422,510  580,281    570,285.3    2.6 GB    92 s    a fill's points to its products
=========================  ==========  =========  =========  ===========  ========  ======  ==========================================

Every run holds 66 ``fakeram7_256x256`` and 105 ``fakeregfile_128x64``
macros, 22 and 35 per lane, and the lanes are alike, so each holds a third
of the cells and area. The kept run used ``SYNTH_KEEP=sit_kbest_lane``. The
latest path of the module timing is −13 ps in the retimed flat run and
+32 ps inside the kept lane, but the
estimate's timing of the whole unit, with the longer wires of its die,
misses by 144 to 161 ps on the product and child-difference paths of the
fills. The same lane alone meets by 35 ps. Splitting each fill's two
products and their sum over two stages is the next step, so the unit
misses 1,876 ps after two attempts (Known issues). The 20 worst paths
before repair (``results.txt``) are all unbuffered nets of 39 to 63 pins,
the worst −1,334.8 ps from a stage's cycle-1 set register, which synthesis
shares among the stages, through one INVx1.

Whole design
------------

The eight-stream design is synthesized hierarchically (architecture,
section 11.5), because a flat run at the rate of release 1.0, 12 GB for 4.3
million cells, would need more memory than the machine's 23 GiB. The engine
is kept as one block with the ports of its text and built once for all
sixteen places, for the least time that any place leaves it. The rest of
the design is built flat around it. Each run was the following command
under ``taskset -c 2-7``, on a machine that other jobs kept at a load of 20
to 37 on 8 cores, so the run times are upper figures.

``make synth SYNTH_UNITS=sit_top SYNTH_KEEP=sit_tse SYNTH_THREADS=3``

The runs are listed in the following table. The synthesis time ends with
the netlist, and the whole call includes the reports. The peak memory of
synthesis is that of its own report (``results.txt``), and that of the
whole call was measured by ``/usr/bin/time -v``. The path reports of the
sixteen engines set the peak of the call.

===  ==========  =========  =========  ===========  =========  ============  ===============  ==========  ==================================
Run  Slack (ps)  Cells      Registers  Area (um²)   Synthesis  Whole call    Peak, synthesis  Peak, call  Tree
===  ==========  =========  =========  ===========  =========  ============  ===============  ==========  ==================================
6    −20         9,536,344  1,820,368  1,689,235.3  20 min     40 min [#m]_  5,182 MB         7.2 GiB     commit 916c80f
7    −21         9,551,400  1,820,368  1,690,556.4  33 min     55 min        4,574 MB         11.0 GiB    commit d4e7d4f with the first-leaf
                                                                                                          flags of the engine held inverted
===  ==========  =========  =========  ===========  =========  ============  ===============  ==========  ==================================

.. [#m] The out-of-memory killer of the machine stopped the call in the
   unit reports, after every other report had been written.

Both runs miss the clock, and the best figure is the −20 ps of run 6. In
both the miss lies on the same path, the first-leaf flags of the engine,
which run from a register straight to the engine's output port. Synthesis
gives each path that crosses the border of a kept block a share of the
period on either side, by estimate. For these flags the engine's share ends
130 ps (run 6) and 134 ps (run 7) after the clock edge. That is less than
the clock-to-output time of the library's only register with an
asynchronous reset, ``DFFASRHQNx1`` at single drive, with the port's load
behind it, which took 150 ps and 155 ps. By its RTL the scheduler's side
of these paths is an AND and an OR ahead of the registers of the budget
pools, and no path from a port or block border into a register of the top is among
the latest of the top's estimate, whose latest such path has 165 ps to
spare. Synthesis does not time paths across the borders of its blocks in a
design of over 4 million cells, however, so the slack of the whole path is
not known and the miss stands.

In run 6 the engine also missed on three paths inside it: a threshold
round of the soft search (``u_thresh.round_all_q`` to
``u_thresh.compare_threshold_q``, −11.4 ps) and two adder chains of the
expand stages (stage 3 to 4, −7.9 ps, and stage 2 to 3, −7.0 ps). The
engine met these paths alone (+7 ps) and in run 7 (+37.0 ps or more),
and no change between the runs touched them.

Run 7 held the first-leaf flags inverted, as the engine holds its busy
flags, so that the inverted output of the register could drive the port
without a gate. Synthesis put two inverters there to drive the port's load,
and the path came out 1.9 ps later than in run 6. The change gained nothing
and was not kept. Before the run it passed the engine testbench (``bash
dv/tse/run.sh``, 45,589 checks), ``make lint`` and twelve top-level tests
that reach the first-leaf flags (``soft_first_leaf``,
``pool_first_leaf_soft``, ``err_no_leaf``, ``err_no_leaf_bound``,
``err_budget``, ``pool_consecutive``, ``pool_with_cap``, ``pool_yield``,
``rev9_pool_skip``, ``identity_hard``, ``eight_identity_hard`` and
``eight_pool_reserve``). A faster register needs either no asynchronous
reset on these flags or flags formed in the scheduler from a combinational
output of the engine. Both change the engine beyond a small fix, and
neither was tried.

The five latest paths of the estimate of run 7 are listed in the following
table. The first stands for the four first-leaf flags, which have the same
slack.

===  ======  ========================================  ================================================  ==========
No.  Block   From                                      To                                                Slack (ps)
===  ======  ========================================  ================================================  ==========
1    engine  ``first_leaf_n_q[0]``                     output port ``first_leaf_o[0]``                   −21.5
2    top     ``u_sched.u_prepare.s5_scale_pair[201]``  ``u_sched.u_prepare.s6_an_prod[778]``             +8.2
3    top     ``u_sched.u_prepare.s5_scale_pair[201]``  ``u_sched.u_prepare.s6_an_prod[777]``             +20.2
4    top     ``u_sched.load_ctx_o[0]``                 engine port ``g_engine[15].u_tse/load_ctx_i[0]``  +24.1
5    engine  ``u_expand.s2_node_point_c[80]``          ``u_expand.s3[1941]``                             +37.0
===  ======  ========================================  ================================================  ==========

The twenty worst endpoints of the path report (``paths.txt``) are the same
in both runs. They are address pins of the RAM macros of bank 1 of the
channel memory, at −1,669.5 ps, and start at the register
``u_chmem.write_buffer[2]``. Its select of the write address reaches the
macros through an AND gate driving 46 pins (186 fF), an inverter driving 35
pins (140 fF) and one AO32 gate per address bit driving 24 macro pins. The
report times the netlist before repair, with these nets unbuffered, and
every one of the 500 endpoints of ``ends.txt`` starts at this register or
at ``u_chmem.write_busy``. The estimate counts the buffer trees that repair
adds and does not place these paths among its latest, so they were left as
they are.

Before repair, the worst endpoint of each unit in the unit reports of run 7
(``units.txt``) lies in the channel memory (−1,669.5 ps, the net above),
the QR row unit (−473.0 ps), the prepare products of the dispatch unit
(−323.7 ps), the node level of an engine's control from stage 4 (−294.7 ps,
alike in all sixteen places), the LLR unit (−263.5 ps), the products of the
rotation unit (−115.1 ps), the close distance of the reorder unit
(−73.6 ps), the register unit (−64.4 ps, from its address), the span
product of the input unit (−57.0 ps) and the monitor (−39.7 ps, from its
input). The unit reports of run 6 stopped at the engines.

Synthesis names every cell of the kept engines after their place, but of
the flat units only the registers and macros keep their unit's name. The
area by unit is therefore complete for the engines and covers the registers
and macros of the other units, whose logic is counted together. The figures
of run 7 (``areas.txt`` and ``cells.txt`` of the report folder) are listed in
the following table.

==================================  =========  =========  ======  ============
Part                                Cells      Registers  Macros  Area (um²)
==================================  =========  =========  ======  ============
Engines, 16 places of one build     8,167,136  1,594,048  0       1,155,469.7
sit_chmem, registers and macros     5,792      5,680      112     310,051.9
sit_qrd, registers                  137,572    137,572    0       40,148.0
sit_sched, registers and macros     43,984     43,912     72      32,715.0
sit_reorder, registers and macros   6,302      6,288      14      5,902.8
sit_regs, registers                 9,597      9,597      0       3,638.0
sit_ingress, registers              8,858      8,858      0       2,625.9
sit_rot, registers                  8,606      8,606      0       2,515.8
sit_llr, registers                  5,293      5,293      0       1,572.5
sit_mon, registers                  512        512        0       194.1
Logic and reset synchronizer        1,157,748  2          0       135,722.6
Whole design                        9,551,400  1,820,368  198     1,690,556.4
==================================  =========  =========  ======  ============

One engine place holds 510,446 cells and 72,216.9 um², 1.1 % fewer cells
than the engine built alone, with the same 99,628 registers. The engines
hold 85.5 % of the cells and 68.3 % of the area, and the RAM macros of the
channel memory most of the rest.

Release 1.0 synthesized the whole design flat with ``make synth
SYNTH_UNITS=sit_top SYNTH_THREADS=4``, which took about 12 GB of memory.
Its runs are listed in the following table, the first on the tree of the
release before it. These are figures of the earlier release.

===  ==========  ==========  =========  ==========  ============  ========================================
Run  Slack (ps)  Cells       Registers  Area (um²)  Run time      Change against the run before
===  ==========  ==========  =========  ==========  ============  ========================================
1    −141        4,191,758   725,535    734,179.8   18 min        none (previous release)
2    −241        4,199,772   728,952    733,351.6   16 min [#n]_  K copied per product in the prepare
                                                                  pipeline, coefficients copied per
                                                                  product in the QR row and kept
3    −114        4,246,617   728,763    738,745.8   25 min [#n]_  coefficient copies of run 2 taken
                                                                  back, QR row products in two halves,
                                                                  close distance register in the reorder
4    +30         4,274,018   731,002    740,157.3   31 min        slot phase of the engine held in 11
                                                                  kept register copies, one per group of
                                                                  context arrays
5    +34         4,279,377   731,295    740,812.7   16 min        head of the rotation unit's output
                                                                  buffer held in a register
===  ==========  ==========  =========  ==========  ============  ========================================

.. [#n] To the netlist. The unit reports of runs 2 and 3 were stopped.

In run 3 every path outside the engines met the estimate, the latest by
0.7 ps (a half product of the QR row unit). The miss of 114 ps came from
the timing of the whole design, whose latest path ran inside an engine,
from the slot phase register to the second expand stage
(``g_engine[10].u_tse.phase_q[1]`` to ``u_expand.s2[781]``). That one
2-bit register selected every context array of the node select. Run 4
holds the phase in eleven equal registers, each marked to be kept, for the
control flags, the node fields, the expand stage and each store level, and
the whole design meets the clock by 30 ps. Its five latest paths are listed
in the following table.

===  =================================================  ==========================================  ==========
No.  From                                               To                                          Slack (ps)
===  =================================================  ==========================================  ==========
1    ``g_engine[3].u_tse.u_expand.s2[1105]``            ``g_engine[3].u_tse.u_expand.s3[1604]``     +30.4
2    ``u_qrd.g_row[2].u_row.d11_sr[3][2]``              ``u_qrd.g_row[2].u_row.l1_low[3][10][27]``  +39.3
3    ``g_engine[3].u_tse.g_store[7].store_phase_q[0]``  ``g_engine[3].u_tse.u_expand.s2[1645]``     +41.0
4    ``u_qrd.g_row[2].u_row.d11_sr[3][0]``              ``u_qrd.g_row[2].u_row.l1_low[0][10][29]``  +42.6
5    ``paddr[5]``                                       ``u_regs.shadow[1434]``                     +151.1
===  =================================================  ==========================================  ==========

Run 4 peaked at 12.2 GB of memory. The net from the cycle counter to the
phase copies (177 register inputs in all) is left unbuffered by synthesis
and is buffered in layout, which was not run on the whole design.

Timing across the engine borders
--------------------------------

The whole design was synthesized again on commit 002490c, the tree before
the K-best mode and the QR changes, with the same command under four
threads on a machine with little other load: −18 ps in the estimate,
9,550,813 cells, 1,820,385 registers and 1,690,306.9 um², 101 s of
synthesis and 582 s for the whole call, at a peak of 5,140 MB in synthesis
and 11.5 GiB for the call. The latest path is again the first-leaf flags.

``make sta-whole`` then times that netlist across its borders with the
static timer of the layout flow. A flat link of all sixteen engines reached
18 GB within 92 s, so the engine is timed alone first, and its timing model
stands in every engine place of the top. The WC libraries of synthesis and
the project's constraints are used with ideal clocks, and every sink adds
0.177 fF of wire (the figure of synthesis's estimate) with the platform's
wire resistance, but no placement. Reset paths are disabled, because the
reset net is not buffered before layout and would mask every other path.
The engine step took 11 minutes at 3.6 GB and the top step 9 minutes at
10.1 GB. The results are listed in the following table.

=======================================  ==============================================
Quantity                                 Value
=======================================  ==============================================
worst path inside the engine             +56.0 ps, stage 3 to stage 4 of the expand
                                         pipeline
first-leaf flags to the dispatch unit    +1,575.5 ps
worst path leaving an engine             +413.1 ps, a result beat to the LLR unit
worst paths entering an engine           −292.6 ps (16 places), the load's level count
                                         bit 3, one INVx1 driving 16 engines; then
                                         −139.8 ps (bit 2), −65.8 ps and −13.2 ps (slot
                                         bits 4 and 6), −49.1 ps (bit 4); the next
                                         crossing path +110.9 ps
worst path of the design                 −1,937.2 ps, the queue write pointer of the
                                         dispatch unit to the head register of the
                                         rotation unit's output FIFO, through one INVx1
                                         with 78 pins (376.6 fF against its 46.08 fF
                                         limit)
pins over the slew and capacitance       52,983 and 1,411
limits
=======================================  ==============================================

The −18 ps of the estimate therefore comes from its split of the period at
the border, not from the first-leaf path. Every failing path runs through
a net that synthesis leaves to layout to buffer. Replacing only the INVx1
of the level count bit 3 by an INVx13 gave that path +970.9 ps. If layout
cannot close these nets, each engine can take its own registered copy of
the load's level count and slot, 336 registers in all. The whole design is
not laid out, so its clock after layout is not measured.

The 20 worst paths of the earlier report were channel memory address nets
before repair (an AND2x2 with 46 pins, an INVx1 with 35 and an AO32x1 with
24 macro pins, each far past its load limit). The same path gives −1,729.3
ps in the new report and −1,427.0 ps in the timer. These three nets take
about 90 % of its arrival. The channel memory laid out alone (section
Layout) is the same RTL and meets WC setup by +136.9 ps after repair added
about 74,900 cells, so these figures are an artifact of timing before
repair, within the limit that the unit was laid out alone at 51.1 %
utilization and not in a whole-die floorplan.

Whole design with the K-best unit
---------------------------------

The whole design was synthesized on commit 789a4e0 (the RTL of 707b793,
before the load copies below) with both kept blocks, ``make synth
BUILD=build/w SYNTH_UNITS=sit_top "SYNTH_KEEP=sit_tse sit_kbest"
SYNTH_THREADS=4``. The engine is built once for its sixteen places and the
K-best unit once with its three lanes, each with the ports of the text.
The call took 1,239 s (20 min 40 s wall, 1,007 s of processor time in
synthesis) and peaked at 14,325,976 kB resident (13.7 GiB, measured with
``/usr/bin/time -v`` around the make call), of which synthesis itself
reports 9,240 MB. The estimate of synthesis misses the clock by 27 ps, on
the path from the cycle counter of the input unit to the ``cycle_i`` port of
the K-best unit, which is the estimate's split of the period at a kept
border (see the timing below, where the same port has +868.4 ps).

The totals of the run (``results.txt`` and ``cells.txt`` of the report
folder) are listed in the following table.

==============================  ==============
Quantity                        Value
==============================  ==============
Cells, macros included          12,070,010
Flip-flops                      2,389,339
RAM and register file macros    369
Area                            2,268,659.7 um²
Slack of the estimate           −27 ps
Worst slack before repair       −1,556.8 ps
==============================  ==============

Synthesis names every cell of the kept blocks after their place, but of the
flat units only the registers and macros keep their unit's name, so the
area by unit is complete for the engines and the K-best unit and covers the
registers and macros of the other units. The figures (``areas.txt`` with
the macros counted from the netlist) are listed in the following table.

==================================  ==========  ==========  ======  ============
Part                                Cells       Flip-flops  Macros  Area (um²)
==================================  ==========  ==========  ======  ============
Engines, 16 places of one build     8,192,288   1,594,048   0       1,157,844.0
sit_kbest, 3 lanes of one build     2,458,914   561,423     171     570,250.5
sit_chmem, registers and macros     5,792       5,680       112     310,051.8
sit_qrd, registers                  144,672     144,672     0       42,226.0
sit_sched, registers and macros     44,279      44,207      72      32,803.3
sit_reorder, registers and macros   6,302       6,288       14      5,902.8
sit_regs, registers                 9,617       9,617       0       3,645.6
sit_ingress, registers              8,877       8,877       0       2,633.1
sit_rot, registers                  8,606       8,606       0       2,516.6
sit_llr, registers                  5,407       5,407       0       1,615.9
sit_mon, registers                  512         512         0       194.1
Logic and reset synchronizer        1,184,744   2           0       138,976.1
Whole design                        12,070,010  2,389,339   369     2,268,659.7
==================================  ==========  ==========  ======  ============

The K-best unit holds 66 single-port RAMs (fakeram7_256x256, 181,624.3 um²)
and 105 register files (fakeregfile_128x64, 28,894.7 um²), 22 and 35 per
lane. One lane holds about 819,638 cells and 187,141 flip-flops, 1.6 % more
cells than the lane synthesized alone (806,623), and the unit holds 20.4 %
of the cells and 25.1 % of the area of the design. One engine place holds
512,018 cells and 72,365.2 um² with 99,628 flip-flops.

Before repair, the worst endpoint of each unit in the unit reports
(``units.txt``) lies in the K-best unit (−1,556.8 ps), the channel memory
(−904.3 ps), the QR row unit (−357.7 ps), the prepare products of the
dispatch unit (−284.4 ps), the stage 4 register of an engine's expand
pipeline (−209.0 ps), the rotation unit's products (−167.8 ps), the LLR unit
(−149.7 ps), the register unit (−126.9 ps), the reorder unit (−68.2 ps) and
the input unit (−13.7 ps). The monitor has +209.0 ps. The K-best figure is
one register of the fill stage (``record_rank_o[2]`` of stage 15 in lane 1),
which synthesis joined with its equal registers in lanes 1 and 2 and in
stage 13, driving 38 register file write addresses through one INVx1
(206.8 fF). It is a net that synthesis leaves to layout to buffer.

The K-best unit alone
---------------------

``make synth SYNTH_UNITS=sit_kbest`` with three lanes was not run. The
whole-design synthesis and the top timing step took the memory until the
other layouts were released, and no step above 5 GB was planned after them.
The kept K-best block of the whole-design run above is the same build with
the same ports, and its figures stand for it: 2,458,914 cells, 561,423
flip-flops, 171 macros and 570,250.5 um². Its latest path before repair is
the joined fill register above (−1,556.8 ps). Its paths inside the unit
were not timed by the static timer, because the timing model of the unit
outgrew the 14 GB limit twice (below). The lane alone met 1,876 ps by 35 ps
in the estimate of synthesis in an earlier run (``make synth
SYNTH_UNITS=sit_kbest_lane``). Whether the three-lane unit meets 1,876 ps
alone is therefore not measured.

Timing across the engine and K-best borders
-------------------------------------------

``make sta-whole BUILD=build/w`` (script and recipe of commit 41a169a,
the driver sizing of ca9f873 left off) times the netlist above with the static timer of
the layout flow, with the WC libraries of synthesis, the project's
constraints, ideal clocks and 0.177 fF of wire per sink with the platform's
wire resistance, but no placement. Reset paths are disabled, as before. The
engine is timed alone first, and its timing model stands in its sixteen
places. The timing model of the K-best unit grew past 14 GB twice (stopped
at 14.5 GB and at 14.3 GB), so the top step links the unit's border logic
instead, written by ``syn/interface_netlist.py``: the cells from its input
ports to the first registers, from the last registers to its output ports,
and every other load of the nets that these cells drive (135,844 of its
2,458,914 cells). Each step reads only the modules that it links. The engine step of this
run used the script just before that commit, which selected the paths
between registers by a list of all registers and wrote the model last. The
engine step of the second run below used the committed script.

The runs are listed in the following table.

=====================================  ===========  ============
Step                                   Wall time    Peak memory
=====================================  ===========  ============
Engine alone and its model             14 min 27 s  3.4 GiB
K-best model, first try                stopped      14.5 GB
K-best model, second try               stopped      14.3 GB
K-best border logic (Python)           96 s         5.2 GiB
Top, engine model and K-best border    17 min 10 s  10.7 GiB
=====================================  ===========  ============

The results of the top step are listed in the following table.

=======================================  ==============================================
Quantity                                 Value
=======================================  ==============================================
worst path inside the engine             +19.4 ps, stage 3 to stage 4 of the expand
                                         pipeline
first-leaf flags to the dispatch unit    +1,568.8 ps
worst path leaving an engine             +433.6 ps, a result valid to the LLR unit
worst paths entering an engine           −78.2 ps (16 places), the load's level count
                                         bit 1 on one INVx1 with 19 pins (197.5 fF),
                                         then −59.9 ps (slot bit 2), −27.2 ps (level
                                         count bit 3) and −23.4 ps (bit 2), the next
                                         +63.0 ps
worst path entering the K-best unit      +96.5 ps, the same level count bit to the load
                                         register of each lane
worst path leaving the K-best unit       +375.7 ps, a result beat to the LLR unit
worst path of the design                 −1,859.0 ps, the queue write pointer bit 0 of
                                         the dispatch unit to the head register of the
                                         rotation unit's output FIFO, through one INVx1
                                         with 75 pins (374.8 fF)
total negative slack                     −2,140,641.0 ps
pins over the slew and capacitance       77,431 and 1,423
limits
=======================================  ==============================================

The 20 latest paths that cross a border, one row for each pair of start and
end that the places share (``border_shared.txt``), are listed in the
following table. Every engine row holds in all sixteen places, and every
K-best row in all three lanes.

===  ========================================  ==========================================  ==========
No.  From                                      To                                          Slack (ps)
===  ========================================  ==========================================  ==========
1    ``u_sched.load_q[4126]``                  ``g_engine[*].u_tse/load_i[4126]``          −78.2
2    ``u_sched.load_q[64]``                    ``g_engine[*].u_tse/load_i[64]``            −59.9
3    ``u_sched.load_q[4128]``                  ``g_engine[*].u_tse/load_i[4128]``          −27.2
4    ``u_sched.load_q[4127]``                  ``g_engine[*].u_tse/load_i[4127]``          −23.4
5    ``u_sched.load_q[66]``                    ``g_engine[*].u_tse/load_i[66]``            +63.0
6    ``u_sched.load_q[62]``                    ``g_engine[*].u_tse/load_i[62]``            +68.5
7    ``u_sched.load_q[63]``                    ``g_engine[*].u_tse/load_i[63]``            +90.4
8    ``u_sched.load_q[4126]``                  ``u_kbest/g_lane[0].u_lane.load_q[4126]``   +96.5
9    ``u_sched.load_q[4126]``                  ``u_kbest/g_lane[1].u_lane.load_q[4126]``   +96.5
10   ``u_sched.load_q[4126]``                  ``u_kbest/g_lane[2].u_lane.load_q[4126]``   +96.5
11   ``u_sched.load_q[4128]``                  ``u_kbest/g_lane[0].u_lane.load_q[4128]``   +102.9
12   ``u_sched.load_q[4128]``                  ``u_kbest/g_lane[1].u_lane.load_q[4128]``   +102.9
13   ``u_sched.load_q[4128]``                  ``u_kbest/g_lane[2].u_lane.load_q[4128]``   +102.9
14   ``u_sched.load_q[4127]``                  ``u_kbest/g_lane[0].u_lane.load_q[4127]``   +112.2
15   ``u_sched.load_q[4127]``                  ``u_kbest/g_lane[1].u_lane.load_q[4127]``   +112.2
16   ``u_sched.load_q[4127]``                  ``u_kbest/g_lane[2].u_lane.load_q[4127]``   +112.2
17   ``u_sched.load_q[68]``                    ``g_engine[*].u_tse/load_i[68]``            +174.2
18   ``u_sched.load_q[65]``                    ``g_engine[*].u_tse/load_i[65]``            +184.6
19   ``u_sched.load_q[67]``                    ``g_engine[*].u_tse/load_i[67]``            +296.0
20   ``u_sched.load_q[72]``                    ``g_engine[*].u_tse/load_i[72]``            +348.5
===  ========================================  ==========================================  ==========

Bits 4125 to 4129 of the load are the level count and bits 62 to 77 the
slot of its tag. The table with every place (``border.txt``) holds the
first row in all sixteen engines and then the second row in four of them.

The 20 latest paths of the whole design (``whole.txt``, the paths inside
the engine model merged in) all start at the same register and are listed
in the following table. Each passes 10 cells, and 2,412.8 ps of the
3,675.2 ps arrival is the one overloaded inverter.

===  ===================================  ===========================================================  ==========
No.  From                                 To                                                           Slack (ps)
===  ===================================  ===========================================================  ==========
1    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[193]``               −1,859.0
2    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[196]``               −1,859.0
3    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[199]``               −1,859.0
4    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[203]``               −1,859.0
5    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[204]``               −1,859.0
6    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[209]``               −1,859.0
7    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[211]``               −1,859.0
8    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[212]``               −1,859.0
9    ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[214]``               −1,859.0
10   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[215]``               −1,859.0
11   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[216]``               −1,859.0
12   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[221]``               −1,859.0
13   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[225]``               −1,859.0
14   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[307]``               −1,859.0
15   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[308]``               −1,859.0
16   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[309]``               −1,859.0
17   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[315]``               −1,859.0
18   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[321]``               −1,859.0
19   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[322]``               −1,859.0
20   ``u_sched.queue_write_ptr[0]``       ``u_rot.u_out_fifo.g_head_register.head[324]``               −1,859.0
===  ===================================  ===========================================================  ==========

Synthesis joined bit 0 of the rotation unit's FIFO read pointer with the
equal bit of the dispatch unit's queue write pointer, because both count
the same handshake from reset. Of the 75 pins on that inverter, 72 are the
write address inputs of the dispatch unit's queue register files
(fakeregfile_128x64) and 3 are gates of the FIFO's next-head select. The
path therefore runs through a net that synthesis leaves to layout to
buffer (the 72 macro pins alone take 374.8 fF against the inverter's
46.08 fF limit), and the dispatch unit laid out alone meets WC setup with
the same net.

Load copies for the engines
---------------------------

Each engine decodes the load's level count and slot in its load cycle (the
start point of its root and the slot order of its contexts), so these bits
reach registers inside the engine through logic. A single load register
bit drove the port of all sixteen engines and the three lanes of the
K-best unit. Since commit 244e518 the dispatch unit holds one registered
copy of the level count and slot for each engine (336 flip-flops, marked
to be kept so that synthesis does not join them), loaded in the same cycle
and under the same enable as the shared load register. The top feeds
engine *e* with the shared load whose level count and slot are replaced by
copy *e*. The cycle behaviour at every port is unchanged, and the K-best
unit keeps the shared register. The dispatch unit has two new output
ports, which are listed in the following table.

=================  =========  ======================  ==============================================
Port               Direction  Width                   Description
=================  =========  ======================  ==============================================
``load_levels_o``  output     NUM_ENGINES x LEVEL_W   level count of the load, one copy per engine
``load_slot_o``    output     NUM_ENGINES x SLOT_W    slot of the load's tag, one copy per engine
=================  =========  ======================  ==============================================

After the change, ``make lint`` and ``make elab`` passed, and so did six
top-level tests on the simulator (``identity_hard``,
``eight_identity_hard``, ``random_backpressure``, ``backpressure``,
``random_full`` and ``kbest_qam64_8x8``) and the twelve formal proofs of
the dispatch unit (``sched_rate``, ``sched_rate_cov``, ``sched_rate_bmc``,
``sched_pool_cov``, ``sched_pool``, ``sched_deadline``, ``sched_spacing``,
``sched_progress``, ``sched_dl_cover``, ``sched_order``, ``sched_cover`` and
``spacing_cover``, 461 s on two processors). The full list of ``make test``
was not run.

The path from the dispatch unit's queue write pointer to the rotation
unit's FIFO head was not changed in the RTL. Its delay is the one
inverter that drives the 72 write address pins of the queue register
files, which is the dispatch unit's own net and remains when the rotation
unit's pointer is kept apart, so a change of the FIFO alone would not
remove it. The net is left by synthesis to layout to buffer.

Second synthesis after the load copies
--------------------------------------

The whole design was synthesized again on commit 9de6bcc (the RTL of
244e518, with the load copies) with the same command and
``BUILD=build/w/a2``, started when 18 GB of memory were free. The
netlist and the summary were written, and the report step then stopped on
a full disk, so this run has no area by unit and no unit reports. Its
figures (``results.txt`` and the log) are listed in the following table
beside those of the first run.

==============================  ===============  ===============
Quantity                        First run        Second run
==============================  ===============  ===============
Commit                          789a4e0          9de6bcc
Cells, macros included          12,070,010       12,052,162
Flip-flops                      2,389,339        2,389,671
Area (um²)                      2,268,659.7      2,267,774.2
Slack of the estimate           −27 ps           −17 ps
Worst slack before repair       −1,556.8 ps      −1,556.8 ps
Run time of the call            1,239 s          550 s [#r]_
Peak memory of synthesis        9,240 MB         9,783 MB
==============================  ===============  ===============

.. [#r] To the netlist and summary. The unit reports, which took most of
   the first run's time, were not written.

The 336 copy registers are present under their own names
(``u_sched.levels_copy_q`` and ``u_sched.slot_copy_q``). The estimate of the
second run places its latest path on the first-leaf flag at the output of
an engine (−17 ps), again a split of the period at a kept border, which the
first run timed across the border at +1,568.8 ps. The engine alone, timed by
``make sta-whole BUILD=build/w/a2`` in its block step, has +36.3 ps inside
(+19.4 ps in the first run, a different netlist of the same RTL).

The top step of that timing was not run, because less than 4 GB of memory
were free at the time after the other layouts had started. The effect of
the copies was therefore timed on the second netlist in a reduced netlist:
every copy register, every cell on the way from it to an engine, every
other load of those nets and the sixteen engine models, with the same
libraries, constraints and wire estimate (``build/w/mini``, 1,024 cells).
The same reduction of the first netlist gives −68.8 ps for the level count
bit 1, against −78.2 ps in the full top step, because the K-best unit is an
empty box there. The results are listed in the following table.

========================================  ==============  ==============
Path into every engine place              First netlist   Second netlist
========================================  ==============  ==============
Level count bit 1 (``load_i[4126]``)      −78.2 ps        +1,040.3 ps
Slot bit 2 (``load_i[64]``)               −59.9 ps        +735.0 ps
Level count bit 3 (``load_i[4128]``)      −27.2 ps        +1,155.4 ps
Level count bit 2 (``load_i[4127]``)      −23.4 ps        +1,083.8 ps
Worst of the 21 bits in 16 places         −78.2 ps        +652.8 ps
========================================  ==============  ==============

The first column is the full top step of the first run. The second is the
reduced netlist, in which each copy drives its engine through one inverter
(INVx4 in the worst case, 2 pins, 8.5 fF), and the latest of the 336 paths
is the slot bit 0, whose required time inside the engine is the shortest.
The paths into the K-best unit keep the shared register and were not timed
again.

Synthesis after the commit hold and the erasure queue
-----------------------------------------------------

The whole design was synthesized again on commit 5bae58b, whose RTL holds
the commit hold of the register and input units and the erasure queue of
the dispatch unit, with ``make synth BUILD=build/lay SYNTH_UNITS=sit_top
"SYNTH_KEEP=sit_tse sit_kbest" SYNTH_THREADS=4``. The call took 1,441 s
(1,259.6 s of processor time in synthesis) and peaked at 13.7 GiB resident
(``/usr/bin/time -v``), beside a run of continuous integration. Its totals
are listed in the following table, with those of commit 9de6bcc.

==============================  ================  ================
Quantity                        5bae58b           9de6bcc
==============================  ================  ================
Cells, macros included          12,074,564        12,052,162
Flip-flops                      2,414,651         2,389,671
RAM and register file macros    369               369
Area                            2,274,097.5 um²   2,267,774.2 um²
Slack of the estimate           −18 ps            −17 ps
Worst slack before repair       −1,556.8 ps       −1,556.8 ps
==============================  ================  ================

The estimate misses at the same kind of place as before, the engine's
``first_leaf_o`` register to its port (−18.4 ps), which is the estimate's
split of the period at a kept border. The worst slack before repair is
again the joined K-best fill register. The dispatch unit's registers and
macros grew from 44,279 to 50,941 cells with the 128-entry erasure queue.

That netlist was then timed across the borders of its kept blocks with
``make sta-whole BUILD=build/lay`` (43 minutes 54 seconds, peak 10.9 GiB).
The results are listed in the following table.

=========================================  ==============  ================
Path group                                 5bae58b         Before
=========================================  ==============  ================
Inside the engine, expand stage 3 to 4     +1.6 ps         +19.4, +36.3 ps
First-leaf flags to the dispatch unit      +1,567.2 ps     +1,568.8 ps
Leaving an engine, result to the LLR unit  +466.2 ps
Entering an engine, ``load_ctx_i``         +586.3 ps
Entering an engine, ``load_i`` copies      +639.8 ps       +652.8 ps
Entering the K-best unit                   +822.2 ps       +96.5 ps
Leaving the K-best unit                    +503.3 ps       +375.7 ps
Worst of the design                        −1,983.7 ps     −1,859.0 ps
Pins over the slew limit                   79,180          77,431
Pins over the capacitance limit            1,402           1,423
=========================================  ==============  ================

Every path across a border meets the clock, the worst by 466.2 ps. The
twenty latest paths of the design all start at the dispatch unit's queue
write pointer, whose bit 0 drives the 72 write addresses of the queue
register files and 7 select gates of the rotation unit's FIFO through one
INVx1 (79 loads, 377.4 fF), a net that synthesis leaves to layout to
buffer, as in the earlier runs. The engine's inside path lost 17.8 ps on
unchanged engine RTL, which is the spread of the timing between netlists.

Status at 1,876 ps
------------------

Neither the whole design nor the K-best unit is shown to meet 1,876 ps.

* Whole design: the estimate of synthesis misses by 18 ps (commit 5bae58b,
  17 ps on 9de6bcc) at a kept border, and timed across the borders before
  repair it misses by 1,983.7 ps (1,859.0 ps on the first netlist) on the
  queue write address net of the dispatch unit (an INVx1 with 79 pins). Without that net and the reset
  net, the latest paths of the first netlist were the load bits into the
  engines (−78.2 ps), which the load copies turn to +652.8 ps or more. The
  design rule report still counts 77,431 pins over the slew limit and
  1,423 over the capacitance limit, which layout buffers. The whole design
  is not laid out, so its clock after layout is not measured.
* K-best unit: every path that crosses its border meets the clock (worst
  +96.5 ps into it, +375.7 ps out of it). Inside it, the synthesis report
  gives −1,556.8 ps before repair on the joined fill register, a net left
  to layout, and the unit alone was neither synthesized nor timed by the
  static timer, whose model of it outgrew 14 GB.

Paths of the whole design
-------------------------

The estimate of run 1 took its slack from a timing of the whole design,
whose latest path ran from a rotation coefficient of the QR row unit to one
of its products. The estimate of the top without the engines, which
synthesis builds apart, placed the four latest paths in the prepare
pipeline of the scheduler, from the constellation scale K to the products
of the off-diagonal entries (−111 to −28 ps). They passed 34 cells, among
them two inverters driving 40 and 58 pins (the digit selects of the
product, which one K shared among seven products) and a chain of 15 full
adders. The engines met the clock inside the whole design (+0.02 ps).

The twenty worst endpoints of the path report (``paths.txt``) all ended on
the write data of the scheduler's queue macros and started at one register,
the read pointer of the rotation unit's output buffer, which synthesis
joined with the equal write pointer of the queue. That buffer presents its
head without a register, so the pointer selects one of four entries of
over 224 bits, which enter the next unit straight. The report times the
netlist before repair, with the select net on a single inverter driving
236 fF, and gives −1,452 ps on 7 cells, of which 1.6 ns is that one net.
The estimate, which counts the buffers that repair adds, did not place this
path among its latest, so it was left as it is.

In run 2 the kept coefficient copies moved the latest path of the whole to
a copy that drives a single product, 100 ps later than before, so the
coefficient fan-out was not the cause. The estimate of the top then named
the close flag of the reorder unit, which subtracted the cycle count in a
chain of 15 full adders behind the fan-out of that count (−119 ps), and
adders and products of the rotation unit (−103 to −76 ps), whose chains of
full adders each took two wires of about 10 fF. The prepare pipeline of the
scheduler was no longer among the latest paths. The worst endpoints of each
unit in the path report (``units.txt``), before repair, were the QR row
products (−344 ps), the scheduler queue (−1,222 ps, the net above), an
engine's soft threshold (−457 ps), the rotation unit's output pointer
(−290 ps, the same net), the LLR unit's metric difference (−249 ps), the
ingress span product (−137 ps) and the register unit's address decode
(−50 ps). The adder of the rotation unit, which no change touched, was not among
the four latest paths of run 1, the last of which stood at −28 ps, and
came to −103 ps in run 2, so one run does not rank two changes of a few tens of
picoseconds.

In run 3 the path report again began with the queue's write data
(−1,080 ps before repair). Before repair the QR row products came to
−182 ps (−344 ps in run 2) and the ingress span product to −22 ps (−137 ps).

In run 5 the latest path of the estimate runs through the full adders of
an engine's expand stages (+34 ps). The queue macros of the scheduler now
take their write data from the head register of the rotation unit. The
path report still begins at the same joined pointer register, which now
selects the next head among the four entries of the rotation unit's buffer.
Before repair its inverter drives 44 pins and 221 fF ahead of the select
decode, and the path ends on the head register at −909 ps (−1,452 ps on
the queue macros in run 1). The estimate counts the buffer tree of that
net as built, as it does for the cycle count that reaches 177 slot phase
registers of the engines. The register unit's divider (−94 ps) and its
address decode (−58 ps) follow in the path report, before repair.

Changes
-------

Before run 1, the previous release moved the clip compare of the LLR unit
to stage 2 (a miss of 280 ps to 238 ps) and split its metric difference
into two halves with a borrow select (238 ps to 141 ps). A split of the QR
row products gave 176 ps then and was reverted. The changes made
since run 1 keep the cycle behaviour of their units, so the specification
is unchanged. They are listed in the following table with the tests that
were run after each.

=================  ====================================================  ==========================================
Unit               Change and reason                                     Tests after the change
=================  ====================================================  ==========================================
sit_sched_prepare  One copy of K per product, kept from joining, since   ``make lint``, 7 small top-level tests
                   one K drove the digit selects of seven products       with the simulator
sit_qrd_row        Each product formed in two halves of its lane         ``make lint``, ``dv/qrd/run.sh``
                   operand and joined in the sum stage, since the        (9 passed), 5 small top-level tests
                   product stage held a whole 18 by 24 bit multiply
sit_reorder        The close time less the cycle count held as a         ``make lint``, 11 small top-level tests,
                   register, since the close flag took a 32-bit          ``make formal`` proofs ``reorder`` and
                   subtract of the count and a compare in one cycle      ``reorder_cover``
=================  ====================================================  ==========================================

On the tree of run 3, ``make lint`` and ``make elab`` passed, and so did 18
small top-level tests with the simulator (``identity_hard``, ``timing``,
``random_basic``, ``random_modes``, ``random_gaps``, ``random_init``,
``random_backpressure``, ``backpressure``, ``stream_counts``,
``mixed_bpsk_4096``, ``channel_swap``, ``first_cycle``, ``reset_mid``,
``long_idle``, ``err_drop``, ``rev8_wait_valid``, ``rev8_drop_shown`` and
``drop_two_symbols``). The full list of ``make test`` was not run.

Gate-level run
--------------

``make gls`` synthesizes the top in the reduced configuration (two engines,
one K-best lane, 64 subcarriers) and runs one top-level test on the netlist
in the simulator, in four states from an unknown start state, with the
ASAP7 cell models and without their timing. The engine, the QR row
processor and the K-best lane are kept as modules, because the flat netlist
did not fit beside the other jobs of the machine. The gate-level bench
asserts that every control output of the top (``s_axis_tready``,
``m_axis_tvalid``, ``pready``, ``pslverr``, ``irq``) is low in reset and
known in every cycle after it, and that the framing of a valid output beat
and the data of a completed read are known. The bench's bound property
checkers reach into the units and are left out of this run. The netlist was
built from the RTL of commit 876aa9a, and the synthesis and the runs were
measured on a machine shared with layout and proof jobs, with
``GLS_THREADS=2``. The results are listed in the following table.

=====================================  =============================================
Quantity                               Value
=====================================  =============================================
Netlist                                3,248,740 cells, 617,383 registers, 89 RAM
                                       macros (26 fakeram7_256x256, 12
                                       fakeram7_64x256, 35 fakeregfile_128x64, 16
                                       fakeregfile_64x64)
Cells by module                        K-best lane 808,261, engine 511,009 (two
                                       places), QR rows 90,752 to 91,528 (eight
                                       builds), rest of the top 689,928
Synthesis time                         516 s, peak memory 3,352 MB
K-best test                            ``kbest_equiv_depth_first`` passed, 192
                                       beats equal to the model, 96 compared
                                       between K-best and depth-first with none
                                       different, D and C deviation 0, 464 s,
                                       peak memory 6,323 MB
Control outputs after reset            13,410 cycles checked, none unknown
Earlier test on the same netlist       ``eight_identity_hard`` passed, 192 beats
                                       equal to the model, 5,831 cycles checked,
                                       none unknown, 205 s, peak memory 6,527 MB
Other tests on the same netlist        ``random_kbest`` passed, 132 beats equal
                                       to the model, 13,106 cycles checked, none
                                       unknown, 187 s, peak memory 6,568 MB;
                                       ``identity_hard`` (1,421 cycles, 73 s),
                                       ``eight_reset_mid`` (7,984 cycles, 256 s)
                                       and ``eight_commit_errors`` (1,564
                                       cycles, 45 s) passed, none unknown, peak
                                       memory 5,865 to 6,134 MB
=====================================  =============================================

The K-best test loads three channels and runs two symbols on each, hard and
soft, with K at least the leaf count, then resets the design in the middle
of the run and sends the same vectors under the unlimited depth-first
search. Every beat of both passes was checked against the reference model
(data, ``tuser``, ``tlast`` and the cycle shown), and the beats of the two
passes were compared with each other. The run times are those that the
recipe prints and include the simulator's compile of the netlist. They
vary with the load of the machine (the K-best test took 464 s for 13,410
cycles, ``random_kbest`` 187 s for 13,106). The peak
memory is the resident size of the simulator by ``/usr/bin/time``, as the
recipe prints it. The same bench on the RTL top (``make gls-rtl``) ran
``kbest_equiv_depth_first`` in 15 s at 743 MB and ``eight_identity_hard``
in 14 s at 705 MB, with the same cycle counts. The commands were:

``make gls GLS_THREADS=2`` (the K-best test is the default ``GLS_TEST``)

``make gls GLS_TEST=eight_identity_hard GLS_THREADS=2``

``make gls GLS_TEST=NAME GLS_THREADS=2`` for ``random_kbest``,
``identity_hard``, ``eight_reset_mid`` and ``eight_commit_errors``

The gate-level simulation peaks at 5.9 to 6.6 GB, nearly twice the
synthesis, so a run needs about 7 GB of free memory beside other jobs. Synthesis also
estimates that the reduced top misses the clock of 1,876 ps by 263 ps after
layout (latest path inside a QR row, ``u_qrd.g_row[1].u_row``). This run
checks function only and does not time the netlist.

The tests ran with the bench, tests and model of the same commit. The
register bits that synthesis turns into constants were not counted again
on this netlist.

Layout
======

``make pnr`` synthesizes each unit again and lays it out with the
OpenROAD flow for ASAP7, from the synthesis netlist to GDS, with the
settings of ``syn/pnr/config.mk`` and the constraints of
``syn/pnr/sit_pnr.sdc``, and ``make pnr-UNIT`` does the same for one unit
and prints its check (``syn/pnr/check_layout.py``). Every unit is laid out
at full size and alone, the engine as one engine of the sixteen, so the
port delays stand for the neighbouring units. The whole design is not laid
out. The conditions are listed in the following table.

==================  ==========================================================
Condition           Value
==================  ==========================================================
Clock               1,876 ps (533 MHz), uncertainty 50 ps for setup and
                    10 ps for hold
Port delays         maximum 30 % of the period, minimum 20 ps, on a virtual
                    clock that follows the clock tree of each corner, the
                    reset port from clock tree synthesis on
Corners             WC (slow libraries) and BC (fast libraries), regular
                    threshold voltage, each timed in a mode of its own
                    (``syn/pnr/scenes.tcl``), with the one macro library in
                    both
Floorplan           50 % initial utilization (register unit 30 %, reorder
                    unit 30 %, LLR unit 3 %), square core
Macros              the queue macros of the dispatch unit and the buffer
                    macros of the reorder unit in an aligned array
                    (``syn/pnr/macro_array.tcl``), the 57 macros of the
                    K-best lane placed by the flow with a whole 6 um halo
                    and then moved onto the track grid
                    (``syn/pnr/kbest_macro_align.tcl``), those of the other
                    units placed by the flow with a 2 um halo
Placement           routability-driven mode off, and for the full-size QR
                    unit and the K-best lane the steps up to global
                    routing in the WC mode alone, with BC hold repaired
                    after global routing in a BC scene of its own
                    (``syn/pnr/grt_bc_hold.tcl``)
Hold repair         after clock tree synthesis and global routing, and for
                    the dispatch unit once more on extracted wires after
                    detailed routing (``syn/pnr/route_hold.tcl``)
Proof budget        1,800 s of wall time, 3,600 s for the engine and the QR
                    unit
==================  ==========================================================

A unit passes when no net is left unrouted, the router reports no DRC
violation, the setup and hold slacks at WC and at BC are not negative and
the equivalence checker proves the routed netlist equal to the RTL. A
proof that runs out of its budget fails the unit.

The results are listed in the following table. The rows marked 3.0 were
laid out on the release-3.0 RTL (the K-best unit as the single lane of the
reduced configuration from commit 3152523, the QR unit at full size from
commit 9a3b221, its row processor and sort unit from commit 85e9103, the LLR unit from commit
244e518). The rows marked "3.0, hold and queue" were laid out again after
the commit hold at admission and the erasure queue of the dispatch unit,
the register and input units on commit b9b1755 and the dispatch unit on
commit 65b8311. The rows marked 2.0 and 1.0
are those of the earlier releases' layouts, which were not run again.
Slacks are in ps, the area is that of the cells without fillers and taps in
square microns, the utilization is that share of the core in percent, the
proof time is the wall time of the equivalence check in minutes, and the
run time in minutes covers synthesis, layout and the proof of the unit.
The reorder and monitor units did not change for eight streams and keep
their rows of release 1.0, which was timed with both corners in one mode.

============  =======  ===========  =====  ========  =======  ========  =======  ===  ===========  =====  =====  ============
Unit          Cells    Area (um2)   Util.  WC setup  WC hold  BC setup  BC hold  DRC  Equivalence  Proof  Min.   Result
============  =======  ===========  =====  ========  =======  ========  =======  ===  ===========  =====  =====  ============
sit_kbest     900,185  198,807.3    52.3   +84.5     +16.7    +403.7    +3.5     0    equal        16.5   148.2  pass, 3.0, one lane
sit_qrd       911,220  130,147.4    52.0   +58.0     +47.5     +490.1    +15.1    0    equal        11.1   31.2   pass, 3.0
sit_qrd_row   96,974   13,380.2     52.5   +131.4    +55.6    +714.2    +19.2    0    equal        2.0    9.0    pass, 3.0, row 0
sit_qrd_sort  17,980   2,453.4      52.5   +110.2    +66.3    +699.5    +24.7    0    equal        0.1    1.6    pass, 3.0
sit_tse       618,978  80,766.7     55.6   +62.5     +40.6    +668.5    +17.1    0    equal        54.8   233.5  pass, 2.0
sit_sched     407,492  76,377.3     53.0   +78.1     +39.1    +416.3    +16.9    0    equal        10.7   44.7   pass, 3.0, hold and queue
sit_llr       92,161   10,603.5     4.0    +78.0     +53.7    +664.8    +23.1    0    equal        0.5    56.9   pass, 3.0
sit_chmem     114,565  325,059.1    51.1   +136.9    +24.6    +450.8    +8.8     0    equal        0.5    17.8   pass, 2.0
sit_regs      46,684   7,050.8      33.7   +158.0    +74.0    +745.1    +28.6    0    equal        0.2    3.5    pass, 3.0, hold and queue
sit_ingress   35,839   5,110.5      54.3   +161.9    +26.1    +433.3    +14.9    0    equal        0.2    2.9    pass, 3.0, hold and queue
sit_rot       57,154   8,353.0      53.6   +115.9    +42.8    +891.1    +12.9    0    equal        2.1    22.7   pass, 2.0
sit_reorder   31,387   8,211.7      33.1   +128.4    +43.2    +611.0    +12.1    0    equal        -      4.4    release 1.0
sit_mon       3,183    408.2        58.8   +335.4    +18.5    +777.2    +28.8    0    equal        -      1.2    release 1.0
============  =======  ===========  =====  ========  =======  ========  =======  ===  ===========  =====  =====  ============

Seven of the eight units changed for eight streams passed in release
2.0, the LLR, register, input, rotation, dispatch, engine and channel
memory units. The channel memory passes in its third layout, after the
change to its write sequencer. The QR unit at full size was stopped in
clock tree synthesis in its second attempt (section Attempts). In release
3.0 it passes at full size, after its result registers and the split of
its diagonal products, and its units were also laid out alone.

The four units that changed for the K-best mode (dispatch, LLR, register
and input) pass at full size on their release-3.0 RTL. The LLR unit's lane
ports bring it to 20,214 port pins, for which 4 % utilization gave 18,640
pin positions, so the pin placer stopped and the unit is now laid out at
3 % (21,508 positions). The first two runs of the dispatch unit were
stopped by a full disk and by memory on the shared machine, and the third
passed, 24.5 minutes from the floorplan to the end of the layout and 3.4
minutes of proof.

The commit hold and the erasure queue changed the register, input and
dispatch units, which were laid out again with ``make pnr-UNIT
BUILD=build/lay PNR_THREADS=2``. The register and input units took 3.5 and
2.9 minutes at peaks of 1.3 and 0.9 GiB. The dispatch unit took 44.7
minutes (34.1 for synthesis and layout, 10.7 for the proof) at a peak of
8.5 GiB in detailed routing. Its 128-entry erasure queue holds 10,112
entry flops, and its paths meet WC setup by 176.3 ps or more (the gate test
of the oldest entry, in a timing of the routed netlist with the WC
libraries and extracted wires). Its layout ran with the second hold repair
of ``syn/pnr/route_hold.tcl`` as before. That repair found no hold
violation after the first detailed routing (worst +3.19 ps) and padded 825
endpoints with 1,445 buffers. A run without it was stopped in clock tree
synthesis to leave memory to the other jobs, so whether the unit now meets
hold without it was not measured. The input ``vec_i[211]``, for which the
repair was added, meets BC hold by +67.3 ps. The layouts ran beside
simulations and a run of continuous integration.

The units were laid out by separate calls of ``make pnr-UNIT`` with the
same build folder, up to five at once, on a machine of 8 cores and 23 GB
that other jobs loaded to a load average of up to 39, whose memory ran out
for a while and whose disk filled once, so the run times are upper
figures. ``make pnr`` takes the
units one after another.

K-best lane
-----------

The K-best unit is laid out as the single lane of the reduced build
(top parameter ``CFG=sit_pkg::SIT_CFG_SMALL``, given to synthesis and to the
equivalence reference alike). Synthesis gave 809,325 cells, 187,205 of them
registers, and 189,210 um2 with the 22 RAM and 35 register file macros, in
about 1.5 minutes. The floorplan gives a square die of 620.95 um and a core
of 380,427 um2 at 50 % utilization, of which the macros with their whole
halos leave 251,025 um2 of rows for 118,793 um2 of cells. The steps up to and
including clock tree synthesis and global routing run in the WC mode alone
(``syn/pnr/config.mk``, K-best lane), and hold at BC is repaired after global
routing in a BC scene of its own.

The macro placer, with whole halos, left 251,025 um2 of rows for 118,793
um2 of cells, and the alignment hook moved all 57 macros. The clock tree
has 7,270 buffers to 187,297 sinks, with a latency of 718.5 to 734.4 ps
and a skew of 16.0 ps at WC. Before its repair the worst setup slack was
-187.6 ps over 173 endpoints. Global routing left one track of overflow on
one gcell edge against the adjusted capacity, with 7.83 m of wire. The BC
hold repair inserted 16,912 hold buffers for 3,750 endpoints. It timed the
BC scene alone, and the sign-off at both corners, on extracted wires, is
the check of WC setup after it. Detailed routing laid 6.30 m of wire with
8.25 million vias and ended with no violation.

The routed netlist was proved equal to the RTL in 16.5 minutes, with the 57 macros compared at their pins, and the proof held 13.3 to 14.4 GB. The unit took 148.2 minutes from synthesis to the proof, most of it in waits for memory and in the attempts below, and its third attempt took 18.2 minutes from macro placement to the end of the layout.

The attempts are listed below.

1. Flow with the default settings of every unit (both corner modes from
   the floorplan on, 2 um halo): the floorplan's setup repair held
   7.6 to 8.5 GB and the step was stopped to leave memory to
   the whole-design synthesis. No figure beyond that.

2. Attempt 1 proper (placement on wire length alone, the steps up to and
   including clock tree synthesis in the WC mode alone, global routing in
   both modes, 6 um halo). At a 4 um halo the macro placer warned that about
   5 more wires than the channels hold must pass between the macros, with
   the same count at three seeds, and at 6 um it gave no warning.
   Floorplan 35 s and 3.9 GB, global placement 28 s and 3.1 GB, buffering
   24 s and 3.4 GB (34,097 buffers, 894,836 instances, worst setup
   -974.8 ps, TNS -4,632 ns), detailed placement 37 s and 3.5 GB (-958.7 ps,
   TNS -3,935 ns). A first clock tree run was stopped at 5.8 GB, when the
   machine had 3.1 GB left beside the whole-design timing (13 GB). The
   second took 213 s and 6.0 GB. Its tree had 6,553 buffers, latency 670.1
   to 692.5 ps, skew 22.4 ps. The worst setup slack went from -957.0 ps
   (TNS -4,358 ns, 25,720 endpoints) to -297.1 ps (TNS -131.2 ns, 3,156
   endpoints), the worst at ``u_leaf.accept1_q`` (slot select of the leaf
   unit through the radius and best-metric compare) and, before repair,
   at ``load_q`` (enable from ``load_valid_i``). WC hold ended at +23.8 ps.
   Global routing in both modes took 9.2 GB in the router, 10.8 GB after
   its design repair, and 12.4 GB in its setup repair (which started from
   -198.8 ps, TNS -4.2 ns, 271 endpoints), when the
   step was stopped with 0.9 GB left on the machine.
   Cause: both corner modes in global routing (memory), and wire-length
   placement (setup). Change: timing-driven placement, global routing in
   the WC mode alone, BC hold repaired in a BC scene after it.

3. Attempt 2 (timing-driven placement, global routing in the WC mode with
   the BC hold repair after it). Global placement took 119 s and 5.1 GB
   (-285.2 ps before buffering), buffering -197.3 ps, detailed placement
   -143.5 ps (TNS -14.0 ns). Clock tree synthesis took 157 s and 8.0 GB
   and ended at +64.2 ps (WC hold +21.4 ps), global routing in the WC mode
   101 s and 6.6 GB at +56.8 ps (WC hold +37.2 ps), and the BC hold repair
   took BC hold from -18.8 ps to +11.5 ps with 16,813 hold buffers. Detailed
   routing reached 9.3 GB and 3,506 violations after its fourth iteration
   (67 % of its passes, 4 minutes), when it was stopped because another
   job's synthesis (8.2 GB and growing) left the machine with 1.5 GB.

4. Detailed routing again from the global routing result of attempt 2,
   beside other jobs, reached 9.0 GB and was stopped when 0.75 GB were left
   on the machine.

Note on restarts: the flow's synthesis stage with a given netlist never
writes ``1_1_yosys_canonicalize.rtlil``, so every later call of
``make pnr-UNIT`` finds that file missing and runs the whole layout again
from the floorplan, whatever results exist. To take up a stopped K-best run
at detailed routing, the results were given one common time stamp and an
empty stamp file of that name.

5. Detailed routing of attempt 2, run by itself (three threads), completed its passes in 494 s at 9.4 GB (step 512 s, 9.6 GB)
   and stopped the flow with unrouted nets. The violation count went from
   69,819 after the first routing to 3,506 after the fourth optimization
   iteration, and the last check counted 4,488, nearly all on M4: 1,995
   metal spacing, 1,113 end-of-line spacing, 558
   end-of-line keep-out, 418 corner spacing and 226 shorts, with 68 cut
   spacing on V4, 60 keep-out on M5 and 6 opens (M1, M3, M4). The wire
   length was 6.19 m with 8.30 million vias. The router named 373 places,
   the five worst (26 to 29 violations each) at x = 198.26 um (three
   places), 168.01 um and 182.46 um, as pins or wires hemmed in by
   obstructions or supply wires. Each of the five lies on the pin edge of a
   register file macro (fakeregfile_128x64), placed by the flow in R180,
   0.1 um inside the macro edge. This is the hazard that
   ``syn/pnr/macro_array.tcl`` avoids for the dispatch and reorder units
   (a pin under an M5 track, padded into the macro next to its supply
   rails). The DRC report itself was overwritten by a later start, so only
   the log's summary is left.

6. Attempt 3 (the row of the table): the macros keep
   their whole 6 um halo on every side (``-use_full_halo`` of the macro
   placer, in ``tools/pnr.mk``), and a hook after macro placement
   (``syn/pnr/kbest_macro_align.tcl``) moves each macro by at most half a
   strap pitch across and a few rows, so that its pin column lies between
   strap pairs, its pins between M5 tracks and its lowest pin on an M4
   track, by the rules of ``syn/pnr/macro_array.tcl``. A first try of the
   hook with the placer's default halos stopped on the first macro, which
   the move pushed into another macro. With whole halos the placer left
   251,025 um2 of rows for the cells, and the hook moved all 57 macros.
   The rest of the flow is unchanged from attempt 2. Detailed routing
   ended with no violation, and the unit met every layout check.

QR unit at full size
--------------------

The QR unit was laid out whole with ``make pnr-sit_qrd BUILD=build/pnr_qrd
PNR_THREADS=6``, on the RTL of commit 9a3b221 (registered result, diagonal
products of at most 16x16 bits per stage), with the recipe of the K-best
lane: timing-driven placement, and every step up to and including global
routing in the WC mode alone, with hold at BC repaired after global routing
(``syn/pnr/wc_cts.tcl`` and ``syn/pnr/grt_bc_hold.tcl``). It passes.
Synthesis gave 850,920 cells and 145,125 registers with 9 ps to spare in
its estimate, and the layout holds 911,220 cells at 52.0 % utilization.
Every net is routed, the router reports no DRC violation and no antenna
violation, and the routed netlist was proved equal to the RTL in 11.1
minutes. The run took 31.2 minutes from synthesis to the end of the proof.
The figures are listed in the following table.

==========================  ==================================================
Quantity                    Value
==========================  ==================================================
WC setup, latest path       +58.0 ps, from the input ``req_i[325]`` to the
                            sort unit's ``norm1_square[309]``
WC hold                     +47.5 ps
BC setup                    +490.1 ps
BC hold                     +15.1 ps
Port clock                  445.6 to 472.6 ps at WC, 271.5 to 289.9 ps at BC
Peak memory, by step        7.5 GB in clock tree synthesis, 6.5 GB in global
                            routing, 9.2 GB in detailed routing, 10.5 GB in
                            the final report
==========================  ==================================================

The latest path at WC starts at an input port, so every register path of
the unit, the result read select to ``rsp_o`` among them, meets setup by
more than 58.0 ps. The layout ran on processors 2 to 7 of the 8-core,
23 GB machine, beside a two-processor run of continuous integration on
processors 0 and 1, three syntheses of the K-best unit and a few K-best
simulations and proofs, so the run time is an upper figure.

QR unit by its units
--------------------

Before the full-size layout passed, the QR unit was laid out by its
units. Its units are
the row processor ``sit_qrd_row`` and the sort unit ``sit_qrd_sort``. The row
processor is built with the parameters that ``sit_qrd`` gives it
(``NUM_SLOTS`` 5 and the row tag type ``row_tag_t`` of 18 bits), and
``make pnr-sit_qrd_row`` lays out row 0, the largest of the eight rows after
synthesis. Another row is laid out with `make pnr-sit_qrd_row
PNR_QRD_ROW=N` in a build folder of its own. Both units pass. The row
processor was laid out once for each of the eight rows, and the sort unit
once, so every part of the QR unit but its top has been laid out at full
size.

The eight rows differ only in the lane and beat of their diagonal entry and
in the lanes that they set to zero, so their synthesis gave 87,854 to
89,143 cells with 11,852 registers each. Synthesis of each row alone
(the first step of ``make pnr-sit_qrd_row PNR_QRD_ROW=N``, with the layout
constraints) gave the figures of the following table, with the estimate's
slack at the end of the log. The sort unit gave 16,984 cells, 2,992
registers, 2,349.3 um² and +11 ps in the same step.

=====  ======  =========  ==========  ==========
Row    Cells   Registers  Area (um²)  Slack (ps)
=====  ======  =========  ==========  ==========
0      89,143  11,852     12,764.4    +41
1      88,644  11,852     12,749.9    +13
2      88,718  11,852     12,743.2    +12
3      88,762  11,852     12,713.7    +45
4      88,102  11,852     12,723.9    +13
5      88,347  11,852     12,719.2    +14
6      87,854  11,852     12,670.3    +8
7      88,141  11,852     12,680.3    +11
=====  ======  =========  ==========  ==========

Every row was then laid out with ``make pnr-sit_qrd_row
BUILD=build/pnr_qrd/rowN PNR_QRD_ROW=N PNR_THREADS=3`` (row 0 in
``build/pnr_qrd``). The routed
figures are listed in the following table, with slacks in ps and times in
minutes.

===  =======  ==========  =====  ========  =======  ========  =======  ===  ===========  =====  ====  ================================
Row  Cells    Area (um²)  Util.  WC setup  WC hold  BC setup  BC hold  DRC  Equivalence  Proof  Min.  Latest path at WC
===  =======  ==========  =====  ========  =======  ========  =======  ===  ===========  =====  ====  ================================
0    96,974   13,380.2    52.5   +131.4    +55.6    +714.2    +19.2    0    equal        2.0    9.0   ``in_x_i[14]`` to ``d1_xx_mid``
1    97,905   13,394.1    52.7   +101.2    +50.5    +693.0    +17.4    0    equal        1.5    10.7  ``in_x_i[91]`` to ``d1_xx_mid``
2    97,164   13,345.3    52.5   +108.5    +55.8    +698.1    +18.4    0    equal        1.3    9.7   ``in_x_i[109]`` to ``d1_xx_mid``
3    96,819   13,308.9    52.5   +123.5    +57.5    +708.4    +19.6    0    equal        1.1    7.5   ``in_tag_i[16]`` to ``d1_rr_mid``
4    97,744   13,367.0    52.6   +115.3    +56.1    +700.4    +19.6    0    equal        1.0    6.8   ``x_data[10]`` to ``l1_high``
5    96,891   13,337.3    52.5   +121.8    +53.5    +706.7    +18.0    0    equal        1.4    6.5   ``in_x_i[51]`` to ``d1_xx_low``
6    96,067   13,293.4    52.6   +108.3    +50.3    +700.1    +18.5    0    equal        2.1    10.9  ``in_x_i[135]`` to ``d1_xx_mid``
7    96,220   13,271.3    52.4   +111.1    +50.7    +700.6    +17.1    0    equal        1.1    6.6   ``in_tag_i[8]`` to ``d1_rr_mid``
===  =======  ==========  =====  ========  =======  ========  =======  ===  ===========  =====  ====  ================================

Every row passes. The worst figures over the eight rows are +101.2 ps of
WC setup (row 1), +50.3 ps of WC hold (row 6), +693.0 ps of BC setup
(row 1) and +17.1 ps of BC hold (row 7). Row 0, the largest after
synthesis, is the row of the unit table. The rows ran two at a time, each
with three threads, on a machine that other jobs loaded to a load average
of about 23, and each peaked at 2.13 to 2.17 GB of memory (detailed
routing, by ``/usr/bin/time -v`` around the make call), so the run times
are upper figures.

In seven rows the latest path at WC starts at an input port and ends on a
square piece of the diagonal cell: the diagonal lane's sample
(``in_x_i``) into ``d1_xx_mid`` or ``d1_xx_low``, or the row and slot of
the tag (``in_tag_i``), which select the diagonal entry ``in_r``, into
``d1_rr_mid``. These paths have 70 % of the period after the port delay.
Inside the unit ``in_x_i`` comes straight from an output register of the
row before (of the feeder for row 0), so the port budget is the tighter
case. In row 4 the latest path runs between registers, from the input
delay line ``x_data[10]`` to the upper half of a lane product
(``l1_high``), with +115.3 ps.

The QR unit's top, which holds the matrix buffers and sample stores, the
row feeder and slot frames, the result stores, the output registers with
their read select, and the control, is not a module of its own, so it is
laid out only within the full-size unit above. By difference of the synthesis counts (the whole unit
853,967 cells and 145,125 registers, the eight rows, the sort unit and the
order queue), it holds about 128,800 cells and 47,200 registers. The
figure is approximate, because synthesis of the whole unit optimizes across
the borders of its units. The two late paths of the earlier attempts lay in
this top (the result read pointer to ``rsp_o``) and in a row (a chain of full
adders inside row 2, from ``d_root`` to ``d11_si``). The first meets setup in
the full-size layout. The second is no longer among the latest paths of any
row, whose latest paths all meet setup by +101.2 ps or more.

Two sub-units were not laid out on their own. The reciprocal square-root
seed table ``sit_qrd_rsqrt_rom`` is combinational, holds no clock, and is
part of every row processor (631 cells and 57.7 um² alone). The order queue
of the top (``sit_fifo``, 16 bits wide and 8 deep) holds 517 cells and 138
registers. Both counts come from synthesis of the module alone with the
layout constraints (``make build/.../pnr/UNIT/netlist.v``, the queue with
``PNR_PARAMS_sit_fifo='WIDTH=16 DEPTH=8'``).

Each row passes the layout checks at the size of the row in the full unit.
The layouts do not show how the rows and the top fit into one floorplan
with the top's wide result buses. The row's ports are timed against 30 %
of the period for the logic of the neighbouring row or of the top, and the
input ``init_r_i`` reaches the squares of the diagonal cell through a select
in the row, behind a select of the top's slot store, which this budget
stands for.

Port clock
----------

The ports of a unit face registers of the neighbouring units, whose tree
is taken to be like the unit's own. Their delays are given against the
virtual clock ``clk_io``, whose source latency follows the arrival of the
clock at the unit's registers from clock tree synthesis on. A clock has
one latency in a timing mode, so each corner is timed in a mode of its own.
Every step of the flow reads the WC libraries and the constraints into one
mode, and ``syn/pnr/scenes.tcl`` then reads the BC libraries and gives each
corner a mode, with a copy of the constraints, and a scene with its own
libraries. The port clock of each corner thus takes the early and late
arrival of the tree of that corner. The routed figures of
``6_signoff.rpt`` are listed in the following table, in ps, those of the
input, register, LLR, dispatch and QR units from their release-3.0
layouts.

=====================  ========  ========  ========  ========
Unit                   WC early  WC late   BC early  BC late
=====================  ========  ========  ========  ========
sit_mon, one mode      49.9      97.0      49.9      97.0
sit_mon                89.6      92.7      47.7      51.0
sit_ingress            190.4     197.1     108.0     115.5
sit_rot                188.0     195.5     107.1     114.6
sit_regs               218.4     228.3     128.2     135.8
sit_llr                447.2     475.8     273.1     300.6
sit_sched              347.2     424.3     216.8     262.8
sit_chmem              637.7     716.0     380.2     430.6
sit_kbest              588.6     617.5     356.5     379.3
sit_qrd_sort           145.5     150.0     76.0      81.1
sit_qrd_row            225.7     238.6     125.1     136.8
=====================  ========  ========  ========  ========

With the two corners in one mode, the monitor unit's port clock took
49.9 ps, the early arrival of BC, and 97.0 ps, the late arrival of WC, so
every path from an input port to an output port lost 47 ps at BC hold and
at WC setup. That run met the same checks with WC hold +18.5 ps and BC
setup +777.2 ps, against +33.0 ps and +804.3 ps with a mode per corner. A
path between ports now loses only the spread of the tree of its own
corner, 3 ps on the monitor unit and 77 ps at WC on the dispatch unit,
whose two corners would have spanned 217 to 424 ps in one mode.

Attempts
--------

The QR unit at full size (823,070 cells, 120,708 um2 after synthesis in
release 2.0) was not laid out in release 2.0. Its first attempt was stopped after 47 minutes of timing-driven
global placement, at its 160th iteration, when it held 4.8 GB of memory
and 5.1 GB of swap and the machine had no memory left.

The second attempt (``make pnr-sit_qrd`` in a build folder of its own, six
threads) places the unit on wire length alone and runs the steps up to the
clock tree in the WC mode alone (``syn/pnr/config.mk``, QR unit). The
floorplan gives a square die of 495.3 um and a core of 241,262 um2 at 50 %
utilization. Global placement converged in 126 iterations and about four
minutes, with a peak of 6.1 GB in the placer and 7.1 GB in the step. The
buffering that follows was killed by the kernel after 13 minutes when the
machine ran out of memory, at a peak of 10.0 GB with both corner modes. In
the WC mode alone it took 11 minutes and 3.3 GB, inserted 23,261 buffers,
resized 5,415 cells and left 871,659 instances and 51 % utilization. The
worst setup slack was then -804 ps at WC, before the clock tree and before
any setup repair, with a total of -812.7 ns. The worst path runs from the
result read pointer ``res_read_ptr[1]`` to the output ``rsp_o[637]``. The
pointer crosses the die through a chain of repeaters, whose later stages
drive 27 to 34 loads each, and arrives at 2,067 ps against 1,263 ps of
required time after the output delay. The worst path between registers
misses by 365 ps inside one row (``g_row[2].u_row.d_root[10][6]`` to
``g_row[2].u_row.d11_si[3][0]``), through a chain of full adders. The same
placement buffered in both modes gave -731 ps. No RTL change is proposed
from these figures, because the setup repairs of clock tree synthesis and
global routing have not run.

Detailed placement then left a worst setup slack of -785.6 ps at WC and a
total of -745.0 ns, with a half-perimeter wire length of 3.90 m. In both
corner modes it held 9.4 GB and was killed by the kernel after 30 minutes,
as it wrote its result. In the WC mode alone it gave the same figures in
4.6 minutes and 3.4 GB. The kernel also killed one run at the end of
global placement, and one run was stopped at global placement to leave the
memory to a run of continuous integration. Each kill came while other
layouts, proofs and tests filled the machine's 23 GB, and the kernel took
the largest process.

Clock tree synthesis, in both corner modes, built a tree of 5,183 buffers
to 138,207 registers, whose port clock spans 501.0 to 514.6 ps at WC and
299.6 to 332.1 ps at BC. Before its repair the worst setup slack was
-832.8 ps at WC, with a total of -918.8 ns over 4,619 endpoints, the worst
at the output ``rsp_o[287]``. The step was stopped in its first repair
pass, after 16 minutes and at 10.5 GB, 134 minutes after synthesis
started, because the time of the attempt ran out. No routed figure, DRC
count or proof exists.

The engine's first run was ended by the kernel in global placement, when
the machine ran out of memory, and its second run started again from the
floorplan. That run routed the engine, and its next step stopped on a full
disk. The flow then went on from the routed design. The routed engine
meets setup and hold at both corners with no DRC violation. Its first
proof was stopped without an answer after 1,380 s of its 3,600 s, and a
second run of the same proof (``make
build/pnr_h/pnr/sit_tse/equivalence.log``) proved the routed netlist equal
to the RTL in about 30 minutes of wall time. The proof time of the table
counts from the end of the layout to that answer, and the run time
includes the restarts.

The register unit holds 5,698 port bits. At 35 % utilization its die gave
5,684 pin positions, so the pin placer stopped. The unit passes at 30 %.

The dispatch unit was laid out without its second hold repair
(``make pnr-sit_sched POST_DETAIL_ROUTE_TCL=``), to see whether a port
clock for each corner makes it needless. Every path to an output port,
among them the path of release 1.0 from ``ctx_free_i`` to ``events_o[7]``,
now meets hold at BC by 23.1 ps or more. The input ``vec_i[211]`` missed hold at BC by 1.55 ps at the write
data of a queue macro, whose clock pin lies 59 ps behind the earliest
register (302 ps against the port clock's 243 ps), with a hold time of
50 ps. The second hold repair therefore stays in ``syn/pnr/config.mk``,
with this path as its reason. The unit has not been laid out with it under
the present timing set-up. Its netlist was synthesized before the LLR
arbiter's change added the output ``ers_next_valid_o`` to the dispatch
unit, so the equivalence checker refused it for that port (exit 3), and
this run tells nothing of the present dispatch RTL. The dispatch row of
the table is that of a second layout of the present RTL (commit d2425dc)
with the second hold repair, in a build folder of its own (``make
pnr-sit_sched BUILD=build/pnr_sched2``). Its run time counts from its
synthesis and includes two restarts from the floorplan after the shared
disk filled, and its last attempt took 57 minutes from the floorplan to
the proof.

In its first attempt the channel memory missed setup at WC by 80.2 ps on
the paths from its write inputs and the reset to the write pair registers (``wr_i[1]`` to
``write_pair[0]`` misses by 67.9 ps). Its cells cover 324,277 um2, nearly
all macros, and the path from the input pin to the register crosses the
die through 1,254 ps of buffers and inverters. Layout added 72,627 cells,
most of them such repeaters, to the 34,348 of synthesis. The register's
clock arrives at 569 ps, 70 ps before the late port clock of WC.

A second attempt tried the layout settings alone, on the netlist of
commit 1ef89a7, with ``make pnr-sit_chmem`` in build folders of its own
and each setting given on the command line. The machine ran at a load
average of 40 to 70, and none of the runs was routed, so the attempt gives
no figure for the table. The runs are listed in the following table, with
the worst WC setup slack of the setup repair after clock tree synthesis.

==========================  ==========  =======================================
Settings                    WC setup    Outcome
==========================  ==========  =======================================
65 % utilization            -308.1 ps   807 failing ends, the worst at
                                        ``write_buffer[2874]``, stopped in
                                        global routing with 13,158 tracks
                                        still over capacity after 10 of 30
                                        extra iterations
72 % utilization            -           stopped in clock tree synthesis to
                                        free memory
55 %, fence and pins        -769.3 ps   1,946 failing ends, the worst at the
                                        output ``qh_rd_data_o[21]``, stopped
                                        in the fourth pass of the repair
==========================  ==========  =======================================

At 65 % utilization the macro placer spread the 112 macros over the whole
die. The load enable of the 3,557 bits of the write result
register comes from ``wr_valid_i`` and ``wr_i[1]`` (the end token flag)
through the write handshake, so one input fans out to every bit across the
macros. After detailed placement that path to ``write_buffer[1893]`` took
1,759 ps of inverters and buffers. In the third run the fence of the
macro placer kept the macros 100 um from the left core edge, and every
port but the clock and the read data was placed on that edge. The write
paths then no longer led, but the read data outputs did, from the
read bank register ``qh_read_bank_q`` through the bank multiplexer to the
pins. Neither run came near zero slack, so the next step is in the RTL
of the write sequencer.

The write sequencer now clears its pair count and loads its result in
every idle cycle, without reset, so that neither the write inputs nor the
reset reach them. The changed RTL passes lint (Verilator and slang), the
elaboration check and the 12 top-level tests that write and read the
channel banks (among them ``identity_hard``, ``random_full``,
``eight_identity_hard``, ``channel_swap`` and ``err_bank_busy``).

The changed RTL was then laid out with the default settings
(``make pnr-sit_chmem``, four threads, while a continuous-integration run
held two other cores). It passes with the figures of the table: 114,565
cells, worst setup +136.9 ps at WC and +450.8 ps at BC, worst hold
+24.6 ps at WC and +8.8 ps at BC, no DRC violation, and the routed netlist
proved equal to the RTL in 0.5 minutes, 17.8 minutes from synthesis to
the proof. The port clock spans 637.7 to 716.0 ps at WC and 380.2 to
430.6 ps at BC.

The proofs of release 1.0 took 840 s on the engine and 800 to 900 s of
processor time on the QR unit. The eight-stream engine and QR unit hold
about twice those cells, so their budgets are 3,600 s.

The dispatch and reorder units route only with their macros in an aligned
array. Each macro has its signal pins on M4 along one edge, closer to its
own M4 supply rails than the wide-metal spacing allows. Where an M5 track
crossed a pin, the router dropped a via on it and extended the M4 end for
minimum area into the macro, against the rails. In release 1.0 the flow's
macro placer had put the macros at unaligned places in four orientations,
and the router left 1,029 violations on the reorder unit at 50 %
utilization, 2,079 at 30 % and 3,460 on the dispatch unit. The array holds
every macro in R0, its columns four M5 strap pitches apart and its rows on
cell-row boundaries, so every pin lies on an M4 track midway between two
M5 tracks. The same array shifted by 24 nm, so that an M5 track crosses
each pin, left 5,204 violations on the reorder unit.

Continuous integration
======================

A run of ``.ci/run`` must end within 90 minutes on a machine of two
processors and 24 GiB. ``make ci`` starts lint with the elaboration check,
the unit benches, the top-level tests, the proofs and the mutant rows at
once. They share one lock file per processor (``dv/ci_slots.sh``), served
in the order they are asked for, and each suite starts its longest runs
first, so the processor count changes only the order and overlap of runs.
A job that asks for two slots (a k-induction, or an identical-netlist
mutant row) starts on the first free one. Each top-level test runs once,
in the instrumented build of the reduced configuration or on the
simulator, the mutant rows of the engine and QR benches take the unchanged
bench's outcome from the same run, and proofs of one design share one
model build. No check depends on the number of processors.

The runs that ended are listed in the following table. Each was made in a
clean clone with an empty HOME, the two-processor runs under ``taskset -c
0,1``. Runs before these, on release 1.0 and the early eight-stream trees,
were stopped unfinished on a machine shared with layouts and proofs.

=========================  ==========  =================  ==========================================================
Tree (December 2026)       Processors  Wall time          Result
=========================  ==========  =================  ==========================================================
550ed27 (21st)             not known   2,291 s            passed (CI machine)
1b5f848 (21st)             not known   1,522 s            failed on mutant row 50, whose old text stood on two lines
                                                          after a change of the dispatch unit; since d2b0291 every
                                                          row names the line its text stands on
d2b0291 (21st)             2           5,896 s (98 min)   passed; other jobs ran on the other six processors for its
                                                          first 75 minutes
dfe96ad (21st)             8           1,314 s (22 min)   passed
dfe96ad (21st)             2           5,667 s (94 min)   passed, 267 s over the limit of 5,400 s; the machine was
                                                          otherwise quiet
20b6b62 (21st)             8           1,163 s (19 min)   passed, 8,572 s of processor time
a29f001 (21st)             2           4,233 s (71 min)   passed, 8,292 s of processor time; the machine was
                                                          otherwise quiet
a29f001 (21st)             8           1,361 s (23 min)   passed, 9,413 s of processor time
d8a2746 (22nd)             2           3,279 s (55 min)   failed: the engine bench's reference took the new K field
                                                          of the load for a layout error (fixed in 6a33145), and 15
                                                          mutant rows of the K-best draw had moved lines or no
                                                          killing test recorded yet
bf8df58 (22nd)             8           1,121 s (19 min)   passed; the mutant table gave 82 passed, 2 waived and 1
                                                          open
374ebbd (22nd)             2           3,741 s (62 min)   passed, release 3.0; the mutant table gave 98 passed,
                                                          2 waived and 1 open (row 88, before its proof runner)
bebfa2b (22nd)             2           7,298 s (122 min)  passed, 33 proofs and 99 mutant rows passed, 2 waived;
                                                          over the limit, because the other six processors ran the
                                                          QR layout, three syntheses, simulations and proofs
                                                          throughout
5bae58b (23rd)             2           stopped            stopped after 62 minutes with 10 of 122 coverage-build
                                                          tests, 10 of 35 simulator tests, 13 of 101 mutant rows
                                                          and 6 of 35 proofs done, while a whole-design synthesis
                                                          with 8 threads, its timing and a layout ran beside it
f9ffc2e (23rd)             6           3,017 s (50 min)   passed, 35 proofs, 99 mutant rows passed, 2 waived, 0
                                                          open; a whole-design timing ran beside it for its first
                                                          40 minutes
fbb6901 (23rd)             not known   2,213 s (37 min)   passed (CI machine)
92f20fa (23rd)             2           5,843 s (97 min)   passed, 443 s over the limit of 5,400 s; the machine was
                                                          otherwise quiet; the wall times of its runs add up to
                                                          about 10,300 s besides lint and the coverage build
=========================  ==========  =================  ==========================================================

The all-processor run of a29f001 took 198 s longer than that of 20b6b62,
with 841 s more processor time. Between them only the dispatch checker's
record and the start of two-slot jobs on one slot changed, and which of
them caused the difference was not examined. Nothing else ran on the
machine during either run.

Three changes took the two-processor run under the limit. The reorder
checker of the bench kept its written flags in 4,096 processes, which took
most of the simulator's time in the tests of many cycles
(``throughput_qam4096_4x4`` took 66 s before the change and 18 s after it,
each on two processors of its own). The proofs build each distinct model
once, which saves 8 of 24 builds, one of them of the engine model (about
125 s of processor time) and four of dispatch models (63 to 93 s). A job
of two slots no longer holds one slot while it waits for the second.
