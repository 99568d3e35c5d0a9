# Situla-SD

Situla-SD is a soft-output MIMO sphere detector in SystemVerilog for up to
eight spatial streams and eight receive antennas, BPSK to 4096-QAM per
stream up to four streams and BPSK to 64-QAM beyond, and 1,024 subcarrier
vectors per OFDM symbol. It hands out one beat of 48 max-log LLRs per
vector at a fixed latency D and cadence C that never move with the data.
The clock target is 533 MHz in ASAP7. This is release 3.0 (VERSION
0x00030000). Release 2.0 extended release 1.0 from four to eight streams,
and release 3.0 adds a K-best mode for descriptors whose depth-first search
runs out of budget. Traffic and descriptors of up to four streams keep the release-1.0
formats and timing, and depth-first traffic keeps those of release 2.0.

```
 s_axis 256b --> sit_ingress --+--> sit_qrd -----------> sit_chmem (bank 0, bank 1)
                               |                          | Q^H row pairs| R records
                               +--> sit_rot <-------------+              |
                                       | rotated vectors                 |
                                       v                                 v
                                    sit_sched (vector queue, prepare, dispatch, pools, yields)
                                       | context loads, stops  ^ pass, leaf, yield    | lane loads at t_kb
                                       v                       |                      v
                                    sit_tse x 16 (4 contexts each)              sit_kbest x 3 lanes
                                       | results, 4 beats each                        | results, 4 beats each
                                       v                                              |
                                    sit_llr <-----------------------------------------+
                                       |
                                       v
                                    sit_reorder (ROB, timed egress) --> m_axis 384b
 APB4 <--> sit_regs (descriptors, interrupt) <---- sit_mon (counters)
```

## Features

- AXI4-Stream input of channel matrices (8x4 complex in four beats for up
  to four streams, 8x8 in eight beats beyond, with upload markers and a
  17-bit TUSER) and data vectors (one beat), AXI4-Stream output of 48 8-bit
  LLRs per vector in subcarrier order, 12 bytes per stream up to four
  streams and 6 bytes per stream beyond.
- APB4 descriptors (stream and antenna counts, per-stream modulation and
  noise variance, LLR scale and clip, bit-label tables, budget policy, D, C)
  applied at a programmed symbol index, with commit checks, serial
  derivation of σ, the LLR multiplier and the clip radius, status, error
  and deadline counters and an interrupt. A symbol start waits while a
  commit that applies to it is checked or derived. Commits of more than four streams
  with a stream above 64-QAM are refused with their own code. The register
  header is `include/sit_regs.h`.
- Two channel banks with a symbol-indexed swap, held or erased uploads as
  the bank states require, and erasure of symbols whose channel is not
  ready or whose bank was decomposed for another stream or antenna count.
- Sorted MMSE QR decomposition, one 8x4 matrix every 24 cycles and one 8x8
  matrix every 32 cycles.
- Sixteen single-tree-search engines of up to sixteen real levels with four
  interleaved contexts each,
  Schnorr-Euchner enumeration corrected by the pruning metric, one stored
  node per tree level, radius shrinking, continuous pruning, forwarding of
  the best child and per-level modulation. PEDs carry 20 fraction bits, and
  every pass checks whether its children are ordered, so the pruning is
  safe for any channel.
- Soft output in two phases. A soft search first runs the hard-mode search
  to the ML leaf, then restarts at the root and visits the nodes that can
  still lower one of its 48 counter-hypothesis metrics, which are clamped at
  the clip radius and pruned by a threshold unit per engine. A search that
  is stopped in its second phase keeps the exhaustive ML decision. With an
  unlimited budget the decision and every unclipped LLR equal those of an
  exhaustive search under the same fixed-point metric.
- Node budget: unlimited, a cap per vector, or a pool per symbol (the reset
  value, 102,400 passes) with a reserve of one pass per level for every
  vector without a leaf (up to 16,384 passes at eight streams). Under the pool a search in its second phase yields
  its context to a vector that waits for one, so long hard-mode searches
  get the passes of the whole dispatch window. Deadline stops keep every
  output beat at T0 + D + nC. Stopped searches give early-stop beats, and
  late or missing vectors give flagged erasure beats. Erasures wait in a
  queue of 128 for the reorder window and the erasure port, so they never
  hold back the vectors behind them.
- K-best mode (budget policy 3, K from 1 to 16 in register KBEST): three
  lanes of 16 level stages (one in the reduced build) keep the K best
  partial paths per level, merged in 16 turns from a frontier of the next
  Schnorr-Euchner child of every parent, with the engine's metric, labels
  and bit mappings and its leaf rule over the list. A lane takes a vector
  every 16 cycles, and every result is offered exactly 1,344 cycles after
  its load, which the dispatch unit makes at the vector's stop deadline
  minus that latency. With K at least the leaf count every beat equals that
  of the depth-first search with an unlimited budget.
- Reorder buffer with a slack of 16 beats and a whole-symbol drop under
  sustained backpressure.
- The LLR scale and clip recommended for an LDPC decoder input are 1/8 nat
  per LSB and 15.9 nats (`llr_scale` 2048, clip 127, MMSE off), given in the
  output section of the specification.

The interface is specified in `doc/interface.rst`, the architecture in
`doc/architecture.rst` and the design reviews in `doc/design_review.rst`.
Measured results are in `doc/results.rst`, `doc/fixed_point.rst`,
`doc/coverage.rst` and `doc/formal.rst`.

## Build and test

```
make ci
```

This is the command that continuous integration runs (`.ci/run`, which
first installs its distribution packages and checks every tool). It runs
lint, the elaboration check, the unit benches, the top-level tests, the
proofs and the mutant table side by side, each top-level test once: the
reduced-configuration tests in the instrumented coverage build (Verilator),
which also gives the coverage, and the full-configuration tests and those
of `dv/coverage/skipped.list` on the simulator. A run must end within 90
minutes on two processors, which the current tree misses (Known issues).
The runs and their times are listed in `doc/results.rst` (Continuous
integration).

| Target | What it runs |
|---|---|
| `make lint` | Verilator with `-Wall` and slang on the RTL |
| `make elab` | the elaboration check for latches, combinational loops and undriven or multiply driven nets |
| `make test` | the unit benches and every top-level test of `dv/tests/tests.list` on the simulator, each output beat, its cycle and every APB response checked against the reference model in `dv/model` |
| `make formal` | the SymbiYosys proofs (`doc/formal.rst`) |
| `make mutants` | the mutant table, deliberate one-line faults each applied to a copy of the RTL (`dv/mutants/README.rst`) |
| `make coverage` | line, branch and cover point coverage, which fails below 90 % or on a missed bin without a reason (`doc/coverage.rst`) |
| `make synth`, `make sta-whole` | synthesis of each unit or of the whole design, and the timing of the whole netlist across the borders of its kept blocks |
| `make gls` | one top-level test on the netlist of the reduced configuration, started from X |
| `make pnr`, `make pnr-UNIT` | layout of every unit, or of one, with its equivalence proof |

The last three are not part of continuous integration. The commands of the
team's simulator, synthesis, layout and equivalence tools are kept in
`tools/`, whose README names their versions and the step each one runs.

## Measured results

The results against the customer's targets are listed below. Each names the
make target and the build that measured it, and `doc/results.rst` gives the
conditions. The simulator build is that of `make test`. In continuous
integration the same tests decide pass or fail in the coverage build
(Verilator, same configuration), except the accuracy targets, which run on
the simulator there too.

| Target | Customer's figure | Measured | Make target and build |
|---|---|---|---|
| Timing | zero variation of D and C | 0 cycles in D and in C over every beat of the random and target tests | `make test`, simulator, reduced and full configurations |
| Accuracy, hard decisions | ≥ 99.9 % equal to float exhaustive ML, 20,000 Rayleigh 4x4 16-QAM vectors | 100.000 % (20,480 of 20,480) in soft mode at 20 dB, test `accuracy_qam16_4x4_soft`; 99.946 % in hard mode at 17 dB, test `accuracy_qam16_4x4` | `make test`, simulator, full configuration |
| Accuracy, LLRs | within 1 LSB of float max-log on 99 % of unclipped bits | 100.000 % (192,365 of 192,365), test `accuracy_qam16_4x4_soft` | `make test`, simulator, full configuration |
| Throughput | 1,024 vectors per 6,400 cycles, 4x4 4096-QAM soft mode | 4 symbols at 6,400 cycles, no vector erased, missing or without a leaf, test `throughput_qam4096_4x4_soft` | `make test`, simulator, full configuration |
| Graceful limits | BER within 1.2x of unlimited budget, 4x4 64-QAM | 1.041, 1.073 and 1.159 times the BER of the search that nothing stops, at 22, 24 and 26 dB (1.150 to 1.168 at 26 dB), default budget, recommended LLR setting, 1,024 vectors per 6,400 cycles, over 768 symbols per point of the model-only runner, whose exact stimulus the block takes and answers in every beat and cycle in test `graceful_replay_qam64_4x4` (seed 1, two symbols per point); the two-symbol test `graceful_target_qam64_4x4` gave 1.064, 1.087 and 1.119 on the simulator's stimulus and 1.038, 1.045 and 1.212 on the coverage build's, so 26 dB is missed on that sample | `make -C dv/model graceful` (model only); `make test` (simulator, full configuration) for both tests, and `make coverage` (coverage build) for the target test |
| Clock | 533 MHz (1,876 ps) in ASAP7 | missed (Known issues): the whole design with the engine and the K-best unit kept as blocks misses by 18 ps in the synthesis estimate, at a kept border (12,074,564 cells, commit 5bae58b); timed across both borders before repair, its worst path is −1,983.7 ps on a queue write address net that synthesis leaves to layout to buffer, and every path across a border meets the clock (worst +466.2 ps, the K-best unit +822.2 ps in and +503.3 ps out, the load bits into the engines from per-engine copies +639.8 ps); alone, the engine meets it by 7 ps, one K-best lane by 35 ps and every other changed unit by 5 to 8 ps; the three-lane K-best unit alone misses by 144 ps with its lanes kept (161 ps flat) | `make synth SYNTH_UNITS=sit_top "SYNTH_KEEP=sit_tse sit_kbest"`, `make sta-whole`, `make synth` |
| Clock after layout | 533 MHz (1,876 ps) in ASAP7 | each unit laid out alone, every corner timed against its own port clock: the K-best unit as the reduced build's single lane (900,185 cells, 57 macros), the QR unit at full size (911,220 cells, +58.0 ps WC setup, 31.2 minutes), the dispatch, register and input units with the commit hold and the erasure queue (commits 65b8311 and b9b1755; dispatch 407,492 cells, +78.1 ps WC setup, +16.9 ps BC hold), the LLR unit on the release-3.0 RTL, and each of the QR unit's eight row processors and its sort unit pass at WC and BC with no DRC violation and an equivalence proof, as do the engine, rotation and channel memory units of release 2.0 and the reorder and monitor units of release 1.0 (worst setup +62.5 ps, engine; worst hold +3.5 ps, K-best lane at BC); the whole design is not laid out (Known issues) | `make pnr-UNIT` |

The four-stream targets above, the eight-stream checks and the K-best
checks below were measured again on the release-3.0 tree in the
two-processor run of continuous integration (commit 374ebbd,
`doc/results.rst`, Continuous integration) and gave the same figures. The
one exception is the K-best bit error rate of the reduced build, which
runs in the coverage build there and gave 2.14e-3 (105 of 49,152 bits) for
K-best and 3.03e-2 for the depth-first search, against 0 for the search
that nothing stops, on that build's stimulus.

The eight-stream build has no customer figure, so it is measured by its
own acceptance checks, listed below (`doc/results.rst`, Eight streams).

| Check | Measured | Make target and build |
|---|---|---|
| 8x8 64-QAM soft, default budget, 1,024 vectors per 6,400 cycles | 3 symbols, none erased, missing or without a leaf, 0 cycles of variation in D and C, test `eight_qam64_throughput` | `make test`, simulator, full configuration |
| 8x8 QPSK, unlimited budget, against NumPy's float exhaustive ML over 65,536 candidates (thresholds of the four-stream targets, 99.9 % and 99 %) | hard decisions equal on 4,096 of 4,096 vectors (100 %), 17,235 of 17,235 unclipped LLRs within 1 LSB of float max-log (100 %), test `eight_qpsk_accuracy` | `make test`, simulator, reduced configuration |
| 8x8 64-QAM, default budget, BER against the search that nothing stops | 1.758e-2 against 0 on one symbol at 30 dB, reported without a limit, test `eight_ber_qam64` | `make test`, simulator, full configuration |
| Pooled budget at eight streams, 1,024 vectors | the first-leaf reserve of 16,384 passes equals the model's, a pool of 16,383 is refused, test `eight_pool_reserve` | `make test`, simulator, full configuration |

The K-best mode has no customer figure either, so it is measured by its
own acceptance checks, listed below (`doc/results.rst`, K-best mode). K is
16 unless stated.

| Check | Measured | Make target and build |
|---|---|---|
| 8x8 64-QAM, 1,024 vectors at C = 6 | 3 symbols, none erased or missing, 0 cycles of variation in D and C, test `kbest_qam64_8x8` | `make test`, simulator, full configuration |
| 4x4 4096-QAM, 1,024 vectors at C = 6 | 2 symbols, none erased or missing, test `kbest_qam4096_4x4` | `make test`, simulator, full configuration |
| K at least the leaf count (2x2 QPSK, one 16-QAM stream, three BPSK streams) | 96 of 96 beats equal to those of the depth-first search with an unlimited budget on the same stimulus, test `kbest_equiv_depth_first` | `make test`, simulator, reduced configuration |
| 8x8 64-QAM bit error rate at 30 dB | 3.46e-4 (17 of 49,152 bits) for K-best, 1.97e-2 for the depth-first search under the reset budget of the reduced build on the same stimulus, 0 for the search that nothing stops, reported without a limit, test `kbest_ber_qam64_8x8` | `make test`, simulator, reduced configuration |

The verification figures are listed below.

| Check | Result | Make target |
|---|---|---|
| Unit benches, top-level tests | engine bench 45,589 checks in hard and soft mode (two phases, yield offers every cycle) against an independent reference and exhaustive max-log, 41,520 of them in the four-stream runs and 4,069 in 13 runs of 10 to 16 levels in both bit mappings; QR bench 14 runs, bit-exact for 8x4 and 8x8 and within 3 and 4 LSB of NumPy's float QR; rotation bench 9 runs; input framing bench 5 runs; K-best lane bench 26 runs of both builds against an independent fixed-point reference, every result beat and its offer cycle; 157 top-level tests (122 in the coverage build of the reduced configuration and 35 on the simulator in continuous integration), 21 of them for the K-best mode, 14 for the commit hold at admission and 7 for the erasure queue, with the bench's bound checkers of lane delivery, lane loads and dispatch order | `make test` |
| Formal | 35 proofs: the engine's stack and stop bounds at sixteen levels, its first leaf before any on-time deadline, the dispatch deadline margin, the dispatch rate of one load per 4 cycles for one to eight streams with no late vector, the input admission rule with the K-best order row and the descriptor ready rule (12-bit counter), lane loads at t_kb spaced by the shortest K-best cadence, a free lane at every K-best decision under the lane rule for one to four lanes and in the dispatch unit with three lanes, and the registered FIFO head fully proved; dispatch order across context loads, lane loads and erasures decided into the erasure queue (depth 25), the erasure queue's order, capacity and progress with four entries (depth 25), the dispatch rate with the exact late test (40), reorder delivery (22), reorder delivery across a whole-symbol drop (27, slack 1) and the pool floor with two engines (24) bounded; K-best lane delivery at L_KB not proved (bench checker only) | `make formal` |
| Mutants | 101 rows (deliberate test bugs on copies of the RTL, `dv/mutants/mutants.tsv`), 13 of them drawn from the eight-stream lines, 32 from the K-best mode's lane, wrapper, dispatch, input, register and QR lines (16 of them from the third K-best draw, rows 100 to 115), 3 from the lines that let erasures leave one every four cycles, 2 from the channel memory's idle write sequencer and 3 from the FIFO: 91 killed, rows 41, 59, 75 and 89 proved equivalent with eqy, rows 60, 64 and 83 shown equivalent by identical optimized netlists, row 88 shown equivalent by the proof `sched_lanefree` that its fault condition cannot occur, and rows 61 and 66 waived with their reasons | `make mutants` |
| Coverage | reduced configuration, 122 tests, and the full configuration's lane test `cov_noisy@kbest_lanes` on the simulator for its cover bins (commit f9ffc2e, a six-processor run of `make ci`): 99.7 % of 2,623 lines and 96.4 % of 3,147 branches against 90 %; K-best RTL (the K-best units and the K-best lines of the dispatch, input, LLR and register units) 100.0 % of 480 lines and 95.9 % of 1,186 branches against 90 %, per K-best unit from 92.6 % (`sit_kbest_fill`) to 100 % of branches and 100 % of lines; 192 of 193 cover bins, among them K from 1 to 16 in five bins, lanes 0 to 2 of the default build and lane 0 of the reduced one, both byte layouts in K-best mode, mode changes in both directions, the three K-best erasure kinds (erased, erased after a shape change, missing) and commit codes 11 (KBEST_K) and 12 (KBEST_RATE); the missed bin, an erasure with early stop, cannot occur under the interface rules and is listed with its reason (`doc/coverage.rst`) | `make ci` (its coverage build is that of `make coverage COVERAGE_CONFIG=small`) |
| Gate level | `kbest_equiv_depth_first` (K-best with K = 16 and 8 on 2x2 QPSK, 1x2 16-QAM and 3x4 BPSK, hard and soft, then the same vectors after a reset under the unlimited depth-first search, 192 beats equal to the model) and `eight_identity_hard` (8, 5, 6 and 7 streams) pass on the netlist of the reduced configuration (3,248,740 cells, 89 RAM macros, engine, QR row and K-best lane kept as modules, RTL of commit 876aa9a), started from X, with every control output low in reset and known in each of the 13,410 and 5,831 cycles after it; `random_kbest` (eight segments of drawn shapes, four of them K-best), `identity_hard`, `eight_reset_mid` and `eight_commit_errors` pass on the same netlist | `make gls` |

## Known issues

Clock and layout:

- The whole design misses 533 MHz. With the engine and the K-best unit
  kept as blocks, the synthesis estimate misses by 18 ps at a kept border
  (`make synth SYNTH_UNITS=sit_top "SYNTH_KEEP=sit_tse sit_kbest"`, commit
  5bae58b, 12,074,564 cells). Timed across the borders before repair
  (`make sta-whole`, same netlist), the latest path is −1,983.7 ps: the
  dispatch unit's queue write pointer, which synthesis joined with the
  rotation unit's FIFO read pointer, drives the write addresses of the 72
  queue register files through one INVx1 (79 loads). This net and 79,180
  pins over the slew limit are left to layout to buffer, and the whole
  design is not laid out. The load bits into the engines, which failed by
  up to 78.2 ps, leave per-engine register copies (+639.8 ps). The
  release-2.0 run (commit 002490c) gave −18 ps and −1,937.2 ps and the
  release-3.0 run (commit 9de6bcc) −17 ps, so this figure is missed after
  two attempts.
- The three-lane K-best unit misses 1,876 ps alone after two attempts:
  −160 ps on the landed RTL and, after the leaf and fill retiming, −161 ps
  flat and −144 ps with its lanes kept (`make synth SYNTH_UNITS=sit_kbest`,
  `doc/results.rst`, Units alone). The estimate's timing of the whole unit
  adds the wires of its large die to the fills' product and child paths,
  which meet by 32 ps inside a kept lane, and one lane alone meets by
  35 ps. Each fill's two products and their sum should be split over two
  stages. The unit's inside paths are not timed by the static timer, whose
  model of it outgrew 14 GB twice. In the whole-design run it gives
  −1,556.8 ps before repair on a fill register that synthesis joined across
  lanes and stages. Every path across its border meets the clock (+96.5 ps
  in, +375.7 ps out).
- The K-best unit misses its cell budget: 2,458,914 cells for three lanes
  against 1,800,000 (806,623 for one lane alone). The frontier of four
  interleaved vectors with 40-bit PEDs is most of the registers, and both
  are fixed by the specification. A smaller lane of an earlier attempt
  left a set register unknown after reset and was withdrawn.
- The K-best unit is laid out as one lane, the reduced build's size. The
  lane routes only with its 57 macros moved onto the track grid
  (`syn/pnr/kbest_macro_align.tcl`); placed by the flow alone, the register
  file pins left 4,488 router violations. Its detailed routing needs about
  9.6 GB and its proof 14 GB.
- A stopped layout cannot be taken up where it stopped: every call of
  `make pnr-UNIT` with a netlist starts again from the floorplan, because
  the flow's synthesis stage then leaves one of its stamp files unwritten.
- The dispatch unit keeps a second hold repair after detailed routing
  (`syn/pnr/route_hold.tcl`), first added for the input `vec_i[211]`, which
  missed hold at BC by 1.55 ps at a queue macro. In the layout of commit
  65b8311 the repair found no violation (worst hold +3.19 ps before it),
  but a layout without it was not finished, so the repair stays. The
  dispatch and reorder units route only with their macros
  in the aligned array of `syn/pnr/macro_array.tcl`, because the macros'
  M4 pins lie closer to their supply rails than the spacing rule allows.
- The LLR unit is pin-bound and is laid out at 3 % utilization. The macro
  libraries have a single corner, which both layout corners use.
- The register and input units meet the clock alone by only 3 and 7 ps in
  the synthesis estimate of `make synth` on commit b9b1755, and the channel
  memory and reorder units by 7 and 5 ps. The dispatch unit with its
  erasure queue meets it by 24 ps (commit b8cf30b).

Verification:

- The K-best lane's delivery (every accepted vector once, in order, exactly
  L_KB = 1,344 cycles after its load) has no proof after three attempts: a
  k-induction over the lane's control and a proof split at the leaf unit
  (`dv/formal/sit_fv_kbest*.sv`) both ended in counterexamples to their
  lemmas or undecided, and a bounded proof would need a depth above 1,345,
  which the lane's vector RAM model makes too large for the solvers here.
  The bench checker `sit_fv_kbest_sva.sv` checks it in every top-level
  test.
- The leaf and fill retiming of the K-best lane (commit 9ec7418) came
  after the lane's layout and the gate-level run, whose figures are those
  of the RTL before it. The runs of continuous integration since then
  include it.
- Continuous integration misses its limit of 90 minutes on two
  processors: `bash .ci/run` on a clean clone of commit 92f20fa under
  `taskset -c 0,1`, with nothing else running, passed in 5,843 s
  (97 min). The wall times of its runs add up to about 10,300 s
  (simulator tests 3,356 s, mutant rows 3,584 s, proofs 1,432 s, unit
  benches 1,240 s, coverage-build tests 688 s), besides lint and the
  coverage build, so both processors were busy nearly throughout and only
  less work, not another order, shortens it. Since the 62-minute run of
  374ebbd, 21 top-level tests and three proofs were added; how much of the
  35 minutes they take, and how much the larger dispatch unit adds to
  every simulation, was not measured.
- A free lane at every K-best decision is fully proved for the dispatch
  unit with three lanes (`sched_lanefree`), with every pair of K-best t_kb
  assumed at least the shortest K-best cadence apart, as the admission and
  commit rules give. For one, two and four lanes it rests on two proofs
  joined by a step argued in `doc/formal.rst` (Lane loads). The cover of a
  decision with a single free lane ended undecided in its own task. Mutant
  row 88 passes by this proof, whose runner runs it on the unchanged RTL.
- The proofs of dispatch order, reorder delivery with and without a drop,
  the pool floor and dispatch progress are bounded (depths 25, 22, 27, 24
  and 25). The drop proof holds for a slack of 1. The dispatch proofs do
  not drive yield offers. The dispatch rate is proved with the exact late
  test only to a depth of 40.
- The erasure queue's bound (at most 112 entries waiting for the erasure
  port at C = 6 in the default configuration, 80 waiting for their gate in
  the reduced one) is argued in the specification, and
  `erasure_queue_run` drives its worst case, but the ports do not show the
  queue's occupancy, and no proof reaches a full queue of 128 entries (the
  queue proofs `sched_ersq` and `sched_ersq_cov` use four entries).
  `erasure_queue_prompt` pins an erasure sent in its decision cycle, and
  the release before the queue passed it too.
- The counter wrap after 2^31 idle cycles is proved for the admission rule
  at a 12-bit counter and not simulated at 32 bits.
- Mutant row 41 is proved equivalent only at a reduced size and without
  the coefficient fields of a load, and row 75 only for the FIFO alone at
  depths 3 and 4.
- `graceful_target_qam64_4x4` runs two symbols per point and stays marked
  `known_failure`: at 26 dB such a sample misses the limit of 1.2 about one
  time in four. On the model alone (768 symbols per point) the ratio is
  1.159 at 26 dB. The extra errors come from near-singular channels whose
  hard-mode search needs more passes than the dispatch window gives.
- The coverage of continuous integration comes from the reduced
  configuration, and the full configuration's instrumented build is not
  run. The lane bins of the default build come from a simulator run of
  `cov_noisy@kbest_lanes`. The coverage tool generates no counter for 49
  branch points of K-best functions (PED saturation and in-range returns),
  which read as missed. The new coverage tests run as variants of the
  earlier coverage test names (`+COVER_CASE`).
- `make gls` runs without cell timing and without the bench's bound
  property checkers, and its simulation needs about 6.5 GB.
- `kbest_ber_qam64_8x8` and `eight_qpsk_accuracy` run on the reduced build,
  so their depth-first figures are those of two engines, not of the product
  rate.
- The engine bench checks soft 8x8 QPSK against exhaustive max-log on only
  27 metric sets.

Behaviour:

- At 8x8 64-QAM under the default budget every depth-first search of
  `eight_qam64_throughput` is stopped early, and `eight_ber_qam64` gives a
  BER of 1.758e-2 against 0 for the search that nothing stops. The K-best
  mode is the answer for such traffic (3.46e-4 in `kbest_ber_qam64_8x8`).
- Most soft searches of the graceful-limits test are stopped in their
  second phase by yields, so their LLR magnitudes are those found by then.
  A soft search repeats the passes of its hard-mode search before it looks
  for the counter-hypotheses.
- Yield stops end with `budget_stop`, so the BUDGET counter and interrupt
  bit 8 count them too.
- Exact metric ties keep every tied node, so a vector whose axes all lie
  halfway between points searches the whole tied subtree.
- A K-best symbol loads a first-leaf reserve into its inactive pool, which
  nothing reads.

Code:

- The K-best units repeat a few helper functions of the engine (the PED
  step, the label lookup and the tree-bit mapping), which belong in the
  package as one function each.
- `rtl/sit_tse.sv` holds about 600 lines of logic, at the limit for one
  file. `rtl/sit_sched.sv` holds about 740 with its erasure queue, past the
  limit, and the queue belongs in a module of its own, which would need
  another layout of the dispatch unit.
- The run times in the documents were measured on a shared machine, so
  they are upper figures.
