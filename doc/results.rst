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
the delays at the ports of ``syn/sit.sdc``. The tool's estimate includes
wires, the clock tree and buffers at the ports. The units were run alone,
one ``make synth SYNTH_UNITS=unit`` each, and the whole design with
``SYNTH_UNITS=sit_top``. The figures are listed in the following table.
The register, monitor, rotation and reorder units were not synthesized
again after the changes of this release.

=============  ==========  ===========  ==============================================
Run            Slack (ps)  Cells        Latest path
=============  ==========  ===========  ==============================================
sit_tse        +19         222,589      a stage-2 product of the engine
sit_llr        +4          47,680       a stage-2 product of the LLR unit
sit_sched      +17         not kept     a product of the prepare pipeline
sit_qrd        +4          not kept     a product of the QR row unit
sit_ingress    +17         not kept     not kept
sit_chmem      +72         not kept     not kept
sit_regs       +4          not kept     the divider of the derivation
sit_top        −141        4,191,758    a product of the QR row unit
=============  ==========  ===========  ==============================================

Every unit meets the clock alone, and the whole design misses it by
141 ps, because the estimate of a design of four million cells adds wire
and buffer delay that the unit runs do not see. The whole-design run took
about three and a half minutes with six threads and 9.4 GB of memory, and a
second run on the same tree gave the same slack, cells and path. Three changes
were made for it: the clip compare of the LLR unit moved to stage 2 (miss
280 ps to 238 ps), the metric difference of the LLR unit was split into
two halves with a borrow select (238 ps to 141 ps), and the products of the
QR row unit were split into halves of their lane operand (176 ps, so that
change was reverted).

Layout
======

``make pnr`` synthesizes each unit again and lays it out with the
OpenROAD flow for ASAP7, from the synthesis netlist to GDS, with the
settings of ``syn/pnr/config.mk`` and the constraints of
``syn/pnr/sit_pnr.sdc``. The conditions are listed in the following table.

==================  ==========================================================
Condition           Value
==================  ==========================================================
Clock               1,876 ps (533 MHz), uncertainty 50 ps for setup and
                    10 ps for hold
Port delays         maximum 30 % of the period, minimum 20 ps, on a virtual
                    clock that follows the clock tree, the reset port from
                    clock tree synthesis on
Corners             WC (slow libraries) and BC (fast libraries), regular
                    threshold voltage, with the one macro library in both
Floorplan           50 % initial utilization (register unit 35 %, reorder
                    unit 30 %, LLR unit 4 %), square core, macros placed by
                    the flow with a 2 um halo
Threads             4 for every tool run, one unit at a time
==================  ==========================================================

A unit passes when no net is left unrouted, the router reports no DRC
violation, the setup slack at WC and the hold slack at BC are not negative
and the equivalence checker proves the routed netlist equal to the RTL. A
proof that runs out of its 30 minutes fails the unit. The units are laid
out alone, so the port delays stand for the neighbouring units.

The QR unit (371,610 cells in synthesis) is listed in a reduced
configuration, as one of its row processors (``sit_qrd_row``), because the
engine at 216,302 cells took 35 minutes of layout on the shared machine and
the whole QR unit would have taken about an hour alone. The row processor
did not synthesize alone, because its tag type parameter defaults to a
single bit that has none of the fields the row reads, and a type parameter
cannot be set from the synthesis command line. The QR unit is therefore not
laid out. The other units are laid out at full size, the engine as one
engine of the sixteen.

The results are listed in the following table. Slacks are in ps, the area
is that of the cells without fillers and taps in square microns, the
utilization is that share of the core in percent, and the run time in
minutes covers synthesis, layout and the proof of the unit. Each row is
the best attempt of its unit.

===========  =======  ==========  =====  ========  =======  ========  =======  =====  ===========  =====  ======
Unit         Cells    Area (um2)  Util.  WC setup  WC hold  BC setup  BC hold  DRC    Equivalence  Min.   Result
===========  =======  ==========  =====  ========  =======  ========  =======  =====  ===========  =====  ======
sit_tse      307,047  37,955      62.3   +80.5     +28.4    +566.8    +7.9     0      no answer    65.5   miss
sit_chmem    48,837   139,646     50.9   +134.3    +51.0    +546.3    +14.3    0      equal        15.2   pass
sit_ingress  29,336   3,981       58.9   +29.2     +37.1    +328.1    +17.6    0      equal        4.8    pass
sit_rot      31,136   4,480       55.6   +132.1    +36.8    +861.8    +14.3    0      equal        5.8    pass
sit_regs     43,404   6,052       44.4   +195.4    +24.6    +732.7    +15.0    0      equal        4.8    pass
sit_mon      3,183    408         58.8   +335.4    +18.5    +777.2    +28.8    0      equal        5.9    pass
sit_reorder  n/a      n/a         n/a    n/a       n/a      n/a       n/a      1,029  not run      6.7    miss
sit_llr      83,179   9,547       5.5    +151.2    +43.6    +580.6    +17.9    0      equal        10.1   pass
sit_qrd_row  n/a      n/a         n/a    n/a       n/a      n/a       n/a      n/a    not run      n/a    miss
sit_sched    n/a      n/a         n/a    n/a       n/a      n/a       n/a      n/a    not run      n/a    not run
===========  =======  ==========  =====  ========  =======  ========  =======  =====  ===========  =====  ======

Six units pass: the channel memory, ingress, rotation, register, LLR and
monitor units meet setup at WC and hold at BC, route without a DRC
violation and are proved equal to their RTL. The register and LLR units
passed on their second attempts. Their first stopped at pin placement,
with 4,607 port bits on the edge of a die at 50 % utilization (room for
4,184) and 15,921 (room for 5,028). The LLR unit is pin-bound, so its core
is about 420 um square for 9,547 um2 of cells. The misses are listed in
the following table.

=============  ================================================================
Unit           Miss
=============  ================================================================
sit_tse        Timing and routing close, but the equivalence checker gave no
               answer within its 30 minutes (exit 2). This run still had
               50 ps of hold uncertainty, which added 49,459 hold buffers
               (307,047 cells, 216,302 in synthesis). One attempt.
sit_reorder    First attempt at 50 % utilization: the router left 1,029 DRC
               violations and unrouted nets, so the flow stopped before
               sign-off. Second attempt at 30 %: 2,079 violations, nearly
               all spacing, end-of-line and shorts on M4, and extraction
               refused the layout, so no slack was reported.
sit_qrd_row    Synthesis refused the row processor alone (see above).
sit_sched      Not laid out, because the run was stopped for the deadline of
               this release.
=============  ================================================================

No single ``make pnr`` covered all ten units. The engine ran first, and the
other units in later calls of ``make pnr`` with ``PNR_UNITS`` set, after the
hold uncertainty was changed from 50 ps to 10 ps. The run times were
measured while the machine ran several other jobs, and that of the monitor
includes about a minute of waiting for free memory. The attempts listed
took about 127 minutes together, of which the engine took 66 (35 of layout
and 30 for the proof without an answer), so the budget of well under an
hour is not met.
