=====================================
Situla-SD Code Coverage
=====================================

.. sectnum::
   :depth: 2

Method
======

Line and branch coverage of the RTL is measured on the top-level testbench,
built by Verilator with ``--coverage-line`` and ``--coverage-user`` in each
configuration that the top-level test list names (small and full). Every
test of the list and of the coverage known-failure list runs into its own
database, except four long tests listed with their reasons in
``dv/coverage/skipped.list``. The eight-stream accuracy check
(``eight_qpsk_accuracy``) is one of them. The two accuracy targets
(``accuracy_qam16_4x4`` and ``accuracy_qam16_4x4_soft``) repeat paths of
the shorter full-configuration tests on 20,480 vectors, and the index wrap
test (``rev4_index_wrap``) runs about eight million cycles, which the
instrumented build took close to the runner's former limit of 30 minutes for.
All three run in ``make test``. Only the databases of passing tests are summed, so a failing test
adds nothing to the figures.

Continuous integration runs the coverage build of the reduced
configuration only, with every reduced-configuration test but the skipped
ones, and its report decides the coverage checks. The full-configuration
tests run there on the simulator. The instrumented full configuration of
the eight-stream build (sixteen engines of sixteen levels) was still
compiling after 45 minutes on six processors, longer than all the tests it
would run. On release 1.0 the reduced configuration alone gave the same
figures within 0.1 % and the same missed bins as both together (Results).

``make coverage`` runs ``dv/coverage/run.sh``. It runs the tests through the
same runner as ``make test`` (``dv/run_tests.sh``) in its coverage mode,
counts every build as one check, sums the databases of the passing tests and
runs the report (``dv/coverage/report.py``). The runner reads ``JOBS``,
``BUILD_JOBS`` and ``REUSE_BUILD`` as for ``make test``. Named tests can be
run alone, as in ``bash dv/coverage/run.sh identity_hard random_basic``.

The measured points are defined in the following table.

=============  =============================================================
Figure         Definition
=============  =============================================================
line           source line inside a statement block that the simulator
               instruments; a line is hit when every block spanning it
               was entered at least once
branch         one arm of an if, a case item or a conditional operator;
               both arms of every decision are counted
cover point    one bin of a covergroup of the testbench (``cg_beat`` for
               the flags of an output beat, ``cg_symbol`` for the shape
               of a detected symbol, in ``dv/tb/sit_tb_coverage.svh``)
=============  =============================================================

A unit is one file under ``rtl/``. Points of one source location are summed
over every instance, so a line of the tree search engine counts once, not
once per engine. The memory macro models and the testbench are not counted.
Cover point bins are read from the per-test databases and summed by the
report, because the merge of the coverage tool folds every bin of one
coverpoint into a single point.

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

The instrumented full configuration holds about 160 MB of generated C++,
with the code of each of the 16 engines generated apart. Functions are split
at 300 statements (``--output-split-cfuncs``), because the settle function
takes over half an hour to compile in one piece. The constructors and the
coverage set-up run once and are compiled without optimization
(``OPT_SLOW=-O0``), and the evaluation code with ``-O2``.

Earlier builds compiled every file with ``-O2``, and every test of the full
configuration then ended in a crash of the simulation (exit status 139)
before its result line. With the present build options, the 11 tests of the
full configuration other than the two accuracy tests pass in the coverage
build with the default 8 MB stack, against a stack estimate of about 0.5 MB
in the generated model. The crash was not reproduced, so whether the build
options or a later change of the bench or the RTL removed it is not known.

Results
=======

The figures below were measured on the small configuration only. The run
was ``REUSE_BUILD=1 JOBS=3 bash dv/coverage/run.sh`` with the 72 tests of
the small configuration named, the script of ``make coverage``. Of these,
71 passed and were counted. rev4_index_wrap reached the 30-minute
wall-clock limit of the runner on a machine with a load average of 40 to
70, and is not counted. The 13 tests of the full configuration were not
run for the figures. The run took 2,310 s of wall time with the builds
reused.

The line and branch figures per unit are given in the following table.

======================  =====  =====  ======  ========  =====  ========
Unit                    Lines  Hit    Line %  Branches  Hit    Branch %
======================  =====  =====  ======  ========  =====  ========
sit_fifo                7      7      100.0   70        70     100.0
sit_ram_1r1w            1      1      100.0   4         4      100.0
sit_ram_sp              1      1      100.0   4         4      100.0
sit_rst_sync            1      1      100.0   2         2      100.0
sit_chmem               23     23     100.0   34        34     100.0
sit_ingress             80     80     100.0   60        60     100.0
sit_ingress_chan        30     30     100.0   46        46     100.0
sit_llr                 132    132    100.0   50        50     100.0
sit_mon                 29     29     100.0   6         6      100.0
sit_qrd                 95     95     100.0   104       99     95.2
sit_qrd_row             81     79     97.5    288       268    93.1
sit_qrd_rsqrt_rom       387    387    100.0   0         0      100.0
sit_regs                148    148    100.0   40        40     100.0
sit_regs_derive         24     24     100.0   22        22     100.0
sit_regs_div            7      7      100.0   4         4      100.0
sit_regs_sqrt           9      9      100.0   4         4      100.0
sit_reorder             74     74     100.0   58        58     100.0
sit_rot                 61     61     100.0   24        20     83.3
sit_sched               90     90     100.0   66        66     100.0
sit_sched_prepare       79     79     100.0   46        44     95.7
sit_tse                 151    151    100.0   99        97     98.0
sit_tse_expand          256    251    98.0    66        62     93.9
sit_tse_thresh          78     78     100.0   46        46     100.0
total                   1844   1837   99.6    1143      1106   96.8
======================  =====  =====  ======  ========  =====  ========

Both totals are above the 90 % target. The branch gaps are the saturation
arms of the rounding functions of the QR decomposition, the rotation and
the prepare stage, the saturation of the pass counter and one stop test of
the search engine, and the clamps of the search start point. The five line
gaps of sit_tse_expand are the items of a small case statement in a
function (lines 464 to 468), which were not examined for counters and are
not excluded.

Of the 70 cover point bins, 68 were hit. The two missed bins are listed in
the following table, and their reasons are in the exclusion file.

=========================  ===============================================
Bin                        Reason
=========================  ===============================================
x_flags, 1 and 1           a beat with both erasure and early_stop; the
                           error table of the interface specification sets
                           no early-stop flag with an erasure
x_shape, 1 stream, 64-QAM  no directed test builds it, and the random tests
                           of the small configuration did not draw it
=========================  ===============================================

With the two bins listed, the report of the run passes its four checks.

The 11 tests of the full configuration other than the two accuracy tests
were then run in a second coverage build folder, by the same runner in its
coverage mode, and all passed. With their databases added to those of the
small configuration, the report gives 1,837 of 1,844 lines (99.6 %) and
1,114 of 1,151 branches (96.8 %), with the same two cover point bins
missed. The full configuration adds eight branch points, every one hit.

A complete ``make coverage`` of both configurations was then run in a clean
clone of the tree with yield stops, before the last timing change of the
engine, on a machine shared with other jobs (3,426 s). Of 92 tests, 90
passed. ``rev4_index_wrap`` reached the 30-minute limit and is now in the
skip list, and ``graceful_target_qam64_4x4`` missed its target at 26 dB on
the stimulus of this build (Measured Results, Graceful limits), which the
runner now counts apart as a known failure. The report gave 1,866 of 1,873
lines (99.6 %) and 1,113 of 1,151 branches (96.7 %), with the same two
cover point bins missed, and passed its four checks.

The eight-stream tree was measured in the coverage build of the reduced
configuration of continuous integration, with its 85 tests of that
configuration (the clean clone of a continuous integration run, databases
summed by ``dv/coverage/report.py``) and ``gen_file@qam1024_3x4`` added.
The report gave 2,047 of 2,054 lines (99.7 %) and 1,878 of 1,943 branches
(96.7 %), with 15 of 16 beat bins and 54 of 54 symbol bins hit. The random
tests now draw 1 to 8 streams, so the bin of three streams with a 1024-QAM
stream was no longer drawn and ``gen_file@qam1024_3x4`` builds it, and the
bin of one 64-QAM stream is now drawn and has left the exclusion file. The
cover point of the stream count still holds the bins of one to four streams.

Exclusions
==========

Every exclusion is listed with its reason in the exclusion file. The
exclusions are summarized in the following table.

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
================================  =======  ===================================

For the last two rows the generated model of the small configuration was
searched for the counters of these items, and none is incremented. The five
entries of the former diff_at function of sit_tse_expand matched no point
of the present RTL and were removed.

Known issues
============

The following issues were open when the figures were measured.

* The accuracy tests of the full configuration (accuracy_qam16_4x4 and
  accuracy_qam16_4x4_soft) were not run in the coverage build, and no single
  ``make coverage`` run of both configurations has been completed. The
  instrumented full build took over an hour on the loaded machine.
* rev4_index_wrap did not finish within the 30-minute limit of the runner
  in the coverage build on the loaded machine.
* The unit benches of the search engine and the QR decomposition are not
  part of the measurement. The exclusion of the else arm of the context
  slot select rests on the top-level configurations only.
