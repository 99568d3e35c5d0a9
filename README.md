# Situla-SD

Situla-SD is a soft-output MIMO sphere detector in SystemVerilog for up to
four spatial streams and eight receive antennas, BPSK to 4096-QAM per
stream, and 1,024 subcarrier vectors per OFDM symbol. It hands out one beat
of 48 max-log LLRs per vector at a fixed latency D and cadence C that never
move with the data. The clock target is 533 MHz in ASAP7.

```
 s_axis 256b --> sit_ingress --+--> sit_qrd -----------> sit_chmem (bank 0, bank 1)
                               |                          | Q^H rows     | R records
                               +--> sit_rot <-------------+              |
                                       | rotated vectors                 |
                                       v                                 v
                                    sit_sched (vector queue, prepare, dispatch, deadlines)
                                       | context loads, stops    ^ pass and leaf events
                                       v                         |
                                    sit_tse x 16 (4 contexts each)
                                       | results, 4 beats each
                                       v
                                    sit_llr ---------> sit_reorder (ROB, timed egress) --> m_axis 384b
 APB4 <--> sit_regs (descriptors, interrupt) <---- sit_mon (counters)
```

## Features

- AXI4-Stream input of channel matrices (8x4 complex, four beats, with
  upload markers) and data vectors (one beat), AXI4-Stream output of 48
  8-bit LLRs per vector in subcarrier order.
- APB4 descriptors (stream and antenna counts, per-stream modulation and
  noise variance, LLR scale and clip, bit-label tables, budget policy, D, C)
  applied at a programmed symbol index, with commit checks, serial
  derivation of σ, the LLR multiplier and the clip radius, status, error
  and deadline counters and an interrupt. The register header is
  `include/sit_regs.h`.
- Two channel banks with a symbol-indexed swap, held or erased uploads as
  the bank states require, and erasure of symbols whose channel is not
  ready.
- Sorted MMSE QR decomposition, one matrix every 24 cycles.
- Sixteen single-tree-search engines with four interleaved contexts each,
  Schnorr-Euchner enumeration corrected by the pruning metric, one stored
  node per tree level, radius shrinking, continuous pruning, forwarding of
  the best child and per-level modulation. PEDs carry 20 fraction bits.
  Every pass checks whether its children are ordered, so the pruning is
  safe for any channel, near-singular ones included.
- Soft output: 48 counter-hypothesis metrics per context, clamped at the
  clip radius and used for pruning, a threshold unit per engine that
  recomputes the bound and the thresholds of every stored node four cycles
  after a leaf, and max-log LLRs scaled, rounded, raised from zero and
  clipped twelve bits per cycle. With an unlimited budget the decision and
  every unclipped LLR equal those of an exhaustive search under the same
  fixed-point metric.
- Node budget: unlimited, a cap per vector, or a pool per symbol (the reset
  value, 102,400 passes) with a reserve of one pass per level for every
  vector without a leaf, and budget stops of the leaf holders when a pool
  reaches its reserve. Deadline stops keep every output beat at
  T0 + D + nC. Stopped searches give early-stop beats, with clipped or kept
  soft metrics as programmed, and late or missing vectors give flagged
  erasure beats.
- Reorder buffer with a slack of 16 beats and a whole-symbol drop under
  sustained backpressure.

The interface is specified in `doc/interface.rst`, the architecture in
`doc/architecture.rst` and the design review in `doc/design_review.rst`.
Measured results are in `doc/results.rst`, `doc/fixed_point.rst`,
`doc/coverage.rst` and `doc/formal.rst`.

## Build and test

```
make lint test elab formal mutants
```

This is the command that continuous integration runs. It took 21 minutes on
8 cores from a clean clone. `make lint` runs Verilator with `-Wall` and
slang on the RTL. `make test` runs the unit benches of the search engine and
the QR decomposition and the top-level tests (`dv/tests/tests.list`), which
check every output beat, its cycle and every APB response against the
reference model in `dv/model`. `make elab` checks the elaborated design for
latches, combinational loops and undriven or multiply driven nets. `make
formal` runs the SymbiYosys proofs and `make mutants` the mutant table
(deliberate one-line faults, each applied to a copy of the RTL). `make
coverage` and `make synth` run the line and branch coverage and the
synthesis of each unit. `make pnr` lays out each unit in ASAP7 at two
corners and proves every routed netlist equal to its RTL (`syn/pnr`); it is
not part of continuous integration. The commands of the team's simulator,
synthesis, router and equivalence checker are kept in `tools/`, whose
README names their versions and the step each one runs.

## Measured results

The results against the customer's targets are listed below. Each names the
make target that measured it, and `doc/results.rst` gives the conditions.

| Target | Customer's figure | Measured | Make target |
|---|---|---|---|
| Timing | zero variation of D and C | 0 cycles in D and in C over every beat of the random and target tests | `make test` |
| Accuracy, hard decisions | ≥ 99.9 % equal to float exhaustive ML, 20,000 Rayleigh 4x4 16-QAM vectors | 100.000 % (20,480 of 20,480) in soft mode at 20 dB, test `accuracy_qam16_4x4_soft`; 99.946 % in hard mode at 17 dB, test `accuracy_qam16_4x4` | `make test` |
| Accuracy, LLRs | within 1 LSB of float max-log on 99 % of unclipped bits | 100.000 % (192,365 of 192,365), test `accuracy_qam16_4x4_soft` | `make test` |
| Throughput | 1,024 vectors per 6,400 cycles, 4x4 4096-QAM soft mode | 4 symbols at 6,400 cycles, no vector erased, missing or without a leaf, test `throughput_qam4096_4x4_soft` | `make test` |
| Graceful limits | BER within 1.2x of unlimited budget, 4x4 64-QAM | ratio 1.000 at 22, 24 and 26 dB, test `graceful_qam64_4x4` | `make test` |
| Clock | 533 MHz (1,876 ps) in ASAP7 | every unit alone meets the estimate; the whole design misses it by 141 ps (estimate, 4.2 million cells) | `make synth` |
| Clock after layout | 533 MHz (1,876 ps) in ASAP7 | 6 of 10 units pass at both corners with no DRC violation and a proof; the engine meets +80.5 ps setup at WC and +7.9 ps hold at BC without a proof (no answer); the reorder unit misses on DRC; QR and scheduler not laid out | `make pnr` |

The verification figures are listed below.

| Check | Result | Make target |
|---|---|---|
| Engine bench, QR bench, top-level tests | engine bench 13,215 result checks in hard and soft mode against a reference search and exhaustive max-log, QR bench 9 runs, 85 top-level tests, all passing | `make test` |
| Formal | 13 proofs pass: the engine's stack bound and stop bound and the input admission rule across the counter wrap fully proved, dispatch order, reorder delivery and the pool floor bounded (depth 25, 22 and 24) | `make formal` |
| Mutants | 35 of 37 killed, 2 waived with their reasons (deliberate test bugs on copies of the RTL, `dv/mutants/mutants.tsv`) | `make mutants` |
| Coverage | 99.8 % of lines and 96.2 % of branches against 90 %, 67 of 70 cover bins, measured before the soft search and the pools were built (`doc/coverage.rst`) | `make coverage` |

## Known issues

- The whole design misses 533 MHz by 141 ps in the synthesis estimate
  (`make synth SYNTH_UNITS=sit_top`, 4,191,758 cells), although every unit
  meets it alone. The latest path runs through a product of the QR row
  unit. Three changes were tried: moving the clip compare of the LLR unit
  (280 to 238 ps), splitting its metric difference (238 to 141 ps) and
  splitting the QR row products (176 ps, reverted).
- `make pnr` (not in continuous integration) has laid out eight of the ten
  units, one at a time with their port delays standing for the
  neighbouring units, and the whole design is not laid out. The channel
  memory, ingress, rotation, register, LLR and monitor units pass at both
  corners with no DRC violation and an equivalence proof
  (`doc/results.rst`, Layout).
- The engine (`sit_tse`) closes timing and routing after layout, but the
  equivalence checker gave no answer on it within 30 minutes, so it fails.
  That run still had 50 ps of hold uncertainty and 49,459 hold buffers.
- The reorder unit misses after two attempts. The router left 1,029 DRC
  violations at 50 % utilization and 2,079 at 30 %, nearly all on M4.
- The LLR unit is pin-bound alone (15,921 port bits) and is laid out at 4 %
  utilization. The QR unit is not laid out, because its
  stand-in, one row processor, does not synthesize alone (its tag type
  parameter defaults to one bit). The scheduler was not laid out for lack
  of time.
- The attempts of `make pnr` took about 127 minutes on the shared machine,
  the engine alone 66, so the budget of well under an hour is not met.
- The macro libraries have a single corner, which both layout corners use.
- A soft search of a large tree needs more passes than the hundred per
  vector that 16 engines give at one symbol per 6,400 cycles. Every search
  of the soft throughput test ends at its deadline, and in the
  graceful-limits test the deadline, not the pool, stops nearly every
  search, so the bit error rate is 1.7 to 5.1 times that of a search
  without any stop (`doc/results.rst`, Graceful limits).
- The soft accuracy figure holds at 20 dB with a clip of 32 and C = 64,
  chosen so that no search reaches its deadline. At 17 dB with a clip of
  127 the model needs up to 7,000 passes for some vectors, which the
  reorder window allows only at C = 128 or more.
- Exact metric ties keep every tied node, because the tie rule needs them,
  so a vector whose axes all lie halfway between points searches the whole
  tied subtree (`soft_ties` uses up to 256 passes per vector at QPSK).
- No top-level test reaches the error-table row "deadline reached before any
  leaf", because the dispatch bound gives every dispatched vector time for
  its first leaf. The engine bench does stop searches before their first
  leaf.
- The counter wrap after 2^31 idle cycles is proved for the admission rule
  at an 8-bit counter (`make formal`, `ingress_admit`) and not simulated at
  32 bits.
- Mutant row 41 is waived as equivalent by reading the code. No
  equivalence tool was run on it. Mutant row 3 (sigma one LSB high for four
  noise variance codes) survives every test and is waived. Row 38 repeats
  the line and fault of row 27.
- The formal proofs of the dispatcher, the reorder buffer and the pool
  floor are bounded. The bounded reorder proof ends before the first
  possible drop, and the pool proof covers one engine.
- `make coverage` is not part of continuous integration, and its figures
  were measured before the soft search and the pools were built. Every
  full-configuration test then ended with a crash (exit 139) in the
  coverage build, so the figures come from the small configuration only.
- The coverage, formal and mutant run times in the documents were measured
  while the machine was loaded, so they are upper figures.
