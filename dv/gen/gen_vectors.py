#!/usr/bin/env python3
# ============================================================================
# gen_vectors.py : Rayleigh channel and data vector generator
# ============================================================================
"""Rayleigh MIMO vector generator for Situla-SD.

Draws i.i.d. CN(0,1) channels and unit-energy QAM symbols, adds complex
Gaussian noise at the requested SNR, quantizes channel columns and received
vectors to the input format (signed Q3.12, saturating) and writes one folder
per case. Floating-point references are computed on the quantized samples:
the sorted (MMSE) QR decomposition, the exhaustive ML decision and the
max-log LLRs.

SNR is the received signal power per antenna over the noise power per
antenna, so the noise variance is sigma^2 = N_s / 10^(SNR/10) with N_s
streams of unit average energy. Up to four streams a matrix is uploaded as
four column beats, and five to eight streams as eight, with every stream
at most 64-QAM. Channel and received samples are multiplied
by the channel scale (default 1.0) before quantization, and the descriptor's
sigma^2 is multiplied by its square. With scale 1.0 a channel entry (standard
deviation 0.71 per part) sits 11 deviations inside the +-8 input range, and a
received sample of four streams (1.41 per part) sits 5.6 deviations inside
it. Saturated samples are counted in meta.txt.

File formats (every line starting with '#' is a comment)

  beats.hex     one line per input beat, in transfer order:
                  TTTT DDDD...DDDD
                TTTT is TUSER (17 bits, 4 hex digits, or 5 where bit 16,
                the high bit of the column index, is set) and DDDD...DDDD is
                TDATA (256 bits, 64 hex digits, most significant first).
                Antenna i sits in bits 32i+31:32i, real part in the low half.
  desc.txt      the descriptor, one "field value" pair per line, decimal
                (modulation and sigma2 hold 4 values up to four streams and
                8 beyond)
                except label_i and label_q (642-bit tables, hex, most
                significant first). Field names follow sit_desc_t.
  expected.txt  one line per data vector, in input order:
                  sym vec | idx[0] .. idx[2*N_s-1] | llr[0] .. llr[W*N_s-1]
                idx[2k] and idx[2k+1] are the I and Q point indices of
                input stream k of the exhaustive ML decision (0 is the most
                negative point, the Q index of BPSK is 0). W is the number
                of output bytes per stream, 12 up to four streams and 6
                beyond. llr[Wk+b] is the
                float max-log LLR of bit b of stream k in the output bit
                order, (d1 - d0) / sigma^2, where d0 and d1 are the smallest
                metrics with the bit at 0 and 1. The metric is
                |y - H x|^2, plus sum_j sigma_j^2 |x_j|^2 when MMSE is on.
  llr.txt       one line per data vector, in input order:
                  sym vec | clip | L[0] .. L[W*N_s-1]
                clip is the descriptor's LLR clip and L[Wk+b] the float
                max-log LLR of bit b of stream k in LLR units,
                s (d1 - d0) / sigma^2 with s = llr_scale / 256, from the
                programmed sigma^2 and the quantized samples, unclipped.
  tx.txt        one line per data vector, in input order:
                  sym vec | idx[0] .. idx[2*N_s-1]
                the I and Q point indices of the transmitted point of every
                input stream, in the order of expected.txt.
  program.txt   the APB writes that program and commit the descriptor, one
                per line: "W ADDR DATA" (hex, byte address, all strobes),
                the last one the commit (COMMIT, apply index 0 with the
                new-channel flag).
  channel.txt   one line per subcarrier: sc, then the float sorted QR
                (permutation, |r_kk|), for reference only.
  meta.txt      seed, command line, SNR, sigma^2, saturation counts.

Example
  python3 dv/gen/gen_vectors.py --out build/smoke --seed 1 --streams 2 \
      --antennas 2 --mod 2 --subcarriers 8 --symbols 2 --snr 20
"""

import argparse
import multiprocessing
import os
import sys

# Threaded BLAS only slows the small products below on a shared machine, so
# it is held to one thread unless the caller sets otherwise.
for _variable in ("OMP_NUM_THREADS", "OPENBLAS_NUM_THREADS", "MKL_NUM_THREADS"):
    os.environ.setdefault(_variable, "1")

import numpy as np  # noqa: E402

# ============================================================================
# Constants from the specification
# ============================================================================

IN_FRAC = 12
IN_MAX = (1 << 15) - 1
IN_MIN = -(1 << 15)
SIGMA2_FRAC = 16
SIGMA2_MAX = (1 << 20) - 1
LABEL_BITS = 642
LABEL_OFFSET = {1: 0, 2: 2, 3: 10, 4: 34, 5: 98, 6: 258}

# Code: (bits I, bits Q, energy)
MODULATION = {
    0: (1, 0, 1),
    1: (1, 1, 2),
    2: (2, 2, 10),
    3: (3, 3, 42),
    4: (4, 4, 170),
    5: (5, 5, 682),
    6: (6, 6, 2730),
}

TU_KIND = 0
TU_SOS = 1
TU_FIRST = 2
TU_LAST = 3
TU_COL = 4
TU_SC = 6
TU_COL_HI = 16

NARROW_STREAMS = 4
MAX_STREAMS = 8
WIDE_TOP_CODE = 3

REG_MOD_HI = 0x0E0
REG_SIGMA2_4 = 0x0E4

# ============================================================================
# Constellations and labels
# ============================================================================


def pam_points(bits):
    """Odd-integer PAM points, index 0 most negative; [0] for no bits."""
    if bits == 0:
        return np.zeros(1)
    size = 1 << bits
    return np.arange(-(size - 1), size, 2, dtype=float)


def gray_label(bits):
    """Binary reflected Gray label of every point index."""
    index = np.arange(1 << bits)
    return index ^ (index >> 1)


def label_table(labels_per_bits):
    """Pack per-size label lists into the 642-bit axis table (int)."""
    table = 0
    for bits, labels in labels_per_bits.items():
        for point, label in enumerate(labels):
            table |= int(label) << (LABEL_OFFSET[bits] + bits * point)
    return table


def default_labels():
    return {bits: gray_label(bits) for bits in range(1, 7)}


def axis_label(table, bits, point):
    if bits == 0:
        return 0
    shift = LABEL_OFFSET[bits] + bits * int(point)
    return (table >> shift) & ((1 << bits) - 1)


class Constellation:
    """QAM as two PAM axes, points as odd integers, scale K = 1/sqrt(E)."""

    def __init__(self, code, label_i, label_q):
        self.code = code
        self.bits_i, self.bits_q, self.energy = MODULATION[code]
        self.scale = 1.0 / np.sqrt(self.energy)
        self.axis_i = pam_points(self.bits_i)
        self.axis_q = pam_points(self.bits_q)
        self.size = len(self.axis_i) * len(self.axis_q)
        index_i, index_q = np.meshgrid(
            np.arange(len(self.axis_i)), np.arange(len(self.axis_q)),
            indexing="ij")
        self.index_i = index_i.ravel()
        self.index_q = index_q.ravel()
        self.points = (self.axis_i[self.index_i]
                       + 1j * self.axis_q[self.index_q]) * self.scale
        bits = self.bits_i + self.bits_q
        self.bit_matrix = np.zeros((self.size, 12), dtype=np.int8)
        for point in range(self.size):
            lab_i = axis_label(label_i, self.bits_i, self.index_i[point])
            lab_q = axis_label(label_q, self.bits_q, self.index_q[point])
            word = lab_i | (lab_q << self.bits_i)
            for bit in range(bits):
                self.bit_matrix[point, bit] = (word >> bit) & 1
        self.n_bits = bits


# ============================================================================
# Quantization and packing
# ============================================================================


def quantize(values, frac=IN_FRAC, low=IN_MIN, high=IN_MAX):
    """Round to nearest, ties away from zero, and saturate."""
    scaled = np.asarray(values, dtype=float) * (1 << frac)
    rounded = np.sign(scaled) * np.floor(np.abs(scaled) + 0.5)
    saturated = np.count_nonzero((rounded > high) | (rounded < low))
    return np.clip(rounded, low, high).astype(np.int64), saturated


def pack_rows(real_parts, imag_parts):
    """Rows of eight complex samples into 256-bit integers, antenna i in
    bits 32i+31:32i with the real part in the low half."""
    words = ((real_parts & 0xFFFF) | ((imag_parts & 0xFFFF) << 16)).astype("<u4")
    data = words.reshape(-1, 8).tobytes()
    return [int.from_bytes(data[start:start + 32], "little")
            for start in range(0, len(data), 32)]


def tuser_channel(subcarrier, column, first, last):
    return ((1 << TU_KIND) | (int(first) << TU_FIRST) | (int(last) << TU_LAST)
            | ((column & 3) << TU_COL) | (subcarrier << TU_SC)
            | ((column >> 2) << TU_COL_HI))


def bytes_per_stream(n_str):
    """Output bytes of one stream: 12 up to four streams, 6 beyond."""
    return 12 if n_str <= NARROW_STREAMS else 6


def columns_of(n_str):
    return 4 if n_str <= NARROW_STREAMS else MAX_STREAMS


def tuser_data(index, sos):
    return (int(sos) << TU_SOS) | (index << TU_SC)


# ============================================================================
# Floating-point references
# ============================================================================


def sorted_qr(channel, sigma2, mmse):
    """Sorted QR with the smallest remaining column norm taken first.

    The MMSE form decomposes [H; diag(sigma)]. Returns (perm, R) where
    perm[k] is the input stream of sorted stream k.
    """
    n_ant, n_str = channel.shape
    if mmse:
        extended = np.vstack([channel, np.diag(np.sqrt(sigma2[:n_str]))])
    else:
        extended = channel.copy()
    q_matrix = extended.astype(complex)
    r_matrix = np.zeros((n_str, n_str), dtype=complex)
    perm = list(range(n_str))
    for k in range(n_str):
        norms = [np.linalg.norm(q_matrix[:, perm[j]]) for j in range(k, n_str)]
        pick = k + int(np.argmin(norms))
        perm[k], perm[pick] = perm[pick], perm[k]
        column = q_matrix[:, perm[k]]
        r_matrix[k, k] = np.linalg.norm(column)
        if r_matrix[k, k] > 0:
            q_matrix[:, perm[k]] = column / r_matrix[k, k]
        for j in range(k + 1, n_str):
            r_matrix[k, j] = np.vdot(q_matrix[:, perm[k]],
                                     q_matrix[:, perm[j]])
            q_matrix[:, perm[j]] -= r_matrix[k, j] * q_matrix[:, perm[k]]
    return perm, r_matrix


def candidate_grid(constellations):
    """Every transmit vector of the product constellation."""
    grids = np.meshgrid(*[np.arange(c.size) for c in constellations],
                        indexing="ij")
    return np.stack([g.ravel() for g in grids], axis=1)


def exhaustive_batch(channels, received, sigma2, mmse, constellations,
                     chunk_elements=1 << 20):
    """Exhaustive ML and max-log LLRs of a batch of received vectors.

    channels [V, N_r, N_s] and received [V, N_r] share the constellations.
    The streams are split in two groups, so the residual of every candidate
    is the difference of one row of each group's table. Returns the point
    indices [V, 2 N_s], the LLRs (d1 - d0) / sigma^2 [V, W N_s] and the
    best metric [V].
    """
    n_vec, n_ant, n_str = channels.shape
    width = bytes_per_stream(n_str)
    split = n_str // 2
    first = candidate_grid(constellations[:split]) if split else np.zeros((1, 0), int)
    second = candidate_grid(constellations[split:])
    first_points = np.stack([constellations[k].points[first[:, k]]
                             for k in range(split)], axis=1) if split else \
        np.zeros((1, 0), complex)
    second_points = np.stack([constellations[split + k].points[second[:, k]]
                              for k in range(n_str - split)], axis=1)
    first_penalty = np.zeros(len(first))
    second_penalty = np.zeros(len(second))
    if mmse:
        first_penalty = np.sum(sigma2[None, :split] * np.abs(first_points) ** 2, axis=1)
        second_penalty = np.sum(sigma2[None, split:n_str] * np.abs(second_points) ** 2,
                                axis=1)
    shape = [c.size for c in constellations]

    # Tables of about 8 MB a chunk stay in the allocator's heap. Larger ones
    # are mapped and released for every chunk, which added a third to the
    # processor time of the accuracy cases.
    step = max(1, chunk_elements // (len(first) * len(second)))

    indices = np.zeros((n_vec, 2 * n_str), dtype=np.int64)
    llr = np.zeros((n_vec, width * n_str))
    best_metric = np.zeros(n_vec)
    for start in range(0, n_vec, step):
        h = channels[start:start + step]
        y = received[start:start + step]
        near = y[:, None, :] - np.einsum("vak,ck->vca", h[:, :, :split], first_points)
        far = np.einsum("vak,ck->vca", h[:, :, split:], second_points)
        # |near - far|^2 expanded, so that the cross term is one product
        near_power = np.sum(near.real ** 2 + near.imag ** 2, axis=2) + first_penalty
        far_power = np.sum(far.real ** 2 + far.imag ** 2, axis=2) + second_penalty
        cross = np.matmul(near, np.conj(far).transpose(0, 2, 1)).real
        cross *= 2.0
        metric = near_power[:, :, None] + far_power[:, None, :]
        metric -= cross
        del cross
        metric = metric.reshape([len(h)] + shape)
        flat = metric.reshape(len(h), -1)
        best = np.argmin(flat, axis=1)
        best_metric[start:start + len(h)] = flat[np.arange(len(h)), best]
        point = np.stack(np.unravel_index(best, shape), axis=1)

        # Per-point minima from one reduction over each group of streams,
        # rather than one pass over the whole table for every stream
        first_axes = tuple(range(1, 1 + split))
        second_axes = tuple(range(1 + split, 1 + n_str))
        first_min = metric.min(axis=second_axes) if second_axes else metric
        second_min = metric.min(axis=first_axes) if first_axes else metric
        for k, const in enumerate(constellations):
            group, offset = (first_min, 0) if k < split else (second_min, split)
            others = tuple(1 + j for j in range(group.ndim - 1) if j != k - offset)
            per_point = group.min(axis=others) if others else group
            indices[start:start + len(h), 2 * k] = const.index_i[point[:, k]]
            indices[start:start + len(h), 2 * k + 1] = const.index_q[point[:, k]]
            for bit in range(const.n_bits):
                mask = const.bit_matrix[:, bit] == 1
                d1 = per_point[:, mask].min(axis=1) if mask.any() else np.inf
                d0 = per_point[:, ~mask].min(axis=1) if (~mask).any() else np.inf
                llr[start:start + len(h), width * k + bit] = (d1 - d0) / sigma2[k]
    return indices, llr, best_metric


def exhaustive_ml(channel, received, sigma2, mmse, constellations):
    """Exhaustive ML and max-log LLRs for one received vector."""
    indices, llr, metric = exhaustive_batch(channel[None], received[None], sigma2,
                                            mmse, constellations)
    return [int(i) for i in indices[0]], llr[0], metric[0]


def solve_batch(batch):
    return exhaustive_batch(*batch)


def solve_all(channels, received, sigma2, mmse, constellations, jobs, block=256):
    """Exhaustive ML of every vector, in order, on up to jobs processes."""
    batches = [(channels[start:start + block], received[start:start + block], sigma2,
                mmse, constellations) for start in range(0, len(channels), block)]
    if jobs <= 1:
        results = [solve_batch(batch) for batch in batches]
    else:
        with multiprocessing.Pool(jobs) as pool:
            results = pool.map(solve_batch, batches)
    return (np.concatenate([r[0] for r in results]),
            np.concatenate([r[1] for r in results]),
            np.concatenate([r[2] for r in results]))


# ============================================================================
# Case generation
# ============================================================================


def draw_case(rng, args):
    n_str = args.streams
    n_ant = args.antennas
    codes = args.mod if len(args.mod) == n_str else args.mod[:1] * n_str
    labels = default_labels()
    table_i = label_table(labels)
    table_q = label_table(labels)
    constellations = [Constellation(c, table_i, table_q) for c in codes]

    sigma2_float = n_str / 10 ** (args.snr / 10) * args.scale ** 2
    sigma2_code = min(SIGMA2_MAX,
                      int(np.floor(sigma2_float * (1 << SIGMA2_FRAC) + 0.5)))
    sigma2_used = np.full(MAX_STREAMS, sigma2_code / (1 << SIGMA2_FRAC))
    n_columns = columns_of(n_str)

    n_sc = args.subcarriers
    channels = (rng.standard_normal((n_sc, n_ant, n_str))
                + 1j * rng.standard_normal((n_sc, n_ant, n_str))) / np.sqrt(2)
    channels *= args.scale

    # Channel beats, every column of every subcarrier
    columns = np.zeros((n_sc, n_columns, 8), dtype=complex)
    columns[:, :n_str, :n_ant] = channels.transpose(0, 2, 1)
    chan_real, sat_r = quantize(columns.real)
    chan_imag, sat_i = quantize(columns.imag)
    saturated = sat_r + sat_i
    quant_channels = np.ascontiguousarray(
        ((chan_real + 1j * chan_imag) / (1 << IN_FRAC))[:, :n_str, :n_ant].transpose(0, 2, 1))
    beats = [(tuser_channel(sc, column, sc == 0 and column == 0,
                            sc == n_sc - 1 and column == 0), word)
             for (sc, column), word in zip(np.ndindex(n_sc, n_columns),
                                           pack_rows(chan_real, chan_imag))]

    # Data vectors. The draws stay one vector at a time, because their
    # order fixes the stimulus of every seed.
    n_vectors = args.symbols * n_sc
    drawn = np.zeros((n_vectors, n_str), dtype=np.int64)
    received = np.zeros((n_vectors, 8), dtype=complex)
    noise_scale = np.sqrt(sigma2_float / 2)
    for n in range(n_vectors):
        picks = [int(rng.integers(constellations[k].size)) for k in range(n_str)]
        sent = np.array([constellations[k].points[picks[k]] for k in range(n_str)])
        noise = (rng.standard_normal(n_ant)
                 + 1j * rng.standard_normal(n_ant)) * noise_scale
        received[n, :n_ant] = channels[n % n_sc] @ (sent * args.scale) + noise
        drawn[n] = picks
    data_real, sat_r = quantize(received.real)
    data_imag, sat_i = quantize(received.imag)
    saturated += sat_r + sat_i
    beats += [(tuser_data(n % n_sc, n % n_sc == 0), word)
              for n, word in enumerate(pack_rows(data_real, data_imag))]
    vector_channels = quant_channels[np.arange(n_vectors) % n_sc]
    vector_received = (data_real[:, :n_ant] + 1j * data_imag[:, :n_ant]) / (1 << IN_FRAC)
    sent_indices = np.zeros((n_vectors, 2 * n_str), dtype=np.int64)
    for k, const in enumerate(constellations):
        sent_indices[:, 2 * k] = const.index_i[drawn[:, k]]
        sent_indices[:, 2 * k + 1] = const.index_q[drawn[:, k]]

    expected = []
    all_indices, all_llr, _ = solve_all(vector_channels, vector_received, sigma2_used,
                                        args.mmse, constellations, args.jobs)
    llr_unit = args.llr_scale / 256.0
    for n in range(n_vectors):
        expected.append((n // n_sc, n % n_sc, all_indices[n].tolist(), all_llr[n],
                         llr_unit * all_llr[n], sent_indices[n].tolist()))

    descriptor = {
        "n_streams": n_str,
        "n_antennas": n_ant,
        "modulation": " ".join(str(c) for c in codes + [0] * (n_columns - n_str)),
        "sigma2": " ".join([str(sigma2_code)] * n_columns),
        "mmse_en": int(args.mmse),
        "soft_en": int(args.soft),
        "early_keep": 0,
        "llr_scale": args.llr_scale,
        "llr_clip": args.llr_clip,
        "label_i": format(table_i, "0161x"),
        "label_q": format(table_q, "0161x"),
        "budget_policy": 0,
        "budget_cap": 0,
        "pool_size": 0,
        "latency_d": args.latency,
        "cadence_c": args.cadence,
        "n_vec": n_sc,
        "apply_idx": 0,
        "new_channel": 1,
    }
    channel_info = []
    for sc in range(n_sc):
        perm, r_matrix = sorted_qr(quant_channels[sc], sigma2_used, args.mmse)
        channel_info.append((sc, perm, np.abs(np.diag(r_matrix))))
    return beats, descriptor, expected, channel_info, saturated, sigma2_float


def register_writes(descriptor):
    """APB writes of the descriptor, in register map order, then COMMIT.

    The registers of streams 4 to 7 are written only for more than four
    streams, so that a narrow case programs exactly the release 1.0 map.
    """
    codes = [int(c) for c in str(descriptor["modulation"]).split()]
    sigma2 = [int(v) for v in str(descriptor["sigma2"]).split()]
    wide = descriptor["n_streams"] > NARROW_STREAMS
    cfg = (descriptor["n_streams"] | (descriptor["n_antennas"] << 4)
           | (descriptor["mmse_en"] << 8) | (descriptor["soft_en"] << 9)
           | (descriptor["early_keep"] << 10) | (descriptor["budget_policy"] << 12))
    writes = [(0x040, cfg),
              (0x044, sum(c << (4 * k) for k, c in enumerate(codes[:4])))]
    writes += [(0x048 + 4 * k, sigma2[k]) for k in range(4)]
    writes += [(0x058, descriptor["llr_scale"] | (descriptor["llr_clip"] << 16)),
               (0x05C, descriptor["latency_d"]),
               (0x060, descriptor["cadence_c"] | (descriptor["n_vec"] << 16)),
               (0x064, descriptor["budget_cap"]),
               (0x068, descriptor["pool_size"])]
    for base, field in ((0x080, "label_i"), (0x100, "label_q")):
        table = int(descriptor[field], 16)
        writes += [(base + 4 * w, (table >> (32 * w)) & 0xFFFFFFFF) for w in range(21)]
        if wide and base == 0x080:
            writes.append((REG_MOD_HI, sum(c << (4 * k) for k, c in enumerate(codes[4:8]))))
            writes += [(REG_SIGMA2_4 + 4 * k, sigma2[4 + k]) for k in range(4)]
    writes.append((0x024, descriptor["apply_idx"] | (descriptor["new_channel"] << 16)))
    return writes


def write_case(folder, args, beats, descriptor, expected, channel_info,
               saturated, sigma2_float):
    os.makedirs(folder, exist_ok=True)
    command = " ".join(["python3", "dv/gen/gen_vectors.py"] + sys.argv[1:])
    header = "# Generated by: %s\n" % command
    with open(os.path.join(folder, "beats.hex"), "w") as out:
        out.write(header)
        for tuser, tdata in beats:
            out.write("%04x %064x\n" % (tuser, tdata))
    with open(os.path.join(folder, "desc.txt"), "w") as out:
        out.write(header)
        for field, value in descriptor.items():
            out.write("%s %s\n" % (field, value))
    with open(os.path.join(folder, "program.txt"), "w") as out:
        out.write(header)
        for addr, data in register_writes(descriptor):
            out.write("W %03x %08x\n" % (addr, data))
    # One format string a row, because the rows of the accuracy cases hold
    # about a million values in all
    width = len(expected[0][3]) if expected else 0
    llr_format = " ".join(["%.6g"] * width)
    scaled_format = " ".join(["%.4f"] * width)
    with open(os.path.join(folder, "expected.txt"), "w") as out:
        out.write(header)
        for symbol, vec, indices, llr, _, _ in expected:
            out.write("%d %d | %s | %s\n" % (
                symbol, vec, " ".join(str(i) for i in indices),
                llr_format % tuple(llr.tolist())))
    with open(os.path.join(folder, "llr.txt"), "w") as out:
        out.write(header)
        for symbol, vec, _, _, scaled, _ in expected:
            out.write("%d %d | %d | %s\n" % (
                symbol, vec, descriptor["llr_clip"],
                scaled_format % tuple(scaled.tolist())))
    with open(os.path.join(folder, "tx.txt"), "w") as out:
        out.write(header)
        for symbol, vec, _, _, _, sent in expected:
            out.write("%d %d | %s\n" % (symbol, vec, " ".join(str(i) for i in sent)))
    with open(os.path.join(folder, "channel.txt"), "w") as out:
        out.write(header)
        for sc, perm, diag in channel_info:
            out.write("%d perm %s rdiag %s\n" % (
                sc, " ".join(str(p) for p in perm),
                " ".join("%.6f" % d for d in diag)))
    with open(os.path.join(folder, "meta.txt"), "w") as out:
        out.write(header)
        out.write("seed %d\nsnr_db %g\nsigma2 %.9g\nscale %g\n"
                  "saturated_samples %d\nbeats %d\n" % (
                      args.seed, args.snr, sigma2_float, args.scale,
                      saturated, len(beats)))


def parse_args(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.split("\n")[0])
    parser.add_argument("--out", required=True, help="output folder")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--streams", type=int, default=4)
    parser.add_argument("--antennas", type=int, default=4)
    parser.add_argument("--mod", type=int, nargs="+", default=[2],
                        help="modulation code per stream, or one for all")
    parser.add_argument("--subcarriers", type=int, default=16)
    parser.add_argument("--symbols", type=int, default=1)
    parser.add_argument("--snr", type=float, default=20.0)
    parser.add_argument("--scale", type=float, default=1.0)
    parser.add_argument("--mmse", type=int, default=0)
    parser.add_argument("--soft", type=int, default=0)
    parser.add_argument("--llr-scale", type=int, default=256)
    parser.add_argument("--llr-clip", type=int, default=127)
    parser.add_argument("--latency", type=int, default=400)
    parser.add_argument("--cadence", type=int, default=8)
    parser.add_argument("--max-candidates", type=int, default=1 << 20,
                        help="largest product constellation searched")
    parser.add_argument("--jobs", type=int, default=1,
                        help="processes for the exhaustive ML references")
    args = parser.parse_args(argv)
    if not 1 <= args.streams <= MAX_STREAMS or not args.streams <= args.antennas <= 8:
        parser.error("need 1 <= streams <= 8 and streams <= antennas <= 8")
    codes = args.mod if len(args.mod) == args.streams else args.mod[:1]
    if args.streams > NARROW_STREAMS and max(codes) > WIDE_TOP_CODE:
        parser.error("more than four streams carry at most 64-QAM (code 3)")
    candidates = 1
    for code in codes * (args.streams if len(codes) == 1 else 1):
        candidates *= MODULATION[code][2] and (
            1 << (MODULATION[code][0] + MODULATION[code][1]))
    if candidates > args.max_candidates:
        parser.error("product constellation too large for exhaustive ML")
    return args


def main(argv=None):
    args = parse_args(argv)
    rng = np.random.default_rng(args.seed)
    result = draw_case(rng, args)
    write_case(args.out, args, *result)
    print("wrote %s (%d beats, %d vectors, %d saturated samples)" % (
        args.out, len(result[0]), len(result[2]), result[4]))
    return 0


if __name__ == "__main__":
    sys.exit(main())
