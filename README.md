# Situla-SD

Situla-SD is a MIMO sphere detector in SystemVerilog for up to four spatial
streams and eight receive antennas, BPSK to 4096-QAM per stream, and 1,024
subcarrier vectors per OFDM symbol. It hands out one beat of 48 LLRs per
vector at a fixed latency D and cadence C that never move with the data. The
clock target is 533 MHz in ASAP7. This release gives hard output (every LLR
is ±clip with the sign of the ML decision). The soft search and the pooled
node budget are not built yet.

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
  the best child and per-level modulation. With an unlimited budget the
  decision equals the exhaustive ML decision under the fixed-point metric.
- Per-vector pass cap, and deadline stops that keep every output beat at
  T0 + D + nC. Stopped searches give early-stop beats, and late or missing
  vectors give flagged erasure beats.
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

This is the command that continuous integration runs. It took 14 minutes on
8 cores from a clean clone. `make lint` runs Verilator with `-Wall` and
slang on the RTL. `make test` runs the unit benches of the search engine and
the QR decomposition and the top-level tests (`dv/tests/tests.list`), which
check every output beat, its cycle and every APB response against the
reference model in `dv/model`. `make elab` checks the elaborated design for
latches, combinational loops and undriven or multiply driven nets. `make
formal` runs the SymbiYosys proofs and `make mutants` the mutant table
(deliberate one-line faults, each applied to a copy of the RTL). `make
coverage` and `make synth` run the line and branch coverage and the
synthesis of each unit. The commands of the team's simulator and synthesis
tools are kept in `tools/`, whose README names their versions and the step
each one runs.

## Measured results

The results against the customer's targets are listed below. Each names the
make target that measured it.

| Target | Customer's figure | Measured | Make target |
|---|---|---|---|
| Timing | zero variation of D and C | 0 cycles in D and in C over every beat of the random tests | `make test` |
| Accuracy, hard decisions | ≥ 99.9 % equal to float exhaustive ML, 20,000 Rayleigh 4x4 16-QAM vectors | 99.932 % (20,466 of 20,480), 17 dB, test `accuracy_qam16_4x4` | `make test` |
| Accuracy, LLRs | within 1 LSB on 99 % of unclipped bits | not measured, no soft output | none |
| Throughput | 1,024 vectors per 6,400 cycles, 4x4 4096-QAM soft mode | hard mode only: 4 symbols at 6,400 cycles, no vector erased or missing, test `throughput_qam4096_4x4`; soft mode not measured | `make test` |
| Graceful limits | BER within 1.2x of unlimited budget, 4x4 64-QAM | not measured, no pooled budget and no soft output | none |
| Clock | 533 MHz (1,876 ps) in ASAP7 | every unit alone meets the estimate, the whole design misses it by 285 ps (estimate, 2.5 million cells) | `make synth` |

The verification figures are listed below.

| Check | Result | Make target |
|---|---|---|
| Engine bench, QR bench, top-level tests | engine bench 6,971 result checks, QR bench 9 runs, 66 top-level tests, all passing | `make test` |
| Formal | 7 proofs pass: the engine's stack bound and stop bound fully proved, dispatch order and reorder delivery bounded (depth 25 and 22) | `make formal` |
| Mutants | 29 of 30 killed, 1 waived with its reason (deliberate test bugs on copies of the RTL, `dv/mutants/mutants.tsv`) | `make mutants` |
| Coverage | 99.8 % of lines and 96.2 % of branches against 90 %, 67 of 70 cover bins, from the passing small-configuration tests only (`doc/coverage.rst`) | `make coverage` |

## Known issues

- Soft output is not built: the counter-hypothesis metrics, the threshold
  unit, the soft LLRs and the early-stop keep mode. The soft-mode
  throughput target and the LLR accuracy target are therefore unmeasured.
- The pooled node budget is not built. The pooled policy behaves as the
  per-vector cap, the graceful-limits target is unmeasured, and design
  review row 9 has no test.
- PEDs carry 12 fraction bits. The fixed-point study shows that hard
  decisions at 1024-QAM and 4096-QAM lose accuracy at high SNR (4096-QAM
  1x1 at 50 dB: symbol error rate 0.203 against 0.023 in floating point),
  and that 20 fraction bits remove the loss. The change touches the engine
  metric, the derivation of the clip radius and the model.
- The whole design misses 533 MHz by 285 ps in the synthesis estimate
  (`make synth SYNTH_UNITS=sit_top`). The latest path runs inside the search
  engine from stage 2 to stage 3. Place and route and equivalence checking
  (`make pnr`) are not yet built.
- The enumeration of the search is exact only while the center error is
  below one point spacing. A saturated center (near-singular channels) can
  give a decision other than the exhaustive one (design review row 17).
- The window flags that replace a plain time compare after a long idle input
  are covered by a test with a short idle gap only. The counter wrap after
  2^31 idle cycles is not simulated.
- No test reaches the error-table row "deadline reached before any leaf",
  because the dispatch bound gives every dispatched vector time for its
  first leaf.
- A matrix of an upload that is discarded at a channel flip, but already
  inside the QR unit, is still written when its result arrives. The input
  section does not yet state what happens when its bank has meanwhile
  drained and started a new upload.
- Mutant row 22 is waived as equivalent by reading the code. No
  equivalence tool was run on it.
- The formal proofs of the dispatcher and the reorder buffer are bounded,
  and the bounded reorder proof ends before the first possible drop.
- `make coverage` is not yet part of continuous integration. Every
  full-configuration test ends with a crash (exit 139) in the coverage build,
  so the figures come from the small configuration only, and three cover
  bins are never hit (erasure together with early stop, one QPSK stream, two
  BPSK streams).
- The coverage, formal and mutant runs were measured while the machine was
  heavily loaded, so their run times in the documents are upper figures.
- The test `accuracy_qam16_4x4` spends most of its run time in the vector
  generator's exhaustive ML over 20,480 vectors.
