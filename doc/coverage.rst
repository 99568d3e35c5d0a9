=====================================
Situla-SD Code Coverage
=====================================

.. sectnum::
   :depth: 2

Method
======

Line and branch coverage of the RTL is measured on the top-level testbench,
built by Verilator with ``--coverage-line`` and ``--coverage-user`` in each
configuration that the selected tests name (small and full). Every selected
test of the top-level list and of the coverage known-failure list runs into
its own database, except four long tests listed with their reasons in
``dv/coverage/skipped.list``. The two accuracy targets
(``accuracy_qam16_4x4`` and ``accuracy_qam16_4x4_soft``) repeat paths of
the shorter full-configuration tests on 20,480 vectors, the eight-stream
accuracy check (``eight_qpsk_accuracy``) searches 4,096 vectors of 8x8
QPSK without a limit, and the index wrap test (``rev4_index_wrap``) runs
about eight million cycles. All four run on the simulator in ``make test``.
Only the databases of passing tests are summed, so a failing test adds
nothing to the figures.

The tests of ``dv/coverage/full.list`` are added to every run, for the
cover bins that only the full configuration holds. They run on the
simulator of ``make test``, which writes no coverage database, so the
testbench prints the bins of its lane group into the log (a ``cover
group`` line at the start and a ``cover bin`` line at the first hit of
each bin), and the report counts one hit per test that printed it. These
tests add no line or branch point. The lanes test of that list
(``cov_noisy@kbest_lanes``) sends 8x8 64-QAM and 4x4 16-QAM K-best symbols
at the shortest cadence of three lanes (6 cycles), so that every lane takes
loads in turn.

``make coverage`` runs ``dv/coverage/run.sh``. It runs the tests through the
same runner as ``make test`` (``dv/run_tests.sh``) in its coverage mode,
counts every build as one check, sums the databases of the passing tests and
runs the report (``dv/coverage/report.py``). The variables of the run are
listed in the following table.

===================  ==========================================================
Variable             Effect
===================  ==========================================================
``JOBS``             tests run at once, as for ``make test``
``BUILD_JOBS``       compiler threads of each build, as for ``make test``
``REUSE_BUILD``      1 runs the tests on the builds of the previous run
``COVERAGE_CONFIG``  small or full keeps only the listed tests of that
                     configuration when no test is named
``COVERAGE_BUILD``   build folder, ``build/coverage`` by default
``COVERAGE_FULL``    0 leaves out the tests of the full list
===================  ==========================================================

Named tests can be run alone, as in
``COVERAGE_FULL=0 bash dv/coverage/run.sh identity_hard random_basic``.

Continuous integration runs the coverage build of the reduced configuration
with every reduced-configuration test but the skipped ones, together with
the simulator run of the full list, and its report decides the coverage
checks. The other full-configuration tests run there on the simulator. The
instrumented full configuration of the eight-stream build (sixteen engines
of sixteen levels) was still compiling after 45 minutes on six processors,
longer than all the tests it would run. A Verilator build of the full
configuration whose design carried no line coverage was tried for the lane
bins on two processors. It wrote 349 MB of C++, three times the reduced
build, and had run for 233 s when its compile stopped on a full disk, so
it was not finished and was left out for the simulator run. On
release 1.0 the reduced configuration alone gave the same line and branch
figures within 0.1 % and the same missed bins as both configurations
together.

The measured points are defined in the following table.

=============  =============================================================
Figure         Definition
=============  =============================================================
line           source line inside a statement block that Verilator
               instruments; a line is hit when every block spanning it
               was entered at least once
branch         one arm of an if, a case item or a conditional operator;
               both arms of every decision are counted
cover point    one bin of a covergroup of the testbench
               (``dv/tb/sit_tb_coverage.svh``)
=============  =============================================================

A unit is one file under ``rtl/``. Points of one source location are summed
over every instance of one parameter set, so a line of the tree search
engine counts once, not once per engine. A module built with several
parameter sets (the K-best stages and fill units, the QR rows) counts each
set apart, because the coverage tool gives each set a page of its own. The
memory macro models and the testbench are not counted. Cover point bins are
read from the per-test databases and summed by the report, because the
merge of the coverage tool folds every bin of one coverpoint into a single
point.

The K-best RTL is reported apart as well as in the whole. It holds every
line of the K-best units (``sit_kbest*.sv``) and the lines of the dispatch,
input, LLR and register units (``sit_sched``, ``sit_sched_prepare``,
``sit_ingress``, ``sit_llr`` and ``sit_regs``) that were added or changed
since commit 002490c, the last before the K-best mode, with changes of
white space alone left out. A branch point belongs to it when its decision
line does. The line map (``dv/coverage/new_rtl.txt``) is written by
``dv/coverage/new_rtl.py`` and holds the SHA-256 of each mapped shared
unit. The report fails when a mapped unit has changed since, so the map
must be written again after every edit of those units.

Cover points
============

The covergroups are sampled by the scoreboard from the port traffic that it
already checks against the reference model. They are listed in the
following table.

===================  ==========================================  ====
Covergroup           Sampled at                                  Bins
===================  ==========================================  ====
``cg_beat``          every output beat, when first shown         16
``cg_symbol``        every used stream of a symbol the bench     119
                     built, at its first shown beat
``cg_output``        every shown beat of a symbol the bench      12
                     built
``cg_upload``        every channel matrix whose columns arrived  10
                     in order
``cg_commit``        every read of COMMIT_STATUS                 19
``cg_kbest_symbol``  every K-best symbol the bench built, at     5
                     its first shown beat
``cg_kbest_beat``    every shown beat of a K-best symbol the     6
                     bench built
``cg_mode_change``   every symbol start at which the applied     2
                     policy changes between K-best and a
                     depth-first policy
``cg_lane_one``      every K-best beat shown without an          1
                     erasure, reduced configuration
``cg_lane_three``    the same, full configuration                3
===================  ==========================================  ====

The points of each covergroup are listed in the following table.

=========================  ==================================================
Point                      Bins
=========================  ==================================================
``cg_beat``, six flags     erasure, missing, early_stop, prev_dropped, tlast
                           and a held beat, each 0 and 1
``cg_beat.x_flags``        erasure crossed with early_stop
``cg_symbol.cp_streams``   stream count 1 to 8
``cg_symbol``, others      antenna count 1 to 8, modulation 0 to 6, budget
                           policy 0 to 3, and soft and MMSE, each 0 and 1
``cg_symbol.x_shape``      stream count 1 to 4 crossed with modulation 0 to 6
``x_wide_shape``           stream count 5 to 8 crossed with modulation 0 to 3
``x_streams_soft``         stream count 1 to 8 crossed with soft
``x_streams_mmse``         stream count 1 to 8 crossed with MMSE
``cg_output.x_layout``     12 or 6 bytes per stream, crossed with soft, on
                           beats that are not erased
``cg_output.cp_bank``      bank state, see below
``cg_upload.cp_columns``   4 or 8 columns
``cg_upload.cp_streams``   stream count 1 to 8 of the upload
``cg_commit.cp_code``      status code 0 to 12
``cp_wide_code``           codes OK, SHAPE, MODULATION, NOISE, BUDGET and
                           WIDE_MOD after a commit of five to eight streams
``cg_kbest_symbol.cp_k``   K of 1, 2 to 4, 5 to 8, 9 to 15 and 16
``cg_kbest_beat``          12 or 6 bytes per stream on beats that are not
                           erased, and the outcome: detected, erased, erased
                           after a change of shape, and erased as missing
``cg_mode_change``         to K-best and to depth-first
``cp_lane``                lane 0 in the reduced configuration, lanes 0 to 2
                           in the full one
=========================  ==================================================

The coverpoints that feed a cross hold bins of their own, such as the
narrow and wide stream counts and the wide modulations of the two shape
crosses, and the layout and soft points of ``x_layout``.

Verilator names the bins of an array bin by position, so ``count[0]``
of ``cp_streams`` is one stream and ``count[0]`` of ``cp_wide_streams`` is
five streams.

The cover points required of the K-best mode are the bins in the following
table.

==============================  ==============================================
Requirement                     Bins
==============================  ==============================================
K from 1 to 16                  ``cg_kbest_symbol.cp_k``, five bins
every lane                      ``cg_lane_one`` lane 0 (reduced build) and
                                ``cg_lane_three`` lanes 0 to 2 (full build)
both byte layouts               ``cg_kbest_beat.cp_layout`` narrow and wide
mode changes, both directions   ``cg_mode_change`` to_kbest and
                                to_depth_first
K-best erasures                 ``cg_kbest_beat.cp_outcome`` erased,
                                erased_shape and missing
commit codes 11 and 12          ``cg_commit.cp_code`` kbest_k and kbest_rate
==============================  ==============================================

The bank state tells why a beat was or was not erased. Its bins are
defined in the following table.

=========================  ===================================================
Bin                        Beat
=========================  ===================================================
detected                   not erased
erased                     erased, and the active bank at the symbol's
                           admission holds an upload of the symbol's stream
                           and antenna counts, or no upload
erased_other_streams       erased, and that upload has another stream count
erased_other_antennas      erased, and that upload has the symbol's stream
                           count and another antenna count
=========================  ===================================================

The testbench follows the bank shapes from the ports. It takes the stream
and antenna counts of CFG at each accepted commit and flips the active bank
when a descriptor with a new channel applies to an admitted symbol. A
column 0 beat with the first marker gives that shape to the bank that is
not active only when no upload has started there since the last flip,
because every later upload is discarded with a bank error until the next
flip. The two shape-mismatch bins were checked against the tests that hit
them (Results).

An upload takes the stream count of the last accepted commit, and its
matrices have four columns up to four streams and eight above. A matrix is
counted when its last column has followed columns 0 to C − 1 in order.

The lane of a K-best result cannot be seen at the ports, so the testbench
rebuilds it from the dispatch rule. A vector is loaded at its K-best
dispatch time into the lowest lane that took no load in the 15 cycles
before, and every beat shown without an erasure was loaded. Only the group
of the build's lane count is constructed, so the reduced build holds no
bin of lanes 1 and 2, and those bins come from the simulator run of the
full list.

Pass rule
=========

``make coverage`` passes when every test and every build passes, the line
and branch figures of the whole RTL and of the K-best RTL are each at least
90 % after the exclusions, and every cover point bin is hit or listed as
missed with its reason. The exclusion file (``dv/coverage/exclusions.txt``)
holds both kinds of entry, each with its reason. An exclusion that no
longer matches a point fails the run, and so does a K-best line map that no
longer matches its units.

Builds
======

Functions are split at 300 statements (``--output-split-cfuncs``), because
the settle function takes over half an hour to compile in one piece. The
constructors and the coverage set-up run once and are compiled without
optimization (``OPT_SLOW=-O0``), and the evaluation code with ``-O1``.

The instrumented reduced configuration of commit 876aa9a holds 121.0 MB
of generated C++ in 784 files. The run of the Results section was pinned
to two processors (``taskset -c 0,1``) on a machine loaded by other jobs,
with a load average of about 20 on eight processors. Generation and
compilation took 409 s of wall time with two build threads, and the whole
run (model library, build, 110 tests two at a time, the full list on the
simulator, merge and report) took 886 s. The simulator run of the full
list took 26 s, and the two new tests of the reduced configuration took 3
and 15 s. The same run with one job and one build thread on commit
a35d6d3, without the full list, took 817 s.

Earlier builds of release 1.0 compiled every file with ``-O2``, and every
test of the full configuration then ended in a crash of the simulation
(exit status 139) before its result line. With the present build options
the full-configuration tests passed on release 1.0 with the default 8 MB
stack. The crash was not reproduced, so whether the build options or a
later change removed it is not known.

Results
=======

The figures below were measured on commit 876aa9a by
``COVERAGE_CONFIG=small make coverage``, the selection that the coverage
suite of ``make ci`` makes, with ``JOBS=2`` and ``BUILD_JOBS=2``. The run
held the 110 tests of the reduced configuration outside the skip list and
the test of the full list (``cov_noisy@kbest_lanes``) on the simulator.
All 111 tests passed and were counted, and the report passed its 14
checks. A run on commit a35d6d3 with ``COVERAGE_FULL=0``, one job and one
build thread gave the same line, branch and reduced-build bin figures.

The line and branch figures per unit are given in the following table.
The one-read one-write RAM wrapper has a row for its register-file form,
which the record store of K-best stage 0 takes. The single-port wrapper
and the K-best top unit (``sit_kbest``) have no line or branch point of
their own, and the top (``sit_top``) has the lines of its per-engine load
copies.

======================  =====  =====  ======  ========  =====  ========
Unit                    Lines  Hit    Line %  Branches  Hit    Branch %
======================  =====  =====  ======  ========  =====  ========
sit_fifo                9      9      100.0   72        72     100.0
sit_ram_1r1w            1      1      100.0   4         4      100.0
sit_rst_sync            1      1      100.0   2         2      100.0
sit_chmem               26     26     100.0   36        36     100.0
sit_ingress             89     89     100.0   72        72     100.0
sit_ingress_chan        36     36     100.0   50        50     100.0
sit_kbest_child         68     68     100.0   44        42     95.5
sit_kbest_fill          82     82     100.0   403       373    92.6
sit_kbest_lane          71     71     100.0   48        47     97.9
sit_kbest_leaf          94     94     100.0   67        67     100.0
sit_kbest_stage         133    133    100.0   608       592    97.4
sit_llr                 180    180    100.0   68        68     100.0
sit_mon                 29     29     100.0   6         6      100.0
sit_qrd                 113    113    100.0   128       122    95.3
sit_qrd_row             126    124    98.4    576       531    92.2
sit_qrd_rsqrt_rom       387    387    100.0   0         0      100.0
sit_qrd_sort            32     32     100.0   24        24     100.0
sit_regs                181    181    100.0   42        42     100.0
sit_regs_derive         24     24     100.0   22        22     100.0
sit_regs_div            7      7      100.0   4         4      100.0
sit_regs_sqrt           9      9      100.0   4         4      100.0
sit_reorder             81     81     100.0   58        58     100.0
sit_rot                 66     66     100.0   24        20     83.3
sit_sched               115    115    100.0   82        82     100.0
sit_sched_prepare       85     85     100.0   48        46     95.8
sit_top                 5      5      100.0   0         0      100.0
sit_tse                 149    149    100.0   55        55     100.0
sit_tse_ctrl            46     46     100.0   38        37     97.4
sit_tse_expand          246    241    98.0    76        72     94.7
sit_tse_store           37     37     100.0   410       408    99.5
sit_tse_thresh          83     83     100.0   52        52     100.0
total                   2611   2604   99.7    3123      3010   96.4
======================  =====  =====  ======  ========  =====  ========

Both totals are above the 90 % target. The figures of the K-best RTL are
given in the following table, with the shared units reduced to their
K-best lines. The K-best lines of the LLR unit hold no point.

====================================  =====  =====  ======  ========  =====  ========
Unit                                  Lines  Hit    Line %  Branches  Hit    Branch %
====================================  =====  =====  ======  ========  =====  ========
sit_ingress, K-best lines             9      9      100.0   8         8      100.0
sit_kbest_child                       68     68     100.0   44        42     95.5
sit_kbest_fill                        82     82     100.0   403       373    92.6
sit_kbest_lane                        71     71     100.0   48        47     97.9
sit_kbest_leaf                        94     94     100.0   67        67     100.0
sit_kbest_stage                       133    133    100.0   608       592    97.4
sit_regs, K-best lines                11     11     100.0   0         0      100.0
sit_sched, K-best lines               6      6      100.0   6         6      100.0
sit_sched_prepare, K-best lines       1      1      100.0   2         2      100.0
total                                 475    475    100.0   1186      1137   95.9
====================================  =====  =====  ======  ========  =====  ========

Both K-best totals are above the 90 % target. The run missed 113 branch
points and 7 source lines, and the miss list (``misses.txt`` in the build
folder) of this run was read in full for the tables below. The line
numbers are those of commit 876aa9a.

The generated model of this build was searched for the increment of every
missed point, and 102 branch points and 5 line points have none in any
instance. They are the arms of an if that returns from a function and the
items of a small case statement in a function, so they read zero whatever
the stimulus. They are listed in the following table.

===================================  ======  =============================
Location                             Points  Function
===================================  ======  =============================
sit_kbest_child, line 56             2       PED saturation of ped_of,
                                             root and child copies
sit_kbest_stage, line 130            16      PED saturation of ped_of,
                                             sixteen stages
sit_kbest_fill, lines 313 and 318    30      in-range returns of
                                             saturate_z and saturate_c,
                                             fifteen fill units
sit_kbest_lane, line 69              1       pair_of below four streams
sit_qrd, lines 83 to 99              5       saturation of Q^H, R and
                                             diagonal entries
sit_qrd, line 106                    1       pair_index of columns 4 to 7
sit_qrd_row, lines 112 to 121        32      sat_cs and sat_lane clamps,
                                             eight rows
sit_qrd_row, line 132                8       state_entry of a wide
                                             context, eight rows
sit_rot, line 77                     1       in-range return of the
                                             saturation
sit_sched_prepare, lines 84 and 85   2       clamps of round_sat
sit_tse_expand, line 114             1       pair_of below four streams
sit_tse_expand, lines 120 to 142     3       in-range returns of
                                             saturate_z and saturate_c,
                                             and the PED saturation
sit_tse_expand, lines 534 to 538     5       case items (lines)
===================================  ======  =============================

The paths of pair_of, pair_index and state_entry, and the in-range returns
of the rotation, of saturate_z and saturate_c in the engine and in the
fill units, are taken by every detection of their kind, which the
reference model checks, so their zero is the missing counter alone.
Whether the saturation arms of this table are reached is not measured.
These points stay in the figures as missed and have no exclusion, because
they are not known to be unreachable. The 49 points of the K-best units
are all of the K-best RTL's missed points.

Eleven branch points and 2 source lines have counters that no test
reached. They are listed in the following table.

===================================  ======  =============================
Location                             Points  Arm
===================================  ======  =============================
sit_qrd_row, line 275                5       else arm of a negative
                                             normalizing shift
sit_qrd_row, lines 361 and 364       2       lines of the saturated root
                                     lines   and reciprocal
sit_rot, lines 77 and 78             3       saturation of a rotated
                                             sample
sit_tse_ctrl, line 161               1       saturation of the pass
                                             counter
sit_tse_store, line 176              1       if arm of the root read
sit_tse_store, line 189              1       then arm of the own-row read
                                             of the leaf store
===================================  ======  =============================

None of them is in the K-best RTL, and their reach was not worked out. The
own-row read of the leaf store (line 189) was reached in the run on
dfe96ad only by ``random_init``, from its random start state before the
first reset. That state is drawn for every register of the bench in turn,
so the change of the reorder checker's registers in 20b6b62 gave another
draw, which no longer reaches it.

Two points of the new RTL that earlier runs left unreached are hit by
tests of their own, each run as a variant of a listed coverage test with
``+COVER_CASE`` naming the case. Their stimulus is derived in the
following table from the interface specification, and every beat is
checked against the reference model.

===========================  =================================  ===========================
Point                        Test                               Stimulus
===========================  =================================  ===========================
sit_kbest_child, lines 203   ``cov_degenerate@kbest_root``      8x8 16-QAM K-best symbols
to 208, move up and move                                        on diagonal channels of 64
down of the start point,                                        gains, every received
root copy                                                       sample swept in 13 steps
                                                                of two codes across ±2 g,
                                                                the decision boundaries
                                                                of the top level
sit_qrd, line 618, then arm  ``cov_upload_drained@token_head``  uploads ended by a
of an end token loaded as                                       discarded last matrix and
the new head                                                    by a new first marker,
                                                                each 600 cycles after the
                                                                upload's last complete
                                                                matrix
===========================  =================================  ===========================

The center of the top level is its residual times the rounded reciprocal of
the PED scale, rounded to ten fraction bits (Dispatch, section Prepare
arithmetic). Within that error of a decision boundary the start point of
the center lies across the boundary from the residual, and the one-step
correction (Tree search, section Enumeration, step 2) moves it. The root
copy moved the start point up 1,184 times and down 2,049 times in this
test. An end token becomes the head of the QR unit's result queue when
every earlier result has left it (Sorted MMSE QR decomposition, section
Timing), which the quiet gap ensures. The test hit the then arm twice.

The lowest fill unit (stage 1, the lower level of stream 7) has no stream
above it, and in the fill units of odd stages the level is the I axis of
its stream, so no coefficient is negated. The points that these constants
fix have no increment in the generated model of those units, and they
are excluded for those instances alone (Exclusions).

In the other fill units, the loop bodies of lines 221 to 223, 269 to 280,
291 and 292 and the arms at lines 279 and 281 have their increments in
the settle code of the generated model only, so they count one hit per
loop iteration at the start of every test, whatever its traffic. The outputs of those loops are the children residuals and
centers, which every K-best detection feeds into the results that the
reference model checks.

Of the 193 cover point bins, 192 were hit. The bins per covergroup
are given in the following table.

===================  =====  ====
Covergroup           Bins   Hit
===================  =====  ====
``cg_beat``          16     15
``cg_symbol``        119    119
``cg_output``        12     12
``cg_upload``        10     10
``cg_commit``        19     19
``cg_kbest_symbol``  5      5
``cg_kbest_beat``    6      6
``cg_mode_change``   2      2
``cg_lane_one``      1      1
``cg_lane_three``    3      3
total                193    192
===================  =====  ====

The missed bin is ``x_flags`` 1 and 1, a beat with both erasure and
early_stop, which the error table of the interface specification never
gives. It keeps its entry in the exclusion file.

The K-best bins were hit by the tests in the following table, with the
number of samples.

KBEST_===================  =====  ====
Covergroup           Bins   Hit
===================  =====  ====
``cg_beat``          16     15
``cg_symbol``        119    119
``cg_output``        12     12
``cg_upload``        10     10
``cg_commit``        19     19
``cg_kbest_symbol``  5      5
``cg_kbest_beat``    6      6
``cg_mode_change``   2      2
``cg_lane_one``      1      1
``cg_lane_three``    3      3
total                193    192
===================  =====  ====

The bank-state bins were hit as listed in the following table. The
shape-mismatch bins come from the tests that expect those erasures.

=========================  ======  ============================================
Bin                        Hits    Tests
=========================  ======  ============================================
detected                   12,908  104 tests
erased                     937     28 tests with incomplete banks, invalid
                                   subcarriers, late vectors or deadlines
erased_other_streams       840     ``cov_refused_shape``,
                                   ``eight_shape_mismatch``,
                                   ``erasure_rate_c4`` to ``erasure_rate_c6``,
                                   ``kbest_shape``
erased_other_antennas      40      ``cov_refused_shape``,
                                   ``eight_shape_mismatch``, ``kbest_shape``
=========================  ======  ============================================

Every bin of both configurations is hit or listed, so continuous
integration misses no bin. ``kbest_mode_change`` runs in the full
configuration on the simulator only and adds no bin.

Exclusions
==========

Every exclusion is listed with its reason in the exclusion file. An entry
whose file is written as file:PATTERN takes the points of the instances
whose path matches the regular expression alone, for a module whose
parameters fix a point in some of its instances. The line and branch
exclusions are summarized in the following table.

================================  =======  ===================================
Location                          Points   Reason
================================  =======  ===================================
sit_tse, bits_in_range            2        helper of the load assertions,
                                           not built for synthesis
sit_tse, wide_bits_in_range,      6        helpers of the deep load, radius
keys_within, oldest_busy                   and yield assertions, not built for
                                           synthesis, whose false return only
                                           a failing assertion takes
sit_tse, context slot select      1        the else arm of a slot at or above
                                           the context count, which no top-
                                           level configuration builds
sit_qrd, pair_index               3        case items of a small function that
                                           Verilator turns into a lookup table
                                           without counters
sit_kbest_leaf, path_within       1        false return of the helper of the
                                           leaf level assertion, not built for
                                           synthesis, which only a failing
                                           assertion takes
sit_kbest_fill, stage 1,          4 lines  stage 1 has no stream above its
lines 221 to 223, 269 to 280,              level, so these loops run no
291, 292 and 337 to 339                    iteration
sit_kbest_fill, stage 1,          9        arms inside those loops, and the
lines 279 to 319                           saturation of a sum that holds
                                           the residual or the center alone
sit_kbest_fill, stage 1 and the   8        an odd stage works on the I axis
other odd stages, line 281                 of its stream, so no coefficient
                                           is negated
================================  =======  ===================================

For the pair_index row the generated model of the small configuration of
release 1.0 was searched for the counters of these items, and none is
incremented. The models of commits 142257b, 4225277 and of this run have
none either, and the path_within arm has no counter there. The fill points
of stage 1 and the negation of the odd stages have no increment in the
model of this run.

Lanes 1 and 2 of the reduced build need no entry, because that build has
neither their cover bins nor branches of their own. The lanes are built by
a generate loop from one module, and the lane select of the dispatch unit
is a loop whose points are summed over the lanes.

Known issues
============

The following issues were open when the figures were measured.

* The instrumented build of the full configuration has not been run to its
  end on the eight-stream tree or with the K-best lanes, so its line and
  branch figures are not measured. Its tests run on the simulator, and the
  tests of the full list add their cover bins from a build whose design is
  not instrumented.
* The four tests of the skip list do not count towards the figures.
* 102 branch points and 5 line points of the RTL, 49 branch points of them
  in the K-best units, have no increment in the generated model (Results).
  They count as missed, and whether their saturation arms are reached is
  not measured.
* Some loop bodies of the K-best fill units count hits from the settle
  code alone (Results), so their line figures do not show that traffic
  reached them.
* The new coverage tests run as variants of listed coverage tests
  (``+COVER_CASE``), because the test names of the test package select
  only the earlier coverage tests by name.
* The K-best line map must be written again after every edit of a mapped
  shared unit, or the report fails.
