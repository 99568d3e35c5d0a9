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
                                                                  every search ends at its deadline
Throughput, hard mode       same rate, hard output                1,024 vectors per 6,400 cycles, none    ``throughput_qam4096_4x4``
                                                                  erased or missing
Timing                      zero cycles of variation in D and     0 cycles in D and in C over every       ``random_*``, ``timing`` and the target
                            in the cadence                        beat (section 5)                        tests
Accuracy, hard decisions    at least 99.9 % equal to float        100.000 % (20,480 of 20,480) in soft    ``accuracy_qam16_4x4_soft``,
                            exhaustive ML, 20,000 vectors         mode, 99.946 % in hard mode             ``accuracy_qam16_4x4``
Accuracy, LLRs              within 1 LSB of float max-log on      100.000 % (192,365 of 192,365           ``accuracy_qam16_4x4_soft``
                            99 % of unclipped bits                unclipped LLRs)
Graceful limits             BER under the default budget within   ratio 1.000 at 22, 24 and 26 dB         ``graceful_qam64_4x4``
                            1.2x of the unlimited budget,         (section 4)
                            4x4 64-QAM
==========================  ====================================  =====================================  ========================================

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
Erased or missing                     0                    0
Late dispatch, no leaf, late result   0, 0 and 0           0, 0 and 0
Smallest margin (counter)             24 cycles            19 cycles
Beats that differ from the model      0                    0
====================================  ===================  ===================

The block sustains 1,024 vectors per 6,400 cycles in both modes. A soft
search of a 4096-QAM tree takes far more than the hundred passes that each
vector has at this rate, so every soft search is stopped at its deadline and
gives the best leaf and the metrics found by then, as the timing model
intends.

Graceful limits
===============

The test ``graceful_qam64_4x4`` runs two symbols of 1,024 vectors at each of
22, 24 and 26 dB, 4x4 64-QAM, soft mode, with the budget registers at their
reset values (pooled, 102,400 passes per symbol), D = 2,000 and C = 6. A
second reference model runs the same stimulus with the budget policy set to
unlimited, so its searches see the same deadlines. The bit error rate is
that of the LLR signs against the transmitted bits. The results are listed
in the following table.

======  ======================  ======================  =====  ==========================
SNR     BER, default budget     BER, unlimited budget   Ratio  BER, search without a stop
======  ======================  ======================  =====  ==========================
22 dB   0.08675 (4,264 errors)  0.08679 (4,266 errors)  1.000  0.05223
24 dB   0.05479 (2,693 errors)  0.05479 (2,693 errors)  1.000  0.02441
26 dB   0.03617 (1,778 errors)  0.03617 (1,778 errors)  1.000  0.00706
======  ======================  ======================  =====  ==========================

The default pool costs no accuracy, because at this rate the deadlines
stop nearly every soft search before the pool runs out (5,900 deadline
stops and 249 budget stops over 6,144 vectors). The last column shows what
the deadlines cost. A soft search of a 64-QAM tree with a clip of 100 in
LLR units needs more passes than the hundred per vector that 16 engines
give at one symbol per 6,400 cycles, and its bit error rate is 1.7 to 5.1
times that of a search without any stop.

Timing
======

``make test`` prints the deviation of every output beat from
:math:`T_0 + D + nC` and of every step between consecutive beats from C,
over the random tests with the sink always ready. Over 1,370 beats of six
random tests both deviations were 0 cycles. The target tests above showed
no deviation over their 37,888 further beats.

Clock
=====

``make synth`` synthesizes against the ASAP7 slow corner at 1,876 ps, with
the delays at the ports of ``syn/sit.sdc``. The slack of record is the
synthesis estimate printed at the end of each log, which includes wires,
the clock tree and buffers at the ports. Each run also writes its worst
endpoints, the paths behind the estimate and the worst endpoints of each
unit to ``build/synth``. The runs below took place on a machine shared with
other jobs (a load of about 30 on 8 cores), so their run times are upper
figures.

Units alone
-----------

Each unit was synthesized alone with ``make synth SYNTH_UNITS=unit
SYNTH_THREADS=2``, on the tree that carries this document except for the
engine. Its inputs arrive at 30 % of the period, as the constraints set for
the ports of the top. The figures are listed in the following table.

=============  ==========  ========  ===========  ==========  ========  ==========================================
Unit           Slack (ps)  Cells     Registers    Area (um²)  Run time  Latest path
=============  ==========  ========  ===========  ==========  ========  ==========================================
sit_qrd        +20         389,238   65,613       56,925.8    550 s     a half product of the QR row unit
sit_sched      +19         106,803   16,917       26,646.1    143 s     a product of the prepare pipeline
sit_llr        +38         51,065    5,285        6,976.4     62 s      the metric difference of the LLR unit
sit_regs       +5          27,928    8,050        4,775.5     14 s      the divider of the derivation
sit_rot        +5          26,034    4,772        4,039.7     22 s      a product of the rotation unit
sit_reorder    +5          22,036    6,288        7,386.3     30 s      the late check of an input beat
sit_ingress    +14         22,901    6,318        3,401.1     7 s       the apply decision, from its input
sit_chmem      +72         19,842    3,568        135,112.3   24 s      a bank's vector count, from its input
sit_mon        +224        2,479     512          354.3       2 s       the margin minimum, from its input
=============  ==========  ========  ===========  ==========  ========  ==========================================

The engine (``sit_tse``) was not synthesized alone on this tree. Its
figure of the previous release was +19 ps on 222,589 cells.

Whole design
------------

The whole design was synthesized with ``make synth SYNTH_UNITS=sit_top
SYNTH_THREADS=4``, which takes 9 GB of memory. The runs are listed in the
following table, the first on the tree of the previous release.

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
===  ==========  ==========  =========  ==========  ============  ========================================

.. [#n] To the netlist. The unit reports of runs 2 and 3 were stopped.

The design does not meet the clock as a whole. In run 3 every path outside
the engines meets the estimate, the latest by 0.7 ps (a half product of the
QR row unit), and the engine, which synthesis builds apart, meets it by
21 ps. The miss of 114 ps comes from the timing of the whole design, whose
latest path runs inside an engine, from the slot phase register to the
second expand stage (``g_engine[10].u_tse.phase_q[1]`` to
``u_expand.s2[781]``). That register selects every context array of the
node select. The engine was not changed here, so that path stays open.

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

``make gls`` synthesizes the top in the reduced configuration and runs the
top-level test ``identity_hard`` on the netlist in the simulator, in four
states from an unknown start state, with the ASAP7 cell models and without
their timing. The bench's bound property checkers reach into the units and
are left out of this run. The results are listed in the following table.

=====================================  =============================================
Quantity                               Value
=====================================  =============================================
Netlist                                1,063,143 cells, 185,959 registers,
                                       +24 ps by the estimate
Synthesis time                         581 s (4 threads)
Simulation time                        64 s
Test                                   ``identity_hard`` passed, 16 beats equal to
                                       the model
Control outputs after reset            1,421 cycles checked, none unknown
=====================================  =============================================
