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
===================  ==========================================================

Named tests can be run alone, as in
``bash dv/coverage/run.sh identity_hard random_basic``.

Continuous integration runs the coverage build of the reduced configuration
only, with every reduced-configuration test but the skipped ones, and its
report decides the coverage checks. The full-configuration tests run there
on the simulator. The instrumented full configuration of the eight-stream
build (sixteen engines of sixteen levels) was still compiling after 45
minutes on six processors, longer than all the tests it would run. On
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
over every instance, so a line of the tree search engine counts once, not
once per engine. The memory macro models and the testbench are not counted.
Cover point bins are read from the per-test databases and summed by the
report, because the merge of the coverage tool folds every bin of one
coverpoint into a single point.

Cover points
============

The covergroups are sampled by the scoreboard from the port traffic that it
already checks against the reference model. They are listed in the
following table.

=============  ================================================  ====
Covergroup     Sampled at                                        Bins
=============  ================================================  ====
``cg_beat``    every output beat, when first shown               16
``cg_symbol``  every used stream of a symbol the bench built,    118
               at its first shown beat
``cg_output``  every shown beat of a symbol the bench built      12
``cg_upload``  every channel matrix whose columns arrived in     10
               order
``cg_commit``  every read of COMMIT_STATUS                       17
=============  ================================================  ====

The points of each covergroup are listed in the following table.

=========================  ==================================================
Point                      Bins
=========================  ==================================================
``cg_beat``, six flags     erasure, missing, early_stop, prev_dropped, tlast
                           and a held beat, each 0 and 1
``cg_beat.x_flags``        erasure crossed with early_stop
``cg_symbol.cp_streams``   stream count 1 to 8
``cg_symbol``, others      antenna count 1 to 8, modulation 0 to 6, budget
                           policy 0 to 2, and soft and MMSE, each 0 and 1
``cg_symbol.x_shape``      stream count 1 to 4 crossed with modulation 0 to 6
``x_wide_shape``           stream count 5 to 8 crossed with modulation 0 to 3
``x_streams_soft``         stream count 1 to 8 crossed with soft
``x_streams_mmse``         stream count 1 to 8 crossed with MMSE
``cg_output.x_layout``     12 or 6 bytes per stream, crossed with soft, on
                           beats that are not erased
``cg_output.cp_bank``      bank state, see below
``cg_upload.cp_columns``   4 or 8 columns
``cg_upload.cp_streams``   stream count 1 to 8 of the upload
``cg_commit.cp_code``      status code 0 to 10
``cp_wide_code``           codes OK, SHAPE, MODULATION, NOISE, BUDGET and
                           WIDE_MOD after a commit of five to eight streams
=========================  ==================================================

The coverpoints that feed a cross hold bins of their own, such as the
narrow and wide stream counts and the wide modulations of the two shape
crosses, and the layout and soft points of ``x_layout``.

Verilator names the bins of an array bin by position, so ``count[0]``
of ``cp_streams`` is one stream and ``count[0]`` of ``cp_wide_streams`` is
five streams.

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

Pass rule
=========

``make coverage`` passes when every test and every build passes, the line
and branch figures of the RTL are each at least 90 % after the exclusions,
and every cover point bin is hit or listed as missed with its reason. The
exclusion file (``dv/coverage/exclusions.txt``) holds both kinds of entry,
each with its reason. An exclusion that no longer matches a point fails the
run.

Builds
======

Functions are split at 300 statements (``--output-split-cfuncs``), because
the settle function takes over half an hour to compile in one piece. The
constructors and the coverage set-up run once and are compiled without
optimization (``OPT_SLOW=-O0``), and the evaluation code with ``-O2``. The
instrumented reduced configuration of the eight-stream tree holds 141.5 MB
of generated C++ in 549 files, which compiled in 1,189 s with two threads
on the loaded machine of the run below.

Earlier builds of release 1.0 compiled every file with ``-O2``, and every
test of the full configuration then ended in a crash of the simulation
(exit status 139) before its result line. With the present build options
the full-configuration tests passed on release 1.0 with the default 8 MB
stack. The crash was not reproduced, so whether the build options or a
later change removed it is not known.

Results
=======

The figures below were measured in the all-processor run of continuous
integration on commit 20b6b62 (README, Continuous integration time), which
runs the 94 tests of the reduced configuration in the instrumented build,
the selection that ``COVERAGE_CONFIG=small make coverage`` makes. All 94
tests passed and were counted, and the report passed its seven checks. The
tests of the full configuration were not run in this build. The RAM
wrappers have no line or branch of their own since their single-row read
select was dropped, so they have no row.

The line and branch figures per unit are given in the following table.

======================  =====  =====  ======  ========  =====  ========
Unit                    Lines  Hit    Line %  Branches  Hit    Branch %
======================  =====  =====  ======  ========  =====  ========
sit_fifo                9      9      100.0   72        72     100.0
sit_rst_sync            1      1      100.0   2         2      100.0
sit_chmem               26     26     100.0   36        36     100.0
sit_ingress             80     80     100.0   64        64     100.0
sit_ingress_chan        36     36     100.0   50        50     100.0
sit_llr                 180    180    100.0   68        68     100.0
sit_mon                 29     29     100.0   6         6      100.0
sit_qrd                 81     81     100.0   114       108    94.7
sit_qrd_row             95     93     97.9    592       547    92.4
sit_qrd_rsqrt_rom       387    387    100.0   0         0      100.0
sit_qrd_sort            32     32     100.0   24        24     100.0
sit_regs                172    172    100.0   42        42     100.0
sit_regs_derive         24     24     100.0   22        22     100.0
sit_regs_div            7      7      100.0   4         4      100.0
sit_regs_sqrt           9      9      100.0   4         4      100.0
sit_reorder             81     81     100.0   58        58     100.0
sit_rot                 66     66     100.0   24        20     83.3
sit_sched               109    109    100.0   76        76     100.0
sit_sched_prepare       84     84     100.0   46        44     95.7
sit_tse                 149    149    100.0   55        55     100.0
sit_tse_ctrl            46     46     100.0   38        37     97.4
sit_tse_expand          246    241    98.0    76        72     94.7
sit_tse_store           37     37     100.0   410       408    99.5
sit_tse_thresh          83     83     100.0   52        52     100.0
total                   2069   2062   99.7    1935      1871   96.7
======================  =====  =====  ======  ========  =====  ========

Both totals are above the 90 % target. The run missed 63 branch points
and 7 lines, as many as an earlier run at commit 7fc1f7e, whose miss list
(``misses.txt`` in the build folder) was read for the two tables below. The
miss list of the later run was not read again, and the line numbers are
those of commit 7fc1f7e. None of them is excluded. The generated model of the
build was then searched for the increment of each missed point, and 53
branch points and 5 lines have none. These are the arms of an if that
returns from a function and the items of a small case statement in a
function, so they read zero whatever the stimulus. They are listed in the
following table.

===================================  ======  =============================
Location                             Points  Function
===================================  ======  =============================
sit_qrd, lines 83 to 99              5       saturation of Q^H, R and
                                             diagonal entries
sit_qrd, line 106                    1       pair_index of columns 4 to 7
sit_qrd_row, lines 93 to 102         32      sat_cs and sat_lane clamps,
                                             eight rows
sit_qrd_row, line 113                8       state_entry of a wide
                                             context, eight rows
sit_rot, line 77                     1       in-range return of the
                                             saturation
sit_sched_prepare, lines 81 and 82   2       clamps of the search start
sit_tse_expand, line 114             1       pair_of below four streams
sit_tse_expand, lines 120 to 142     3       in-range returns of
                                             saturate_z and saturate_c,
                                             and the PED saturation
sit_tse_expand, lines 534 to 538     5       case items (lines)
===================================  ======  =============================

The paths of pair_index, state_entry and pair_of, and the in-range returns
of the rotation and of saturate_z and saturate_c, are taken by every
eight-stream or four-stream detection, which the reference model checks,
so their zero is the missing counter alone. Whether the saturation arms of
this table are reached is not measured.

The other 11 branch points and 2 lines have counters that no test reached.
They are listed in the following table.

===================================  ======  =============================
Location                             Points  Arm
===================================  ======  =============================
sit_qrd_row, line 197                5       else arm of a negative
                                             normalizing shift
sit_qrd_row, lines 259 and 262       2       lines of the saturated root
                                             and reciprocal
sit_rot, lines 77 and 78             3       saturation of a rotated
                                             sample
sit_tse_ctrl, line 161               1       saturation of the pass
                                             counter
sit_tse_store, line 176              1       if arm of the root read
sit_tse_store, line 189              1       then arm of the own-row read
                                             of the leaf store
===================================  ======  =============================

The own-row read of the leaf store (line 189) was reached in the run on
dfe96ad only by ``random_init``, from its random start state before the
first reset. That state is drawn for every register of the bench in turn,
so the change of the reorder checker's registers in 20b6b62 gave another
draw, which no longer reaches it.

Of the 173 cover point bins, 172 were hit. The bins per covergroup are
given in the following table.

=============  =====  ====
Covergroup     Bins   Hit
=============  =====  ====
``cg_beat``    16     15
``cg_symbol``  118    118
``cg_output``  12     12
``cg_upload``  10     10
``cg_commit``  17     17
total          173    172
=============  =====  ====

The bins missed by the run at commit 7fc1f7e are listed in the following
table. The first is missed again and keeps its entry in the exclusion file,
and the second is hit by ``eight_noise_refused``, which was added after
that run.

===============================  ==============================================
Bin                              Reason
===============================  ==============================================
``x_flags``, 1 and 1             a beat with both erasure and early_stop, which
                                 the error table of the interface
                                 specification never gives
``cp_wide_code``, NOISE          no test of that run committed a descriptor
                                 of five to eight streams with SOFT or MMSE
                                 set and a zero σ² on streams 4 to 7
===============================  ==============================================

The two shape-mismatch bins were hit by ``eight_shape_mismatch`` alone,
with 32 beats of another stream count and 16 of another antenna count,
which are the 48 vectors that the test expects to be erased as
channel-not-ready. Eight-column matrices were counted in 16 tests, and the
wide byte layout was shown in the same 16. Code 10 (WIDE_MOD) was read 12
times, every one in ``eight_commit_errors``.

After the testbench stopped taking a refused upload as started, 18 tests of
the reduced configuration were run in the coverage build
(``dv/coverage/run.sh`` with the test names, not a whole coverage run).
Every bank-state bin was hit, as listed in the following table.
``cov_refused_shape`` refuses an upload with a bank error and then erases a
symbol of another stream count and one of another antenna count on the
bank it could not replace.

=========================  =====  ============================================
Bin                        Hits   Tests
=========================  =====  ============================================
detected                   865    all 18
erased                     279    10 tests with incomplete banks or invalid
                                  subcarriers
erased_other_streams       808    ``eight_shape_mismatch``,
                                  ``erasure_rate_c4`` to ``erasure_rate_c6``,
                                  ``cov_refused_shape``
erased_other_antennas      24     ``eight_shape_mismatch``,
                                  ``cov_refused_shape``
=========================  =====  ============================================

In a first run of the same tests, the bins of six streams with BPSK and
with 64-QAM and of seven streams with MMSE were not drawn by the random
tests. ``gen_file@mixed_6x8`` (BPSK and 64-QAM on six streams) and
``gen_file@mmse_7x8`` (seven QPSK streams with MMSE) build them, and they
are the only tests that hit them. Both also passed on the simulator, run
alone by ``dv/run_tests.sh``, the runner of ``make test``.

Every bin is hit in the reduced configuration or listed, so continuous
integration, which runs the same build, misses no bin that only the full
configuration would hit. Whether the full configuration adds
line or branch points was not measured on the eight-stream tree. On
release 1.0 it added eight branch points, every one hit.

Exclusions
==========

Every exclusion is listed with its reason in the exclusion file. The line
and branch exclusions are summarized in the following table.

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
================================  =======  ===================================

For the last row the generated model of the small configuration of
release 1.0 was searched for the counters of these items, and none is
incremented.

Known issues
============

The following issues were open when the figures were measured.

* The coverage build of the full configuration of the eight-stream tree
  has not been run to its end, so its figures are not measured. Its 18
  tests run on the simulator only.
* The four tests of the skip list do not count towards the figures.
* When the figures were measured no test committed a descriptor of five
  to eight streams with a zero noise variance on streams 4 to 7 while SOFT
  or MMSE is set, so that refusal was a missed bin. The test
  ``eight_noise_refused`` was added for it afterwards. In a coverage run of
  that test and the four erasure rate tests alone it passed and hit the
  bin eight times, so the bin's entry left the exclusion list. The figures
  above were not measured again with these tests.
* 53 branch points and 5 lines of the RTL have no increment in the
  generated model (Results). They count as missed, and whether their
  saturation arms are reached is not measured.
* The unit benches of the search engine and the QR decomposition are not
  part of the measurement. The exclusion of the else arm of the context
  slot select rests on the top-level configurations only.
