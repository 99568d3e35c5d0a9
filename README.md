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
  and deadline counters and an interrupt. Commits of more than four streams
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
  late or missing vectors give flagged erasure beats.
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
lint, the elaboration check, the unit benches, the top-level tests, `make
formal` and `make mutants` side by side (see [Continuous integration
time](#continuous-integration-time)). Every top-level test runs once. The
coverage build (Verilator, instrumented) of the reduced configuration runs
every reduced-configuration test but those of `dv/coverage/skipped.list`,
decides whether it passes and gives the coverage. The full-configuration
tests and the skipped ones run on the simulator, because the instrumented
full configuration (sixteen engines of sixteen levels) takes longer to
build than all the tests it would run. No check depends on the number of
processors.

`make lint` runs Verilator with `-Wall` and slang on the RTL. `make test`
runs the unit benches beside the top-level tests on the simulator
(`dv/tests/tests.list`, longest first after `dv/tests/tests.seconds`),
which check every output beat, its cycle and every APB response against the reference model in `dv/model`. `make elab`
checks the elaborated design for latches, combinational loops and undriven
or multiply driven nets. `make formal` runs the SymbiYosys proofs, `make
mutants` the mutant table (deliberate one-line faults, each applied to a
copy of the RTL) and `make coverage` the line, branch and cover point
coverage, which fails below 90 % or on a missed cover bin without a reason.
Outside continuous integration, `make synth` synthesizes each unit or the
whole design, `make gls` runs one top-level test on the synthesized netlist
of the reduced configuration, and `make pnr` lays out every unit. The
commands of the team's simulator, synthesis, layout and equivalence tools
are kept in `tools/`, whose README names their versions and the step each
one runs.

### Continuous integration time

A run of `.ci/run` must end within 90 minutes on a machine of two
processors and 24 GiB, and should take about half an hour on eight. `make
ci` starts lint with the elaboration check, the unit benches, the
top-level tests, the proofs and the mutant rows at once. They share one
lock file per processor (`dv/ci_slots.sh`), served in the order they are
asked for, and each suite starts its longest runs first, so the processor
count changes only the order and overlap of runs. A job that asks for two
slots (a k-induction, or an identical-netlist mutant row) starts on the
first free one. Each top-level test runs once, in the instrumented build
of the reduced configuration or on the simulator, the mutant rows of the
engine and QR benches take the unchanged bench's outcome from the same
run, and proofs of one design share one model build.

The runs that ended are listed in the following table. Each was made in a
clean clone with an empty HOME, the two-processor runs under `taskset -c
0,1`. Runs before these, on release 1.0 and the early eight-stream trees,
were stopped unfinished on a machine shared with layouts and proofs.

| Tree (21 December 2026) | Processors | Wall time | Result |
|---|---|---|---|
| 550ed27 | those of the CI machine, not known | 2,291 s | passed |
| 1b5f848 | those of the CI machine, not known | 1,522 s | failed on mutant row 50, whose old text stood on two lines after a change of the dispatch unit; since d2b0291 every row names the line its text stands on |
| d2b0291 | 2 | 5,896 s (98 min) | passed; other jobs ran on the other six processors for its first 75 minutes |
| dfe96ad | 8 | 1,314 s (22 min) | passed |
| dfe96ad | 2 | 5,667 s (94 min) | passed, 267 s over the limit of 5,400 s; the machine was otherwise quiet |
| 20b6b62 | 8 | 1,163 s (19 min) | passed, 8,572 s of processor time |
| a29f001 | 2 | 4,233 s (71 min) | passed, 8,292 s of processor time; the machine was otherwise quiet |
| a29f001 | 8 | 1,361 s (23 min) | passed, 9,413 s of processor time |
| d8a2746 (22 December) | 2 | 3,279 s (55 min) | failed: the engine bench's reference took the new K field of the load for a layout error (fixed in 6a33145), and 15 mutant rows of the K-best draw had moved lines or no killing test recorded yet; a first run stopped at its start went on beside it in a removed folder |
| bf8df58 (22 December) | 8 | 1,121 s (19 min) | passed; the mutant table gave 82 passed, 2 waived and 1 open; no other job ran on the machine |

The tree with the K-best mode (bf8df58) was not run on two processors,
because its final form was ready too late for a run of that length. Its
all-processor run took 1,121 s. The two- and all-processor runs of a29f001
differed by a factor of 3.1, which would give about 58 minutes on two
processors, and the two-processor run of d8a2746, whose K-best mutant rows
failed early and whose lane bench still made all three builds per row, took
55 minutes with another run beside it. Both are estimates, not a
measurement of the landed tree.

The all-processor run of a29f001 took 198 s longer than that of 20b6b62,
with 841 s more processor time. Between them only the dispatch checker's
record and the start of two-slot jobs on one slot changed, and which of
them caused the difference was not examined. Nothing else ran on the
machine during either run.

Three changes took the two-processor run under the limit. The reorder
checker of the bench kept its written flags in 4,096 processes, which took
most of the simulator's time in the tests of many cycles
(`throughput_qam4096_4x4` took 66 s before the change and 18 s after it,
each on two processors of its own). The proofs now build each distinct
model once, which saves 8 of 24 builds, one of them of the engine model
(about 125 s of processor time) and four of dispatch models (63 to 93 s).
A job of two slots no longer holds one slot while it waits for the
second. In a two-processor run on 20b6b62, stopped after 30 minutes for
this reason, a mutant row of two slots held one processor idle, with
every job queued behind it, while it waited for the slot of a running
top-level test.

The time each piece held its processor slot in the two-processor run of
a29f001 is listed in the following table. The slots were shared by more
processes than processors at times (the instrumented build runs beside the
slots, and the simulator and some proofs run two threads), so these are
upper figures for the processor time.

| Piece | Time in its slot |
|---|---|
| 24 proofs and their 16 models | 2,487 s, of which the proofs 1,563 s and the model builds 924 s; the three engine proofs 478 s and the ten dispatch proofs 689 s |
| 20 simulator tests | 2,214 s, of which `accuracy_qam16_4x4_soft` 814 s and `graceful_qam64_4x4` 439 s |
| Instrumented build of the reduced configuration | 645 s of wall time, 79 s of it in Verilator's conversion |
| 94 coverage tests | 315 s |
| Unit benches | 1,164 s, of which the engine bench 914 s |
| 69 mutant rows and the 21 unchanged copies they need | 1,787 s, of which row 41 (equivalence proof) 344 s, row 64 (identical netlist) 185 s and row 35 (engine bench) 126 s |
| Lint and elaboration check | 325 s of wall time for Verilator's lint (203 s of processor time); slang and the elaboration check were not timed |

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
| Clock | 533 MHz (1,876 ps) in ASAP7 | missed by 18 ps in the synthesis estimate of the whole design (9,550,813 cells, the engine kept as one block built once, commit 002490c, before the K-best mode), an artifact of the estimate's split of the period at the engine border: timed whole across the borders, the first-leaf path has +1,575.5 ps, and the paths that fail are nets that synthesis leaves unbuffered (Known issues); the sixteen-level engine alone meets it by 7 ps, every other changed unit alone by 5 ps (dispatch unit) to 8 ps (QR unit, after its result register and diagonal cell split), and one K-best lane alone by 35 ps (806,623 cells); release 1.0 met it by 34 ps flat | `make synth SYNTH_UNITS=sit_top SYNTH_KEEP=sit_tse`, `make sta-whole`, `make synth` |
| Clock after layout | 533 MHz (1,876 ps) in ASAP7 | each unit laid out alone at full size, every corner timed against its own port clock: the input, rotation, LLR, register, dispatch, engine and channel memory units pass at WC and BC with no DRC violation and an equivalence proof (worst setup +62.5 ps, engine, worst hold +8.8 ps, channel memory), the channel memory in its third layout after a change to its write sequencer; the QR unit is not laid out (two attempts, the second stopped in clock tree synthesis at −832.8 ps of WC setup slack before repair); the reorder and monitor units, unchanged, passed in release 1.0; the whole design is not laid out | `make pnr-UNIT` |

The four-stream figures above were measured again on the release-2.0
tree in the two-processor run of continuous integration (commit a2b8241,
[Continuous integration time](#continuous-integration-time)), and gave the
same beats, cycles and figures as release 1.0, because four-stream traffic
keeps its 1.0 behaviour.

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
| Unit benches, top-level tests | engine bench 45,589 checks in hard and soft mode (two phases, yield offers every cycle) against an independent reference and exhaustive max-log, 41,520 of them in the four-stream runs and 4,069 in 13 runs of 10 to 16 levels in both bit mappings; QR bench 14 runs, bit-exact for 8x4 and 8x8 and within 3 and 4 LSB of NumPy's float QR; rotation bench 9 runs; input framing bench 5 runs; K-best lane bench 26 runs of both builds against an independent fixed-point reference, every result beat and its offer cycle; 133 top-level tests, 17 of them for five to eight streams, 19 for the K-best mode and 4 for erasures at the shortest cadences | `make test` |
| Formal | 24 proofs: the engine's stack and stop bounds at sixteen levels, its first leaf before any on-time deadline, the dispatch deadline margin, the dispatch rate of one load per 4 cycles for one to eight streams with no late vector, the input admission rule and the registered FIFO head fully proved; dispatch order (depth 25), the dispatch rate with the exact late test (40), reorder delivery (22), reorder delivery across a whole-symbol drop (27, slack 1) and the pool floor with two engines (24) bounded | `make formal` |
| Mutants | 85 rows (deliberate test bugs on copies of the RTL, `dv/mutants/mutants.tsv`), 13 of them drawn from the eight-stream lines, 15 from the K-best mode's lane, dispatch, input, register and QR lines, 3 from the lines that let erasures leave one every four cycles, 2 from the channel memory's idle write sequencer and 3 from the FIFO: 75 killed, rows 41, 59, 75 and 89 proved equivalent with eqy, rows 60, 64 and 83 shown equivalent by identical optimized netlists, rows 61 and 66 waived with their reasons, and row 88 open without a killing test (Known issues) | `make mutants` |
| Coverage | reduced configuration, 108 tests (commit 7e36065): 98.2 % of lines and 95.0 % of branches against 90 %, 189 of 190 cover bins, among them stream counts 1 to 8 by modulation, both byte layouts, four- and eight-column uploads, both shape-mismatch erasures, every commit code, K from 1 to 16 in five bins, both byte layouts in K-best mode and mode changes in both directions; the missed bin, an erasure with early stop, cannot occur under the interface rules and is listed with its reason (`doc/coverage.rst`) | `make ci` (its coverage build is that of `make coverage COVERAGE_CONFIG=small`) |
| Gate level | `eight_identity_hard` (8, 5, 6 and 7 streams) passes on the netlist of the reduced configuration (2,400,819 cells, engine and QR row kept as modules), started from X, with every control output low in reset and known in each of the 5,831 cycles after it; `identity_hard`, `eight_reset_mid` and `eight_commit_errors` pass on the same netlist | `make gls` |

## Known issues

- The K-best unit misses its cell budget after two attempts: one lane
  synthesizes to 806,623 cells and 187,205 registers with 22 single-port
  RAMs and 35 register files (`make synth SYNTH_UNITS=sit_kbest_lane`),
  about 2,420,000 cells for three lanes against 1,800,000. The first
  attempt had 914,166 cells per lane. Later changes reached 694,926 cells,
  but they left a set register of every stage unknown after reset, which
  failed a stage assertion in every top-level test on the simulator, so the
  lane files were returned to the tree of the 806,623-cell figure. The
  frontier of four interleaved vectors with 40-bit PEDs is most of what
  remains (about 96,000 registers per lane), and both are fixed by the
  specification. The lane meets 1,876 ps by 35 ps in the synthesis
  estimate. The unit was synthesized as one lane, the reduced build's size,
  and the whole design was not synthesized or laid out with the lanes.
- Mutant row 88 survives and is kept open (`dv/mutants/README.rst`). Its
  fault loads a due K-best vector into lane 0 when no lane is free, which
  the commit rules make unreachable by reasoning, not by proof, so no test
  through the ports kills it. It needs a test that holds the lanes busy at a
  due vector. The runner counts it apart and does not fail on it, as on a
  test marked as a known failure, and the table has no waiver left for it.
- The proofs of the dispatch and input units assume that no descriptor
  uses the K-best policy, so lane loads and the K-best order rule are
  checked only in simulation, by the bound checkers of both units in every
  top-level test and by the unit's own assertions. No proof covers a lane.
- `kbest_ber_qam64_8x8` runs on the reduced build, so its depth-first
  figure is that of two engines at C = 16 under the reset budget, not that
  of the default build at the product rate.
- A late K-best head waits while the slot gate is closed, as any late head
  does, because the K-best dispatch row alone needs no gate. A K-best symbol
  also loads a first-leaf reserve into its inactive pool, which nothing
  reads.
- The coverage run leaves two reachable points of the new RTL unreached:
  the one-step correction of the start point at the top level of an
  eight-stream K-best tree, and an end token that becomes the head of the
  QR unit's empty result queue. Lines of the K-best fill that a stage's
  parameters make unreachable (stage 1 has no stream above it) are counted
  as missed, because an exclusion by source text would also drop them in
  the other stages (`doc/coverage.rst`). The coverage figures were taken
  on commit 7e36065, before the last area changes of the K-best lane.
- The whole design misses 533 MHz by 18 ps in the synthesis estimate
  (`make synth SYNTH_UNITS=sit_top SYNTH_KEEP=sit_tse`, commit 002490c,
  before the K-best mode; −20 and −21 ps in the two runs before). The
  estimate splits every path that crosses the border of the kept engine
  and gives the engine's side of the first-leaf flags less than a reset
  flop's clock-to-output. Timed whole across the borders (`make
  sta-whole`, the engine's timing model in all 16 places, WC libraries,
  wires per sink as in synthesis), that path has +1,575.5 ps. The paths
  that fail in that run are nets that synthesis leaves unbuffered: the
  load's level count and slot bits cross into 16 engines through one INVx1
  each (−292.6 ps at worst), and the worst path of the design (−1,937.2
  ps) runs through an INVx1 with 78 pins. Swapping the first of these
  inverters for an INVx13 alone gave +970.9 ps, so layout repair is
  expected to close them, but the whole design is not laid out, so its
  clock after layout is not measured. Reset recovery is not timed in that
  run. The whole design was not synthesized again with the K-best lanes.
- Layout (`make pnr-UNIT`, not in continuous integration) lays out each
  unit alone at full size, with its port delays standing for the
  neighbouring units, each corner timed in a mode of its own so that the
  port clock follows that corner's tree. Of the eight units changed for
  eight streams, the input, rotation, LLR, register, dispatch, engine and
  channel memory units pass at WC and BC with no DRC violation and an equivalence proof
  (`doc/results.rst`, Layout). The QR unit is not laid out. Its result now
  leaves output registers and its diagonal cell holds no product wider than
  16x16 bits per stage, the changes aimed at the two late paths of the
  earlier attempts (alone +8 ps in synthesis, 853,967 cells), but the
  layout was not run again, because it needs the machine to itself. Before
  these changes it was not laid out after two attempts. The first was stopped in global placement when
  the machine ran out of memory. The second placed it on wire length
  alone, with the steps before the clock tree timed at WC alone to keep
  its memory near 3.4 GB, and was stopped in clock tree synthesis at
  10.5 GB, where setup missed by 832.8 ps at WC before any repair, mostly
  on the paths from the result read pointer to `rsp_o`. The channel memory
  missed setup at WC by 80.2 ps in its first layout, on the paths from
  the write inputs and the reset to the write pair count, and its second
  attempt with layout settings alone was not routed. Its write sequencer
  now clears the pair count and loads the write result in every idle
  cycle, and its third layout passes (WC setup +136.9 ps).
  The whole design is not laid out.
- The dispatch unit keeps a second hold repair after detailed routing.
  With a port clock per corner the release-1.0 reason for it, the path
  from `ctx_free_i` to `events_o[7]`, meets hold at BC by 23.1 ps without
  it, but the input `vec_i[211]` then misses hold at BC by 1.55 ps at the
  write data of a queue macro, whose clock pin lies 59 ps behind the
  earliest register.
- The dispatch and reorder units route only with their macros in the
  aligned array of `syn/pnr/macro_array.tcl`. The macros' M4 pins lie
  closer to their own supply rails than the spacing rule allows, and the
  same array shifted by 24 nm left 5,204 router violations.
- The routed proofs of the engine and the QR unit took 840 s and 800 to
  900 s of processor time in release 1.0, and both units now hold about
  twice those cells, so their wall-clock budgets are 3,600 s. A proof that
  runs out of its budget fails the unit.
- The LLR unit is pin-bound alone (15,921 port bits) and is laid out at 4 %
  utilization. The macro libraries have a single corner, which both layout
  corners use.
- Mutant row 75, which swaps the two head forms of the FIFO, is proved
  equivalent with eqy for the FIFO alone at depths 3 and 4, with the head
  word compared only after the first write since reset. Before that write
  a swapped FIFO shows another stale word while its valid output is low,
  and its consumers were read, not proved, for that window. The dropped
  read row select of the RAM wrappers has no mutant row, because its
  changed lines hold no candidate line.
- `graceful_target_qam64_4x4` runs two symbols per point, and at 26 dB
  such a sample misses the limit of 1.2 about one time in four (91 of 384
  two-symbol batches of the model-only run). It gave 1.119 on the
  simulator's stimulus and 1.212 on the stimulus that the Verilator build
  draws from the same seed, so it stays marked `known_failure` and a miss
  is counted apart. On the model alone (`make -C dv/model graceful`, 768
  symbols per point over 96 channels) the ratio is 1.041, 1.073 and 1.159
  at 22, 24 and 26 dB, with a 95 % interval of 1.150 to 1.168 at 26 dB,
  while 20 of the 96 channels exceed 1.2 on their own. The extra errors
  come from vectors whose hard-mode search needs more passes than the
  dispatch window gives (mostly near-singular channels). No run of the
  block used more than two symbols per point. The model-only runner
  decides when input beats transfer by the model's reading of the input
  rules, and `graceful_replay_qam64_4x4` compares that reading with the
  block on one seed with two symbols per point only.
- In continuous integration the reduced-configuration tests run only in
  the coverage build and the full-configuration tests only on the
  simulator, so the coverage of continuous integration comes from the
  reduced configuration alone. `make coverage` still builds and runs both
  configurations, and `make test` runs the whole list on the simulator.
- Most soft searches of the graceful-limits test are stopped in their second
  phase by yields (4,104 of 6,144), so their LLR magnitudes are those found
  by then. Every soft search of the 4096-QAM throughput test ends at its
  deadline, 197 of 4,096 still in the hard-mode phase.
- A soft search repeats the passes of its hard-mode search before it looks
  for the counter-hypotheses (72,221 of 344,456 passes on the unlimited
  soft loads of the engine bench).
- Yield stops end with `budget_stop`, so under the default budget the
  BUDGET counter and interrupt bit 8 also count them. POOL_EXHAUSTED tells
  that a pool was too small.
- The soft accuracy figure holds at 20 dB with a clip of 32 and C = 64,
  chosen so that no search reaches its deadline.
- Exact metric ties keep every tied node, because the tie rule needs them,
  so a vector whose axes all lie halfway between points searches the whole
  tied subtree (`soft_ties` uses up to 256 passes per vector at QPSK).
- The formal proofs of dispatch order, reorder delivery with and without a
  drop, and the pool floor are bounded (depths 25, 22, 27 and 24). The drop
  proof holds for a slack of 1, the shortest cadence and lead, and results
  of the watched slot only. The dispatch proofs do not drive yield offers.
  The first-leaf proof of the engine assumes the soft bound at its maximum
  before the first leaf, which a bench assertion checks in every test.
- The row "deadline reached before any leaf" of the error table cannot
  occur (`doc/formal.rst`, Deadline margin). `err_no_leaf_bound` checks
  that no search ends without a leaf while searches end at their deadlines.
- Mutant row 41 is proved equivalent with eqy only at a reduced size (2
  engines of 2 contexts, a queue of 4), with the engines' free flags taken
  as registers that reset to free. Row 3 (σ one LSB high for seven noise
  variance codes) is killed by `mut_sigma_scale`, in which 10 of 512 beats
  differ. Row 38 repeats the line and fault of row 27. Rows 30 and 49 left
  the table because the timing changes rewrote their lines. Rows 52 to 56
  were drawn from the lines those changes added, and all five are killed.
  Row 70, the reset value of the next-erasure flag, changes no output and
  is killed only by the dispatch unit's assertion `a_next_erasure_shown`.
  Rows 70 to 72 hold two control rows and one data row, because the
  next-erasure lines held a single data line.
- The coverage run leaves out the two accuracy targets, the index wrap
  test and the eight-stream accuracy check (`dv/coverage/skipped.list`),
  which run on the simulator in `make test` and in continuous integration.
  The cover bin "erasure with early stop" cannot be hit under the
  interface rules. The coverage tool counts no hit on 53 branch points
  and 5 lines of functions in its generated model, so they read as missed
  whatever the stimulus (`doc/coverage.rst`). The full configuration's
  coverage build was not run on the eight-stream tree. The testbench sorts
  an erased beat by the shape of the upload that last started on its
  symbol's bank, and an upload refused with a bank error leaves that shape
  unchanged (`cov_refused_shape`).
- The counter wrap after 2^31 idle cycles is proved for the admission rule
  at an 8-bit counter (`make formal`, `ingress_admit`) and not simulated at
  32 bits.
- `make gls` runs one test of the reduced configuration on a netlist in
  which the engine and the QR row are kept as modules, without cell timing
  and without the bench's bound property checkers. Synthesis takes 469
  register bits without reset to power up at their constant values.
- At 8x8 64-QAM under the default budget every search of
  `eight_qam64_throughput` is stopped early, and `eight_ber_qam64` gives a
  BER of 1.758e-2 against 0 for the search that nothing stops, on one
  symbol. Sixteen-level 64-QAM trees need far more passes than the dispatch
  window of the product rate gives.
- `eight_qpsk_accuracy` runs on the reduced configuration (2 engines) with
  D = 30,000 and C = 255, so that no search is stopped. It checks the
  unlimited-budget decision and LLRs, not the product rate.
- In `eight_mixed_mod`, `eight_near_singular` and `eight_reset_mid` some
  searches reach their deadlines (18, 16 and 44 by the counters). Their
  beats are checked against the model only, not against exhaustive ML.
  `eight_ties` ties an axis with a probability of 1/8, because every tied
  axis doubles the tied leaves that a search must visit.
- The engine bench checks soft 8x8 QPSK against exhaustive max-log on only
  27 metric sets, and its deep loads are run without a limit only when the
  reference finishes them within 2,000 passes (6,000 for 8x8 QPSK).
- The diagonal cell of the QR unit keeps the squares (up to 24x24 bits) and
  products (24x26 and 24x20 bits) of release 1.0, one multiply deep per
  stage but wider than 16x16. The unit meets the clock alone (+38 ps).
- The dispatch rate of one load per 4 cycles is proved for one to eight
  streams with no late vector (`sched_rate`), and with the exact late test
  only to a depth of 40 cycles (`sched_rate_bmc`), and the proofs say
  nothing of whether the engines free their contexts that fast. The bound
  checker of the dispatch unit watches the rate in every top-level test
  while a context is free and the head is searchable, in time and inside
  the slot gate. After nine such cycles with vectors waiting in the queue
  a load must leave at least once every 4 cycles (`a_sched_rate`), and
  every load must leave 10 cycles after its vector was accepted or 4
  cycles after the load before it, whichever is later, when these
  conditions held since the acceptance (`a_sched_rate_latency`). Both held
  in 113 top-level tests on the simulator. No test keeps vectors waiting
  with a context free for nine cycles, because the contexts are the limit
  and a freed context is loaded at once, so `a_sched_rate` checked none of
  the 150,642 loads and is checked by its proofs alone;
  `a_sched_rate_latency` checked 72,647 of them (65,538 in
  `rev4_index_wrap`). The equivalence proof of mutant row 41 leaves out the
  coefficient fields of a load, because with them it did not finish in
  2,400 s (`doc/formal.rst`, Mutant row 41).
- The dispatch, register and channel memory units meet the clock alone by
  only 5, 6 and 7 ps in the synthesis estimate (`make synth`, commit
  d2b0291), and the unchanged reorder unit by 5 ps. Naming the dispatch
  unit's erasure condition once kept its function but moved its estimate
  from +10 to +5 ps, on a latest path in the prepare pipeline that the
  change does not touch. The channel memory's latest path now runs from
  its read bank register to the Q^H read data outputs.
- `soft_ties` drew every negative constellation point as the largest sample
  before the eight-stream work (an unsigned draw). The draw is mended, and
  the earlier figures of that test rested on the saturated stimulus.
- `rtl/sit_tse.sv` holds about 600 lines of logic, at the limit for one
  file.
- Release 1.0 issued at most one erasure result every 6 cycles, so at a
  cadence of 4 or 5 a run of erased vectors left as missing beats. The LLR
  unit now grants the erasure waiting behind the current one with its last
  beat, so erasures leave one every 4 cycles, and `err_late_dispatch`,
  `err_no_leaf` and `err_no_leaf_bound` give flagged erasures where they
  gave missing beats.
- The run times in the documents were measured while the machine was
  loaded by other jobs, so they are upper figures.
- Long simulator runs of the accuracy tests on a loaded machine printed a
  note that the simulator had started a run anew after an internal fault
  of its own. The tests passed, but such a restart may repeat processor
  time. It was not seen on short tests and not examined further
  (`tools/README.rst` names the simulator).
