# Situla-SD

Situla-SD is a soft-output MIMO sphere detector in SystemVerilog for up to
eight spatial streams and eight receive antennas, BPSK to 4096-QAM per
stream up to four streams and BPSK to 64-QAM beyond, and 1,024 subcarrier
vectors per OFDM symbol. It hands out one beat of 48 max-log LLRs per
vector at a fixed latency D and cadence C that never move with the data.
The clock target is 533 MHz in ASAP7. The tree holds release 1.0 extended
to eight streams. Traffic and descriptors of up to four streams keep the
release-1.0 formats and timing. The eight-stream build is not released
yet, so the VERSION register still reads 0x00010000.

```
 s_axis 256b --> sit_ingress --+--> sit_qrd -----------> sit_chmem (bank 0, bank 1)
                               |                          | Q^H row pairs| R records
                               +--> sit_rot <-------------+              |
                                       | rotated vectors                 |
                                       v                                 v
                                    sit_sched (vector queue, prepare, dispatch, pools, yields)
                                       | context loads, stops    ^ pass, leaf and yield offers
                                       v                         |
                                    sit_tse x 16 (4 contexts each)
                                       | results, 4 beats each
                                       v
                                    sit_llr ---------> sit_reorder (ROB, timed egress) --> m_axis 384b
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
`make lint elab`, then the tests, `make formal` and `make mutants` side by
side. The three share one lock file per processor, so that no more runs
go at once than there are processors and no proof or test is crowded past
its wall-clock limit, and each starts its longest runs first. Every
top-level test runs once. The coverage build (Verilator, instrumented) of
the reduced configuration runs every reduced-configuration test but those
of `dv/coverage/skipped.list`, decides whether it passes and gives the
coverage. The full-configuration tests and the skipped ones run on the
simulator, because the instrumented full configuration (sixteen engines of
sixteen levels) takes longer to build than all the tests it would run. The
unit benches of the search engine, the QR decomposition, the rotation and
the input framing run beside them. The reference
model is built once for all builds and runs of a suite. No check depends on
the number of processors. The measured times are given in
[Continuous integration time](#continuous-integration-time).

`make lint` runs Verilator with `-Wall` and slang on the RTL. `make test`
runs the unit benches beside the top-level tests on the simulator (`dv/tests/tests.list`, longest first after
`dv/tests/tests.seconds`), which check every output beat, its cycle and
every APB response against the reference model in `dv/model`. `make elab`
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
processors and 24 GiB, and should take about half an hour on eight. The
runs below were made in clean clones with an empty HOME on a machine of
eight processors that other simulation and synthesis jobs kept at a load
average of 10 to 60, so every wall time is an upper figure. The runs are
listed in the following table.

| Run | Tree | Processors | Wall time | Result |
|---|---|---|---|---|
| 1 to 3 | release 1.0 with the CI changes (18d2330) | 2 and 8 | none finished | run 3 (2 processors) had used 5,109 s of processor time after 44 minutes and was projected at 95 to 105 minutes |
| 4 | eight streams (62b7d90) | 2 (`taskset -c 0,1`) | stopped after 50 minutes, unfinished | lint and elaboration 10 minutes, engine bench 1,488 s and QR bench 420 s passed, the two coverage builds still compiling |
| 5 | eight streams (62b7d90) | 6 (`taskset -c 2-7`) | stopped after 50 minutes, unfinished | lint and elaboration passed, all 21 proofs passed, the four unit benches passed, the three simulator tests passed with the four-stream accuracy figures unchanged; the instrumented full configuration was still compiling after 45 minutes |
| 6 | eight streams (3fb396b) | 8 | not finished after 39 minutes | the tests and mutants of `make ci` only (`make test-ci mutants`), as lint, elaboration and proofs had passed in run 5 on the same RTL; the 19 simulator tests passed in 27 minutes, the four unit benches passed (engine bench 1,208 s), the reduced coverage build took 27 minutes and 85 of its 86 tests passed within 2 minutes after it, and `eight_qpsk_accuracy` was still running there after 9 minutes (it now runs on the simulator); every mutant row ended as recorded but row 35, whose engine bench run on the unchanged copy passed the former limit of 900 s (now 3,000 s) |

After run 5 the full-configuration tests of continuous integration moved
to the simulator and the coverage to the reduced configuration alone. After
run 6 the eight-stream accuracy check left the coverage build, one
generator test was added for a cover bin, and the wall-clock limits of a
test run and a mutant run were raised. No complete run of the final tree
has been measured. No
run has shown the 90-minute limit on two processors, and on the
eight-stream tree that limit is missed by far (Known issues).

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
| Clock | 533 MHz (1,876 ps) in ASAP7 | release-1.0 tree: the whole design meets the synthesis estimate by 34 ps (4,279,377 cells), and every unit alone meets it; eight-stream tree: every changed unit alone meets it, the sixteen-level engine by 7 ps with 515,925 cells (2.33 times the 1.0 engine, budget 2.5), and the whole design is not synthesized | `make synth` |
| Clock after layout | 533 MHz (1,876 ps) in ASAP7 | release-1.0 tree: all 10 units laid out alone at full size pass at WC and BC with no DRC violation and an equivalence proof; the worst setup slack is +29.2 ps (input unit) and the worst hold slack +1.3 ps (dispatch unit); the whole design is not laid out; no unit changed for eight streams has been laid out again | `make pnr` |

The four-stream figures above were measured on the release-1.0 tree. On
the eight-stream tree the same tests pass (same beats, cycles and
figures, as four-stream traffic keeps its 1.0 behaviour); the tree's last
full run is given under [Continuous integration
time](#continuous-integration-time).

The eight-stream build has no customer figure, so it is measured by its
own acceptance checks, listed below (`doc/results.rst`, Eight streams).

| Check | Measured | Make target and build |
|---|---|---|
| 8x8 64-QAM soft, default budget, 1,024 vectors per 6,400 cycles | 3 symbols, none erased, missing or without a leaf, 0 cycles of variation in D and C, test `eight_qam64_throughput` | `make test`, simulator, full configuration |
| 8x8 QPSK, unlimited budget, against NumPy's float exhaustive ML over 65,536 candidates (thresholds of the four-stream targets, 99.9 % and 99 %) | hard decisions equal on 4,096 of 4,096 vectors (100 %), 17,235 of 17,235 unclipped LLRs within 1 LSB of float max-log (100 %), test `eight_qpsk_accuracy` | `make test`, simulator, reduced configuration |
| 8x8 64-QAM, default budget, BER against the search that nothing stops | 1.758e-2 against 0 on one symbol at 30 dB, reported without a limit, test `eight_ber_qam64` | `make test`, simulator, full configuration |
| Pooled budget at eight streams, 1,024 vectors | the first-leaf reserve of 16,384 passes equals the model's, a pool of 16,383 is refused, test `eight_pool_reserve` | `make test`, simulator, full configuration |

The verification figures are listed below.

| Check | Result | Make target |
|---|---|---|
| Unit benches, top-level tests | engine bench 45,589 checks in hard and soft mode (two phases, yield offers every cycle) against an independent reference and exhaustive max-log, 41,520 of them in the four-stream runs and 4,069 in 13 runs of 10 to 16 levels in both bit mappings; QR bench 14 runs, bit-exact for 8x4 and 8x8 and within 3 and 4 LSB of NumPy's float QR; rotation bench 9 runs; input framing bench 5 runs; 105 top-level tests, 14 of them for eight streams | `make test` |
| Formal | 21 proofs: the engine's stack and stop bounds, its first leaf before any on-time deadline, the dispatch deadline margin, the input admission rule and the registered FIFO head fully proved; dispatch order (depth 25), reorder delivery (22), reorder delivery across a whole-symbol drop (27, slack 1) and the pool floor with two engines (24) bounded | `make formal` |
| Mutants | 61 rows (deliberate test bugs on copies of the RTL, `dv/mutants/mutants.tsv`), 13 of them drawn from the eight-stream lines: 55 killed, rows 41 and 59 proved equivalent with eqy, rows 60 and 64 shown equivalent by identical optimized netlists, rows 61 and 66 waived with their reasons | `make mutants` |
| Coverage | release-1.0 tree: 99.6 % of lines and 96.7 % of branches against 90 %, 68 of 70 cover bins with 2 missed bins listed with their reasons (`doc/coverage.rst`); eight-stream tree: see [Continuous integration time](#continuous-integration-time) | `make coverage` |
| Gate level | `identity_hard` passes on the netlist of the reduced configuration (1,070,666 cells), started from X, with every control output known after reset | `make gls` |

## Known issues

- The whole-design clock of 533 MHz is met in the synthesis estimate only
  (`make synth SYNTH_UNITS=sit_top`, +34 ps). The whole design is not laid
  out. Two nets are left to layout to buffer: the cycle count to the slot
  phase copies of the engines (177 register inputs), and the read pointer
  of the rotation unit's output buffer, which synthesis joins with the
  dispatch queue's write pointer and which selects the next head (−909 ps
  in the path report before repair).
- `make pnr` (not in continuous integration) lays out the ten units one
  at a time, at full size, with their port delays standing for the
  neighbouring units, and the engine as one of the sixteen. The whole
  design and a reduced configuration of it are not laid out. All ten units
  pass (`doc/results.rst`, Layout), and together they took 146 minutes,
  the QR unit 56 and the engine 45, on a shared machine.
- The dispatch unit meets hold at BC by only 1.3 ps at `events_o[7]` (the
  deadline-stop event), whose path from the input `ctx_free_i` holds no
  register because the event is specified in the cycle of the stop. It is
  held by a second hold repair after detailed routing, which aims at zero
  slack. The virtual clock of the ports takes one latency for both corners
  (152 ps from the BC tree, 321 ps from the WC tree), so every path from an
  input port to an output port loses about 170 ps at BC hold and at WC
  setup.
- The dispatch and reorder units route only with their macros in the
  aligned array of `syn/pnr/macro_array.tcl`. The macros' M4 pins lie
  closer to their own supply rails than the spacing rule allows, and the
  same array shifted by 24 nm left 5,204 router violations.
- The routed proofs of the engine and the QR unit need about 1,400 to
  2,400 s and 800 to 900 s of processor time. On a heavily loaded machine
  they can run out of their wall-clock budgets (2,700 s and 1,800 s) with no
  answer, which fails the unit, as the engine's did once on older RTL.
- The LLR unit is pin-bound alone (15,921 port bits) and is laid out at 4 %
  utilization. The macro libraries have a single corner, which both layout
  corners use.
- The mutant table has no rows on the lines of the FIFO.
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
- The coverage run leaves out the two accuracy targets, the index wrap
  test and the eight-stream accuracy check (`dv/coverage/skipped.list`),
  which run on the simulator in `make test` and in continuous integration. The cover bin "erasure with early stop" is never hit
  (`doc/coverage.rst`). With random stream counts of 1 to 8 the bin of
  three streams with a 1024-QAM stream was no longer drawn, so
  `gen_file@qam1024_3x4` builds it, and the bin of one 64-QAM stream is now
  drawn. On the eight-stream tree the reduced-configuration coverage of
  continuous integration gave 99.7 % of lines and 96.7 % of branches, with
  every cover bin hit or listed. The earlier crash
  of the full coverage build was not reproduced, and its cause is unknown.
- The counter wrap after 2^31 idle cycles is proved for the admission rule
  at an 8-bit counter (`make formal`, `ingress_admit`) and not simulated at
  32 bits.
- `make gls` runs only `identity_hard` on the reduced netlist, without cell
  timing and without the bench's bound property checkers. It was not run
  again after its model sources stopped taking the pass-count program,
  which has its own `main`.
- Continuous integration does not end within 90 minutes on two
  processors, nor near half an hour on eight
  ([Continuous integration time](#continuous-integration-time)). On the
  eight-stream tree lint and elaboration take 10 minutes, the instrumented
  build of the reduced configuration about 30 minutes, the engine bench
  and the three engine proofs about 25 minutes each, all on a loaded
  machine. No complete run of `.ci/run` on this tree has been measured.
- Eight streams: the whole eight-stream design has not been synthesized
  (the hierarchical run with the engine kept as one block), no changed unit
  has been laid out again, the gate-level run and the coverage of the
  eight-stream tree have not been measured, and the release number is
  still 1.0.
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
- The cover point of the stream count still holds the bins of one to four
  streams. Cover points for five to eight streams, both byte layouts,
  eight-column uploads, the shape-mismatch erasure and the new commit code
  are not written yet.
- The diagonal cell of the QR unit keeps the squares (up to 24x24 bits) and
  products (24x26 and 24x20 bits) of release 1.0, one multiply deep per
  stage but wider than 16x16. The unit meets the clock alone (+38 ps).
- The engine relies on the commit check for at most three label bits per
  level beyond eight levels, and no engine assertion checks it.
- Dispatch at one load per 4 cycles for every stream count is shown by the
  cover of two 16-level loads two cycles apart and by
  `eight_qam64_throughput`, not proved as a property. The equivalence proof
  of mutant row 41 no longer watches the coefficient fields of a load,
  which reach no stop logic by reading of the RTL.
- The channel memory meets the clock alone by 3 ps and the register unit by
  2 ps, in the synthesis estimate.
- The model's cross-check with the QR bench's own model
  (`make -C dv/model check`, `check_qrd.py`) still packs the four-stream
  result record and has not been run on the eight-stream tree.
- `soft_ties` drew every negative constellation point as the largest sample
  before the eight-stream work (an unsigned draw). The draw is mended, and
  the earlier figures of that test rested on the saturated stimulus.
- The run times in the documents were measured while the machine was
  loaded by other jobs, so they are upper figures.
