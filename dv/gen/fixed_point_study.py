#!/usr/bin/env python3
# ============================================================================
# fixed_point_study.py : fixed-point detection chain against floating point
# ============================================================================
"""Fixed-point study of the Situla-SD detection chain.

Runs the integer chain of the interface specification in NumPy (sorted QR
decomposition, rotation, prepare and the partial Euclidean distance metric)
on random Rayleigh channels and compares the exhaustive ML decision under the
fixed-point metric with the floating-point exhaustive ML decision on the same
quantized H and y. The chain is written from the unit sections of the
specification (Sorted MMSE QR decomposition, Input, Dispatch and Tree
search); its QR step is checked against the QRD section's bit-exact model
by the --check-qrd option.

Reported per SNR point:
  agree     fixed-point ML equals float ML (every stream), in percent
  ser_fx    symbol error rate of the fixed-point ML decision
  ser_fl    symbol error rate of the float ML decision
  dmet_rms  RMS of (fixed metric - float metric) of the fixed decision,
            in units of sigma^2 (metric in the R domain, |Q1^H y - R x|^2)
  dmet_max  largest absolute value of that difference, in units of sigma^2
  ctr_sat   vectors with a saturated center, in percent
  in_sat    saturated input samples, in percent

Example
  python3 dv/gen/fixed_point_study.py --vectors 400 --snr 5 10 15 20 25 30
"""

import argparse
import os
import sys
import time

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import gen_vectors as gv  # noqa: E402

# ============================================================================
# Formats
# ============================================================================

PED_FRAC = 20
K_MOD = {0: 65536, 1: 46341, 2: 20724, 3: 10112, 4: 5026, 5: 2510, 6: 1254}
INV_K_MOD = {0: 1024, 1: 1448, 2: 3238, 3: 6636, 4: 13351, 5: 26742, 6: 53503}
PAIRS = [(0, 1), (0, 2), (0, 3), (1, 2), (1, 3), (2, 3)]
PAIR_INDEX = {pair: p for p, pair in enumerate(PAIRS)}


def seed_table():
    """y0[n] = round(2^16 / sqrt((n + 0.5) / 512)), n = 128 .. 511."""
    table = []
    for index in range(128, 512):
        four_x = (4 << 42) // (2 * index + 1)
        root = int(np.floor(np.sqrt(float(four_x))))
        while root * root > four_x:
            root -= 1
        while (root + 1) * (root + 1) <= four_x:
            root += 1
        table.append((root + 1) // 2)
    return np.array(table, dtype=np.int64)


SEED = seed_table()


def sat_s(x, width):
    return np.clip(x, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def sat_u(x, width):
    return np.clip(x, 0, (1 << width) - 1)


def round_up_shift(x, shift):
    """Add half an LSB and floor-shift right; shift left where negative."""
    shift = np.asarray(shift, dtype=np.int64)
    right = np.maximum(shift, 0)
    left = np.maximum(-shift, 0)
    half = np.where(right > 0, np.left_shift(np.int64(1), np.maximum(right - 1, 0)), 0)
    return np.where(shift > 0, (x + half) >> right, x << left)


def floor_shift(x, shift):
    shift = np.asarray(shift, dtype=np.int64)
    return np.where(shift >= 0, x >> np.maximum(shift, 0), x << np.maximum(-shift, 0))


def bit_length(v):
    """Exact for 0 <= v < 2^53."""
    _, exponent = np.frexp(v.astype(np.float64))
    return np.where(v > 0, exponent, 0).astype(np.int64)


# ============================================================================
# Sorted QR decomposition, batched over matrices
# ============================================================================


def diag_cell(r, xr, xi, skip):
    xr = np.where(skip, 0, xr)
    xi = np.where(skip, 0, xi)
    v = r * r + xr * xr + xi * xi
    zero = v == 0
    bits = bit_length(v)
    q = bits + (bits & 1)
    e = q // 2 - 16
    mant = floor_shift(v, q - 24)
    index = np.clip((mant >> 15) - 128, 0, 383)
    y0 = SEED[index]
    t1 = (y0 * y0) >> 8
    t2 = (mant * t1) >> 24
    t3 = (3 << 24) - t2
    y1 = (y0 * t3 + (1 << 22)) >> 23
    scale = e - 6
    c = sat_s(round_up_shift(floor_shift(r, scale) * y1, 24), 18)
    s_re = sat_s(round_up_shift(floor_shift(xr, scale) * y1, 24), 18)
    s_im = sat_s(round_up_shift(floor_shift(xi, scale) * y1, 24), 18)
    rho = sat_u(round_up_shift(mant * y1, 26 - e), 23)
    inv = sat_u(round_up_shift(y1, 6 + e), 24)
    one = 1 << 16
    c = np.where(zero | skip, one, c)
    s_re = np.where(zero | skip, 0, s_re)
    s_im = np.where(zero | skip, 0, s_im)
    rho = np.where(zero, 0, np.where(skip, r, rho))
    inv = np.where(zero, (1 << 24) - 1, inv)
    return c, s_re, s_im, rho, inv


def qrd_batch(h, n_ant, n_str, mmse, sigma2, sigma):
    """h: int64 [B, 8, 4, 2] in Q3.12. Returns the fields of the record."""
    batch = h.shape[0]
    h = h.copy()
    h[:, n_ant:, :, :] = 0
    h[:, :, n_str:, :] = 0
    norms = np.sum(h[..., 0] ** 2 + h[..., 1] ** 2, axis=1)
    if mmse:
        norms = norms + (np.array(sigma2, dtype=np.int64) << 8)[None, :]
    keys = np.where(np.arange(4)[None, :] < n_str, norms, np.int64(1) << 62)
    perm = np.argsort(keys, axis=1, kind="stable")
    rows = np.arange(batch)[:, None]
    hs = h[rows, :, perm, :].transpose(0, 2, 1, 3)   # [B, 8, 4 sorted, 2]

    sig = np.array(sigma, dtype=np.int64)
    r_diag = np.where(mmse, sig[perm], 0).astype(np.int64)
    state = np.zeros((batch, 4, 12, 2), dtype=np.int64)
    inv = np.full((batch, 4), (1 << 24) - 1, dtype=np.int64)
    half = 1 << 15
    for i in range(8):
        x = np.zeros((batch, 12, 2), dtype=np.int64)
        x[:, :4, :] = hs[:, i, :, :] << 4
        x[:, 4 + i, 0] = 1 << 16
        for k in range(4):
            skip = np.full(batch, i >= n_ant or k >= n_str)
            c, s_re, s_im, rho, inv_k = diag_cell(r_diag[:, k], x[:, k, 0], x[:, k, 1], skip)
            r_diag[:, k] = rho
            inv[:, k] = inv_k
            c = c[:, None]
            s_re = s_re[:, None]
            s_im = s_im[:, None]
            rr = state[:, k, k + 1:, 0]
            ri = state[:, k, k + 1:, 1]
            xr = x[:, k + 1:, 0]
            xi = x[:, k + 1:, 1]
            new_rr = sat_s((c * rr + s_re * xr + s_im * xi + half) >> 16, 24)
            new_ri = sat_s((c * ri + s_re * xi - s_im * xr + half) >> 16, 24)
            out_xr = sat_s((c * xr - s_re * rr + s_im * ri + half) >> 16, 24)
            out_xi = sat_s((c * xi - s_re * ri - s_im * rr + half) >> 16, 24)
            state[:, k, k + 1:, 0] = new_rr
            state[:, k, k + 1:, 1] = new_ri
            nxt = np.zeros_like(x)
            nxt[:, k + 1:, 0] = out_xr
            nxt[:, k + 1:, 1] = out_xi
            x = nxt

    used = np.arange(4) < n_str
    qh = sat_s(round_up_shift(state[:, :, 4:, :], 2), 16) * used[None, :, None, None]
    rd = sat_u(round_up_shift(r_diag, 2), 20) * used[None, :]
    inv_r = inv * used[None, :]
    r_off = np.zeros((batch, 6, 2), dtype=np.int64)
    for p, (k, j) in enumerate(PAIRS):
        if j < n_str:
            r_off[:, p, :] = sat_s(round_up_shift(state[:, k, j, :], 2), 20)
    return {"perm": perm, "qh": qh, "r_diag": rd, "inv_r": inv_r, "r_off": r_off}


# ============================================================================
# Rotation and prepare
# ============================================================================


def rotate_batch(qh, y):
    """qh [B, 4, 8, 2] Q1.14, y [B, 8, 2] Q3.12 -> ytilde [B, 4, 2] Z."""
    re = np.sum(qh[..., 0] * y[:, None, :, 0] - qh[..., 1] * y[:, None, :, 1], axis=2)
    im = np.sum(qh[..., 0] * y[:, None, :, 1] + qh[..., 1] * y[:, None, :, 0], axis=2)
    out = np.stack([re, im], axis=-1)
    rounded = np.where(out >= 0, (out + 512) >> 10, (out + 511) >> 10)
    return sat_s(rounded, 28)


def rnd(x, shift):
    """Round half away from zero on Python integers."""
    half = 1 << (shift - 1)
    return (abs(x) + half) >> shift if x >= 0 else -((abs(x) + half) >> shift)


def clamp(x, low, high):
    return max(low, min(high, x))


def prepare(record, b, ytilde, codes, n_str):
    """Context load fields of one vector as Python integers."""
    perm = [int(v) for v in record["perm"][b]]
    mods = [codes[perm[k]] for k in range(n_str)]
    g = [0] * 4
    s_k = [0] * 4
    for k in range(n_str):
        g[k] = min((1 << 22) - 1, rnd(int(record["r_diag"][b, k]) * K_MOD[mods[k]], 14))
        s_k[k] = int(record["inv_r"][b, k]) * INV_K_MOD[mods[k]]
    a = np.zeros((6, 2), dtype=object)
    a_norm = np.zeros((6, 2), dtype=object)
    for p, (k, j) in enumerate(PAIRS):
        if j >= n_str:
            continue
        for c in range(2):
            a[p, c] = clamp(rnd(int(record["r_off"][b, p, c]) * K_MOD[mods[j]], 14),
                            -(1 << 23), (1 << 23) - 1)
            a_norm[p, c] = clamp(rnd(a[p, c] * s_k[k], 28), -(1 << 23), (1 << 23) - 1)
    resid = [0] * 8
    center = [0] * 8
    saturated = False
    for k in range(n_str):
        resid[2 * k + 1] = int(ytilde[b, k, 0])
        resid[2 * k] = int(ytilde[b, k, 1])
    for level in range(2 * n_str):
        value = rnd(resid[level] * s_k[level // 2], 28)
        center[level] = clamp(value, -(1 << 19), (1 << 19) - 1)
        saturated = saturated or center[level] != value
    pam = [0] * 8
    for k in range(n_str):
        pam[2 * k + 1] = gv.MODULATION[mods[k]][0]
        pam[2 * k] = gv.MODULATION[mods[k]][1]
    return {"g": g, "a": a, "a_norm": a_norm, "resid": resid, "center": center,
            "pam": pam, "levels": 2 * n_str, "perm": perm, "center_sat": saturated}


# ============================================================================
# Exhaustive ML under the fixed-point metric
# ============================================================================


def coefficient(load, level_j, level_m):
    p = PAIR_INDEX[(level_m // 2, level_j // 2)]
    a = load["a"]
    if level_j & 1:
        return a[p, 0] if level_m & 1 else a[p, 1]
    return -a[p, 1] if level_m & 1 else a[p, 0]


def fixed_ml(load, ped_frac=PED_FRAC):
    """Breadth-first enumeration of every leaf. Returns (indices, metric).

    The PED keeps ped_frac fraction bits and 20 integer bits and saturates
    there, so the specified 20 gives the 40-bit PED and 12 the earlier
    32-bit one.
    """
    shift = 32 - ped_frac
    ped_max = (1 << (ped_frac + 20)) - 1
    levels = load["levels"]
    paths = np.zeros((1, 8), dtype=np.int64)
    resid = np.array([load["resid"]], dtype=np.int64)
    ped = np.zeros(1, dtype=np.int64)
    for level in range(levels - 1, -1, -1):
        size = 1 << load["pam"][level]
        points = 2 * np.arange(size) - (size - 1)
        g = load["g"][level // 2]
        count = len(ped)
        paths = np.repeat(paths, size, axis=0)
        resid = np.repeat(resid, size, axis=0)
        ped = np.repeat(ped, size)
        s = np.tile(points, count)
        paths[:, level] = np.tile(np.arange(size), count)
        d = resid[:, level] - g * s
        # d^2 can pass 2^63 only for saturated residuals; use floats there
        big = np.abs(d) >= (1 << 31)
        e = np.where(big, ped_max, (np.where(big, 0, d) ** 2) >> shift)
        ped = np.minimum(ped + np.minimum(e, ped_max), ped_max)
        k = level // 2
        for m in range(2 * k):
            u = int(coefficient(load, level, m))
            resid[:, m] = sat_s(resid[:, m] - u * s, 28)
    ties = np.flatnonzero(ped == ped.min())
    tied = paths[ties]
    order = np.lexsort([tied[:, l] for l in range(8)])
    best = ties[order[0]]
    return paths[best], int(ped[best])


# ============================================================================
# Study
# ============================================================================


def run_point(rng, snr_db, vectors, n_str, n_ant, code, mmse, batch=100,
              ped_frac=PED_FRAC):
    table = gv.label_table(gv.default_labels())
    const = gv.Constellation(code, table, table)
    sigma2_f = n_str / 10 ** (snr_db / 10)
    sigma2_code = max(1, min((1 << 20) - 1, int(np.floor(sigma2_f * 65536 + 0.5))))
    sigma_code = int(np.floor(np.sqrt(sigma2_code * 65536.0) + 0.5))
    sigma2 = [sigma2_code] * 4
    sigma = [sigma_code] * 4
    sigma2_used = np.full(4, sigma2_code / 65536.0)
    grid = gv.candidate_grid([const] * n_str)

    stats = {"agree": 0, "err_fx": 0, "err_fl": 0, "dmet": [], "ctr_sat": 0,
             "in_sat": 0, "samples": 0, "symbols": 0, "vectors": 0}
    done = 0
    while done < vectors:
        count = min(batch, vectors - done)
        done += count
        hf = (rng.standard_normal((count, n_ant, n_str))
              + 1j * rng.standard_normal((count, n_ant, n_str))) / np.sqrt(2)
        sent = rng.integers(const.size, size=(count, n_str))
        x = const.points[sent]
        noise = (rng.standard_normal((count, n_ant)) + 1j * rng.standard_normal(
            (count, n_ant))) * np.sqrt(sigma2_f / 2)
        yf = np.einsum("bij,bj->bi", hf, x) + noise

        h_int = np.zeros((count, 8, 4, 2), dtype=np.int64)
        y_int = np.zeros((count, 8, 2), dtype=np.int64)
        hq, sat_h = gv.quantize(np.stack([hf.real, hf.imag], axis=-1))
        yq, sat_y = gv.quantize(np.stack([yf.real, yf.imag], axis=-1))
        h_int[:, :n_ant, :n_str, :] = hq
        y_int[:, :n_ant, :] = yq
        stats["in_sat"] += sat_h + sat_y
        stats["samples"] += hq.size + yq.size

        record = qrd_batch(h_int, n_ant, n_str, mmse, sigma2, sigma)
        ytilde = rotate_batch(record["qh"], y_int)

        for b in range(count):
            load = prepare(record, b, ytilde, [code] * 4, n_str)
            stats["ctr_sat"] += int(load["center_sat"])
            fx_idx, fx_metric = fixed_ml(load, ped_frac)

            # Decision per input stream from the sorted levels
            fx_points = np.zeros(n_str, dtype=int)
            for k in range(n_str):
                stream = load["perm"][k]
                ii = fx_idx[2 * k + 1]
                qi = fx_idx[2 * k]
                match = np.nonzero((const.index_i == ii) & (const.index_q == qi))[0]
                fx_points[stream] = match[0]

            hq_c = (h_int[b, :n_ant, :n_str, 0] + 1j * h_int[b, :n_ant, :n_str, 1]) / 4096.0
            yq_c = (y_int[b, :n_ant, 0] + 1j * y_int[b, :n_ant, 1]) / 4096.0
            points = np.stack([const.points[grid[:, k]] for k in range(n_str)], axis=1)
            err = yq_c[None, :] - points @ hq_c.T
            metric = np.sum(np.abs(err) ** 2, axis=1)
            if mmse:
                metric = metric + np.sum(sigma2_used[None, :n_str] * np.abs(points) ** 2, axis=1)
            fl_best = grid[int(np.argmin(metric))]

            stats["agree"] += int(np.array_equal(fl_best, fx_points))
            stats["err_fx"] += int(np.count_nonzero(fx_points != sent[b]))
            stats["err_fl"] += int(np.count_nonzero(fl_best != sent[b]))
            stats["symbols"] += n_str
            stats["vectors"] += 1

            # Float metric of the fixed decision in the R domain
            perm = load["perm"]
            hs = hq_c[:, perm[:n_str]]
            if mmse:
                aug = np.vstack([hs, np.diag(np.sqrt(sigma2_used[:n_str]))])
                yaug = np.concatenate([yq_c, np.zeros(n_str)])
            else:
                aug = hs
                yaug = yq_c
            q_f, r_f = np.linalg.qr(aug)
            phase = np.exp(-1j * np.angle(np.diag(r_f)))
            r_f = phase[:, None] * r_f
            q_f = q_f * np.conj(phase)[None, :]
            yt = np.conj(q_f).T @ yaug
            xs = const.points[fx_points[perm[:n_str]]]
            float_metric = np.sum(np.abs(yt - r_f @ xs) ** 2)
            stats["dmet"].append((fx_metric / float(1 << ped_frac) - float_metric)
                                 / sigma2_used[0])
    return stats


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--vectors", type=int, default=400)
    parser.add_argument("--snr", type=float, nargs="+",
                        default=[5.0, 10.0, 15.0, 20.0, 25.0, 30.0])
    parser.add_argument("--streams", type=int, default=4)
    parser.add_argument("--antennas", type=int, default=4)
    parser.add_argument("--mod", type=int, default=2)
    parser.add_argument("--mmse", type=int, nargs="+", default=[0, 1])
    parser.add_argument("--seed", type=int, default=2026)
    parser.add_argument("--ped-frac", type=int, default=PED_FRAC,
                        help="PED fraction bits; the specification has 20, "
                             "12 gives the earlier 32-bit PED")
    parser.add_argument("--check-qrd", type=int, default=0, metavar="N",
                        help="compare N random matrices with the QRD model "
                             "of the QRD section and exit")
    args = parser.parse_args(argv)

    if args.check_qrd:
        return check_qrd(args.check_qrd, args.seed)

    rng = np.random.default_rng(args.seed)
    print("fixed-point study: %dx%d, modulation %d, %d vectors per point, seed %d, "
          "PED fraction bits %d" % (args.streams, args.antennas, args.mod,
                                    args.vectors, args.seed, args.ped_frac))
    print("%-5s %6s %8s %9s %9s %9s %9s %8s %8s" % (
        "mmse", "snr", "agree%", "ser_fx", "ser_fl", "dmet_rms", "dmet_max",
        "ctr_sat%", "in_sat%"))
    start = time.time()
    for mmse in args.mmse:
        for snr in args.snr:
            stats = run_point(rng, snr, args.vectors, args.streams, args.antennas,
                              args.mod, mmse, ped_frac=args.ped_frac)
            dmet = np.array(stats["dmet"])
            print("%-5d %6.1f %8.2f %9.5f %9.5f %9.4f %9.4f %8.2f %8.4f" % (
                mmse, snr, 100.0 * stats["agree"] / stats["vectors"],
                stats["err_fx"] / stats["symbols"], stats["err_fl"] / stats["symbols"],
                float(np.sqrt(np.mean(dmet ** 2))), float(np.max(np.abs(dmet))),
                100.0 * stats["ctr_sat"] / stats["vectors"],
                100.0 * stats["in_sat"] / max(1, stats["samples"])))
            sys.stdout.flush()
    print("elapsed %.1f s" % (time.time() - start))
    return 0


NARROW = 4
NARROW_PAIRS = 6


def check_qrd(count, seed):
    """Batched QRD against the per-matrix model of the QRD section."""
    here = os.path.dirname(os.path.abspath(__file__))
    sys.path.insert(0, os.path.join(here, "..", "qrd"))
    import qrd_ref  # noqa: E402
    rng = np.random.default_rng(seed)
    mismatches = 0
    for _ in range(count):
        kind = qrd_ref.KINDS[int(rng.integers(len(qrd_ref.KINDS)))]
        h, n_ant, n_str, mmse, sigma2, sigma = qrd_ref.random_case(rng, kind)
        ref = qrd_ref.qrd_fixed(h, n_ant, n_str, mmse, sigma2, sigma)

        # The study's chain is that of four columns, the first six pairs and
        # four rows of the eight-column record
        h_int = np.array(h, dtype=np.int64)[None, :, :NARROW, :]
        got = qrd_batch(h_int, n_ant, n_str, mmse, sigma2[:NARROW], sigma[:NARROW])
        same = (list(got["perm"][0]) == list(ref["perm"][:NARROW])
                and got["r_diag"][0].tolist() == ref["r_diag"][:NARROW]
                and got["inv_r"][0].tolist() == ref["inv_r"][:NARROW]
                and got["r_off"][0].tolist() == ref["r_off"][:NARROW_PAIRS]
                and got["qh"][0].tolist() == ref["qh"][:NARROW])
        mismatches += int(not same)
    print("qrd check: %d matrices, %d mismatches" % (count, mismatches))
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
