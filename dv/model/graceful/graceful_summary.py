#!/usr/bin/env python3
# ============================================================================
# graceful_summary.py : pooled BER ratios of model-only graceful runs
# ============================================================================

import math
import re
import statistics
import sys

POINT = re.compile(r"^point seed (\d+) snr ([\d.]+) bits (\d+) BER [\d.]+ \((\d+) errors, "
                   r"(\d+) erased, (\d+) early-stop beats\) unstopped BER [\d.]+ \((\d+) errors\)")
SYMBOL = re.compile(r"^symbol seed (\d+) snr ([\d.]+) sym \d+ t0 \d+ bits \d+ errors (\d+) "
                    r"ref_errors (\d+)")
SYMBOLS = re.compile(r"^sit_model_graceful: seed (\d+), (\d+) symbols per point")
ENDS = re.compile(r"^ends seed \d+ (.*)$")
VERDICT = re.compile(r"^(PASS|FAIL) seed (\d+):")
LIMIT = 1.2


# Two-sided 95 % quantile of Student's t, within 0.003 from 5 degrees of freedom
def t_quantile(dof):
    z = statistics.NormalDist().inv_cdf(0.975)
    return (z + (z**3 + z) / (4 * dof) + (5 * z**5 + 16 * z**3 + 3 * z) / (96 * dof**2)
            + (3 * z**7 + 19 * z**5 + 17 * z**3 - 15 * z) / (384 * dof**3))


def main(paths):
    if not paths:
        sys.exit("graceful_summary: no run files")
    points = {}
    pairs = {}
    ends = {}
    symbols = set()
    problems = []
    for path in paths:
        verdict = None
        seen = 0
        with open(path) as handle:
            for line in handle:
                match = SYMBOLS.match(line)
                if match:
                    symbols.add(int(match.group(2)))
                match = SYMBOL.match(line)
                if match:
                    key = (int(match.group(1)), float(match.group(2)))
                    pairs.setdefault(key, []).append((int(match.group(3)), int(match.group(4))))
                match = POINT.match(line)
                if match:
                    seed, snr, bits, errors, erased, early, ref_errors = match.groups()
                    points.setdefault(float(snr), []).append(
                        (int(seed), int(bits), int(errors), int(ref_errors), int(erased)))
                    seen += 1
                match = ENDS.match(line)
                if match:
                    fields = match.group(1).split()
                    for name, value in zip(fields[0::2], fields[1::2]):
                        ends[name] = ends.get(name, 0) + int(value)
                match = VERDICT.match(line)
                if match:
                    verdict = match.group(1)
        if verdict != "PASS" or seen == 0:
            problems.append(f"{path}: {verdict or 'no verdict'}, {seen} points")
    if len(symbols) != 1:
        problems.append(f"symbols per point differ between runs: {sorted(symbols)}")
    if problems:
        for problem in problems:
            print("FAIL:", problem)
        sys.exit(1)

    per_point = symbols.pop()
    print(f"{len(paths)} seeds, {per_point} symbols of 1,024 vectors per point and seed")
    print(f"{'SNR':>6} {'symbols':>8} {'bits':>10} {'BER':>8} {'errors':>8} "
          f"{'unstopped':>9} {'errors':>8} {'ratio':>6} {'95 % interval':>15} "
          f"{'seeds over':>10} {'limit':>5}")
    for snr in sorted(points):
        rows = points[snr]
        count = len(rows)
        bits = sum(row[1] for row in rows)
        errors = sum(row[2] for row in rows)
        ref_errors = sum(row[3] for row in rows)
        ratio = errors / ref_errors

        # Ratio estimator over seeds, each seed one batch with its own channel
        mean_ref = ref_errors / count
        spread = sum((row[2] - ratio * row[3]) ** 2 for row in rows) / (count - 1)
        half = t_quantile(count - 1) * math.sqrt(spread / count) / mean_ref
        interval = f"{ratio - half:7.3f} {ratio + half:7.3f}" if count >= 5 else f"{'n/a':>15}"
        over = sum(1 for row in rows if row[2] > LIMIT * row[3])
        print(f"{snr:5.1f}  {count * per_point:8d} {bits:10d} {errors / bits:8.5f} {errors:8d} "
              f"{ref_errors / bits:9.5f} {ref_errors:8d} {ratio:6.3f} {interval} "
              f"{over:5d} of {count:<3d} {LIMIT:5.1f}")

    # Two symbols per point, as the top-level test runs them
    for snr in sorted(points):
        over = 0
        total = 0
        for (seed, point), runs in pairs.items():
            if point != snr:
                continue
            for first in range(0, len(runs) - 1, 2):
                errors = runs[first][0] + runs[first + 1][0]
                ref_errors = runs[first][1] + runs[first + 1][1]
                total += 1
                over += errors > LIMIT * ref_errors
        print(f"{snr:5.1f} dB: {over} of {total} two-symbol batches above {LIMIT}")
    print("search ends and counters, all seeds: "
          + ", ".join(f"{name} {value}" for name, value in ends.items()))


if __name__ == "__main__":
    main(sys.argv[1:])
