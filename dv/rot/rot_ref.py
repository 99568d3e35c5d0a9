#!/usr/bin/env python3
# ============================================================================
# rot_ref.py : Rotation reference and vector generator
# ============================================================================
"""Writes the Q^H memory, the input vectors and the expected rotated vectors
of the rotation unit bench, computed from the input section of the
interface specification (rotation, channel banks)."""

import argparse
import os
import random

# ============================================================================
# Formats
# ============================================================================

STREAMS = 8
ANTENNAS = 8
PAIRS = STREAMS // 2
BANKS = 2
SUBCARRIERS = 1024
SAMPLE_W = 16
Z_W = 28
SHIFT = 14 + 12 - 16
Z_MAX = (1 << (Z_W - 1)) - 1
Z_MIN = -(1 << (Z_W - 1))


def round_sat(value):
    """Round half away from zero by 2^SHIFT, then saturate to Z_W bits."""
    half = 1 << (SHIFT - 1)
    if value >= 0:
        rounded = (value + half) >> SHIFT
    else:
        rounded = (value + half - 1) >> SHIFT
    return max(Z_MIN, min(Z_MAX, rounded))


def rotate(rows, samples):
    """ytilde[k] = sum over antennas of q[k][i] * y[i], complex."""
    result = []
    for row in rows:
        real = sum(q[0] * y[0] - q[1] * y[1] for q, y in zip(row, samples))
        imag = sum(q[0] * y[1] + q[1] * y[0] for q, y in zip(row, samples))
        result.append((round_sat(real), round_sat(imag)))
    return result


def pack_samples(samples):
    """Antenna i at bits 32i+31:32i, real part in the lower 16 bits."""
    word = 0
    for index, (real, imag) in enumerate(samples):
        word |= (real & 0xFFFF) << (32 * index)
        word |= (imag & 0xFFFF) << (32 * index + 16)
    return word


# ============================================================================
# Stimulus
# ============================================================================

def draw_value(rng, kind):
    if kind == "extreme":
        return rng.choice([-32768, -32767, -1, 0, 1, 32766, 32767])
    return rng.randint(-32768, 32767)


def draw_matrix(rng, kind):
    """Q^H rows of one subcarrier; rows at or above N_s and antennas at or
    above N_a are zero, as the QR unit writes them."""
    streams = rng.randint(1, STREAMS)
    antennas = rng.randint(streams, ANTENNAS)
    if kind == "full":
        streams, antennas = STREAMS, ANTENNAS
    if kind == "narrow":
        streams = rng.randint(1, 4)
        antennas = rng.randint(streams, ANTENNAS)
    rows = []
    for k in range(STREAMS):
        row = []
        for i in range(ANTENNAS):
            if k < streams and i < antennas:
                row.append((draw_value(rng, kind), draw_value(rng, kind)))
            else:
                row.append((0, 0))
        rows.append(row)
    return rows


def draw_tie_matrix(rng):
    """One nonzero entry per row, so that the sum ends exactly on a half."""
    rows = []
    for _ in range(STREAMS):
        row = [(0, 0)] * ANTENNAS
        row[rng.randrange(ANTENNAS)] = (rng.choice([-1, 1]), 0)
        rows.append(row)
    return rows


def draw_tie_samples(rng):
    samples = []
    for _ in range(ANTENNAS):
        base = rng.randint(-15, 15) * 1024 + rng.choice([512, -512])
        samples.append((max(-32768, min(32767, base)), 0))
    return samples


def generate(folder, seed, count, kind, bad_rate, invalid_rate):
    rng = random.Random(seed)
    os.makedirs(folder, exist_ok=True)

    memory = {}
    valid = [[0] * SUBCARRIERS for _ in range(BANKS)]
    for bank in range(BANKS):
        for sc in range(SUBCARRIERS):
            valid[bank][sc] = 0 if rng.random() < invalid_rate else 1
            if kind == "ties":
                memory[(bank, sc)] = draw_tie_matrix(rng)
            else:
                memory[(bank, sc)] = draw_matrix(rng, kind)

    with open(os.path.join(folder, "mem.hex"), "w") as handle:
        for bank in range(BANKS):
            for sc in range(SUBCARRIERS):
                rows = memory[(bank, sc)]
                for pair in range(PAIRS):
                    word = pack_samples(rows[2 * pair]) | (pack_samples(rows[2 * pair + 1]) << 256)
                    handle.write(f"{word:0128x}\n")
    with open(os.path.join(folder, "valid.hex"), "w") as handle:
        for bank in range(BANKS):
            for sc in range(SUBCARRIERS):
                handle.write(f"{valid[bank][sc]}\n")

    with open(os.path.join(folder, "req.hex"), "w") as req, \
            open(os.path.join(folder, "rsp.hex"), "w") as rsp:
        for _ in range(count):
            bank = rng.randrange(BANKS)
            sc = rng.randrange(SUBCARRIERS)
            bad = 1 if rng.random() < bad_rate else 0
            if kind == "ties":
                samples = draw_tie_samples(rng)
            else:
                samples = [(draw_value(rng, kind), draw_value(rng, kind)) for _ in range(ANTENNAS)]
            desc_slot = rng.randrange(2)
            pool_sel = rng.randrange(2)
            slot = rng.randrange(1 << 16)
            sym = rng.randrange(1 << 16)
            t_slot = rng.randrange(1 << 32)
            req.write(f"{pack_samples(samples):0128x} {bank:x} {sc:03x} {bad:x} {desc_slot:x} "
                      f"{pool_sel:x} {slot:04x} {sym:04x} {t_slot:08x}\n")

            # A bad vector reads nothing, an invalid subcarrier marks it bad
            out_bad = bad or not valid[bank][sc]
            if out_bad:
                result = [(0, 0)] * STREAMS
            else:
                result = rotate(memory[(bank, sc)], samples)
            fields = " ".join(f"{v & ((1 << Z_W) - 1):07x}" for pair in result for v in pair)
            rsp.write(f"{fields} {int(out_bad):x}\n")


# ============================================================================
# Self-check of the rounding rule
# ============================================================================

def self_check():
    cases = [(0, 0), (511, 0), (512, 1), (1535, 1), (1536, 2), (-511, 0), (-512, -1),
             (-513, -1), (-1536, -2), (-1535, -1)]
    for value, want in cases:
        if round_sat(value) != want:
            raise SystemExit(f"rounding of {value} gives {round_sat(value)}, not {want}")
    if round_sat(1 << 40) != Z_MAX or round_sat(-(1 << 40)) != Z_MIN:
        raise SystemExit("saturation does not hold the limits")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=200)
    parser.add_argument("--kind", default="random",
                        choices=["random", "full", "narrow", "extreme", "ties"])
    parser.add_argument("--bad-rate", type=float, default=0.1)
    parser.add_argument("--invalid-rate", type=float, default=0.1)
    args = parser.parse_args()
    self_check()
    generate(args.folder, args.seed, args.count, args.kind, args.bad_rate, args.invalid_rate)


if __name__ == "__main__":
    main()
