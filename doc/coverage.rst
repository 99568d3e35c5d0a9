=====================================
Situla-SD Code Coverage
=====================================

.. sectnum::
   :depth: 2

.. contents::
   :depth: 1
   :local:

Method
======

Line and branch coverage of the RTL is measured on the top-level testbench
with Verilator, built with ``--coverage-line`` and ``--coverage-user`` in
each configuration that the top-level test list names (small and full).
Every test of the list and of the coverage known-failure list runs into its
own database. Only the databases of passing tests are summed, so a failing
test adds nothing to the figures. The run is started with ``make
coverage``, and every figure in this document was measured by that target.

The tests are run by the same runner as ``make test`` (``dv/run_tests.sh``),
in its coverage mode. It reads the same test list format, options and
environment (``JOBS``, ``BUILD_JOBS``, ``TB_BUILD``, ``REUSE_BUILD``), adds
the known-failure list, builds with coverage and counts a test as passed
only when its database was written. ``dv/coverage/run.sh`` then counts
every build, merges the databases of the passing tests and runs the report.
Named tests can be run alone, as in ``bash dv/coverage/run.sh identity_hard
random_basic``.

The measured points are defined in the following table.

=============  =============================================================
Figure         Definition
=============  =============================================================
line           source line inside a statement block that the simulator
               instruments; a line is hit when every block spanning it
               was entered at least once
branch         one arm of an if, a case item or a conditional operator;
               both arms of every decision are counted
cover point    one bin of a covergroup of the testbench (output beat
               flags and symbol shapes)
=============  =============================================================

A unit is one file under ``rtl/``. Points of one source location are summed
over every instance before they are judged, so a line of the tree search
engine counts once, not once per engine. The memory macro models and the
testbench are not counted. Cover point bins are read from the per-test
databases and summed by the run itself, because the merge of the coverage
tool folds every bin of one coverpoint into a single point.

The target is 90 % of the lines and 90 % of the branches of the RTL, after
the exclusions of section Exclusions, and every cover point hit.

Results
=======

The figures below were measured by ``make coverage`` on the small and full
builds of one tree state. Of the 65 tests run, 49 passed and were counted.
Every full-configuration test ended in a crash of the simulation (exit
status 139) before its result line, so the full configuration adds nothing
to these figures. Two tests were stopped by hand after 15 minutes of wall
time on a heavily loaded machine (rev4_index_wrap and
throughput_qam4096_4x4), and the other failures are listed in section Known
issues. The run took 934 s of wall time with the builds reused.

The line and branch figures per unit are given in the following table.

======================  =======  =====  =======  ========  =====  =======
Unit                    Lines    Hit    Line %   Branches  Hit    Branch %
======================  =======  =====  =======  ========  =====  =======
sit_fifo                7        7      100.0    70        70     100.0
sit_ram_1r1w            1        1      100.0    4         4      100.0
sit_ram_sp              1        1      100.0    4         4      100.0
sit_rst_sync            1        1      100.0    2         2      100.0
sit_chmem               23       23     100.0    34        34     100.0
sit_ingress             70       70     100.0    58        58     100.0
sit_ingress_chan        30       30     100.0    46        46     100.0
sit_llr                 72       72     100.0    32        32     100.0
sit_mon                 29       29     100.0    6         6      100.0
sit_qrd                 95       95     100.0    104       99     95.2
sit_qrd_row             77       74     96.1     288       267    92.7
sit_qrd_rsqrt_rom       387      387    100.0    0         0      100.0
sit_regs                145      145    100.0    40        40     100.0
sit_regs_derive         24       24     100.0    22        22     100.0
sit_regs_div            7        7      100.0    4         4      100.0
sit_regs_sqrt           9        9      100.0    4         4      100.0
sit_reorder             74       74     100.0    58        58     100.0
sit_rot                 61       61     100.0    24        20     83.3
sit_sched               40       40     100.0    36        36     100.0
sit_sched_prepare       80       80     100.0    50        48     96.0
sit_tse                 97       97     100.0    73        71     97.3
sit_tse_expand          135      135    100.0    60        55     91.7
total                   1465     1462   99.8     1019      980    96.2
======================  =======  =====  =======  ========  =====  =======

Both totals are above the 90 % target. The remaining branch gaps are the
saturation arms of the rounding functions in the QR decomposition, the
rotation and the prepare stage, the clamps of the search start point to
the constellation edge, and the saturation of the pass counter of the
search engine. No exclusion covers them.

The cover points were 67 of 70 bins hit. The three bins never hit are
listed in the following table.

=========================  ===============================================
Bin                        Meaning
=========================  ===============================================
x_flags, 1 and 1           a beat with both erasure and early_stop set
x_shape, 1 stream, QPSK    a symbol of one QPSK stream
x_shape, 2 streams, BPSK   a symbol of two BPSK streams
=========================  ===============================================

The test cov_noisy builds both shapes, but it fails and is not counted.

Exclusions
==========

Every exclusion is listed with its reason in the coverage exclusion file,
which the run reads. An exclusion that no longer matches a point fails the
run. The exclusions are summarized in the following table.

================================  =======  ===================================
Location                          Points   Reason
================================  =======  ===================================
sit_tse, bits_in_range            2        helper of the load assertions,
                                           not built for synthesis
sit_tse, context slot select      1        the else arm of a slot at or above
                                           the context count, which no top-
                                           level configuration builds
sit_qrd, pair_index               3        case items of a small function that
                                           the simulator turns into a lookup
                                           table without counters
sit_tse_expand, pair_of           6        as above
sit_tse_expand, diff_at           5        as above
================================  =======  ===================================

For the last three rows the generated model of the small configuration was
searched for the counters of these items, and none is incremented anywhere.
The points therefore read zero whatever the stimulus. The functions are on
the data path of every detection that the reference model checks.

Directed tests
==============

The following tests were added for the largest gaps of the first
measurement. Each is checked beat by beat against the reference model like
every other top-level test.

====================  ====================================================
Test                  Purpose
====================  ====================================================
cov_counter_clear     counter clear register, and a clear write with bit 0
                      low that leaves the counters alone
cov_upload_drained    an upload that becomes active while still open and
                      is dropped when its bank starts to drain
cov_noisy             noise of the order of the constellation spacing, so
                      search centers fall outside the constellation
cov_degenerate        channels with a zero column, two equal columns and
                      entries at full scale, with and without MMSE
====================  ====================================================

Known issues
============

The following issues were open when the figures were measured.

* cov_noisy and cov_degenerate fail against the reference model. On long
  searches the design and the model disagree on whether the deadline
  stops the search, so the early_stop flag and the LLRs of the beat
  differ. The cause is not known. Both tests are kept in the coverage
  known-failure list and count as failures of ``make coverage``.
* Every test of the full configuration crashed in the coverage build, so
  the full configuration is not measured.
* err_late_dispatch, err_no_leaf, timing, random_backpressure and
  mut_sigma_tie failed in the same tree state, in the coverage build and
  in the plain build alike, while the result port of the search engine
  was being changed in the design and the model.
* Three cover point bins were never hit (section Results), so the cover
  point check of ``make coverage`` fails.
* The unit benches of the search engine and the QR decomposition are not
  part of the measurement. The exclusion of the else arm of the context
  slot select rests on the top-level configurations only.
* In the measured run the exclusion of the assertion helper in sit_tse
  matched no point, because the report read sources edited after the
  build, and the run failed that check. Its two points are counted in the
  sit_tse figures above. The run now reads the copy of the sources that
  was built.
* The merge of the coverage tool folds the bins of one coverpoint into a
  single point, so the run sums the per-test databases itself.
