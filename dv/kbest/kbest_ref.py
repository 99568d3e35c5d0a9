#!/usr/bin/env python3
# ============================================================================
# kbest_ref.py : K-best lane reference and vector generator
# ============================================================================

import argparse
import os
import random
import sys

import numpy as np

# ============================================================================
# Formats
# ============================================================================

STREAMS = 8
LEVELS = 16
OFF_DIAG = 28
TURNS = 16
K_MAX = 16

R_W, R_FRAC = 20, 14
INV_R_W, INV_R_FRAC = 24, 12
Z_W, Z_FRAC = 28, 16
G_W = 22
A_W = 24
AN_W = 24
CTR_W = 20
PED_W = 40
PED_MAX = (1 << PED_W) - 1
LABEL_BITS = 642
PT_IDX_W = 6
PERM_W = 3
KB_K_W = 5
CAP_W = 16
PASS_W = 24
CBAR_ENTRIES = 12

# Modulation codes 0 (BPSK) to 6 (4096-QAM)
K_MOD = [65536, 46341, 20724, 10112, 5026, 2510, 1254]
INV_K_MOD = [1024, 1448, 3238, 6636, 13351, 26742, 53503]
PAM_I = [1, 1, 2, 3, 4, 5, 6]
PAM_Q = [0, 1, 2, 3, 4, 5, 6]
LABEL_OFFSET = {1: 0, 2: 2, 3: 10, 4: 34, 5: 98, 6: 258}

# Tag fields, most significant first
TAG_FIELDS = [("slot", 16), ("sym_idx", 16), ("vec_idx", 10), ("desc_slot", 1),
              ("bank", 1), ("pool_sel", 1), ("chan_bad", 1), ("t_slot", 32)]


def sat(value, width):
    low = -(1 << (width - 1))
    high = (1 << (width - 1)) - 1
    return min(max(value, low), high)


def sat_u(value, width):
    return min(max(value, 0), (1 << width) - 1)


def rnd(value, shift):
    """Round to nearest, ties away from zero, dropping shift bits."""
    half = 1 << (shift - 1)
    if value >= 0:
        return (value + half) >> shift
    return -((-value + half) >> shift)


def pair_index(k, j):
    """Pair of rows k < j in the order of the R record."""
    if j < 4:
        return {(0, 1): 0, (0, 2): 1, (0, 3): 2, (1, 2): 3, (1, 3): 4, (2, 3): 5}[(k, j)]
    return j * (j - 1) // 2 + k


PAIRS = sorted(((k, j) for j in range(STREAMS) for k in range(j)),
               key=lambda kj: pair_index(*kj))

# ============================================================================
# Prepare arithmetic
# ============================================================================


def prepare(record, ytilde, mods, clips, n_streams, soft, kb_k, cap, cap_en, tag):
    """Load fields from an R record and a rotated vector. mods and clips are
    per input stream, the R record fields per sorted stream."""
    perm = record["perm"]
    load = {
        "n_levels": 2 * n_streams,
        "pam_bits": [0] * LEVELS,
        "g": [0] * STREAMS,
        "a": [[0, 0] for _ in range(OFF_DIAG)],
        "a_norm": [[0, 0] for _ in range(OFF_DIAG)],
        "center": [0] * LEVELS,
        "resid": [0] * LEVELS,
        "soft_en": int(soft),
        "clip_metric": [0] * STREAMS,
        "cap": cap,
        "cap_en": cap_en,
        "kb_k": kb_k,
        "perm": list(perm),
        "tag": dict(tag),
    }
    scale = [0] * STREAMS
    for k in range(n_streams):
        mod = mods[perm[k]]
        load["g"][k] = min((1 << G_W) - 1, rnd(record["r_diag"][k] * K_MOD[mod], 14))
        scale[k] = record["inv_r"][k] * INV_K_MOD[mod]
        load["pam_bits"][2 * k + 1] = PAM_I[mod]
        load["pam_bits"][2 * k] = PAM_Q[mod]
        load["clip_metric"][k] = clips[perm[k]]
        load["resid"][2 * k + 1] = ytilde[k][0]
        load["resid"][2 * k] = ytilde[k][1]
    for p, (k, j) in enumerate(PAIRS):
        if j >= n_streams:
            continue
        mod_j = mods[perm[j]]
        for c in range(2):
            a = sat(rnd(record["r_off"][p][c] * K_MOD[mod_j], 14), A_W)
            load["a"][p][c] = a
            load["a_norm"][p][c] = sat(rnd(a * scale[k], 28), AN_W)
    for level in range(2 * n_streams):
        load["center"][level] = sat(rnd(load["resid"][level] * scale[level // 2], 28), CTR_W)
    return load


# ============================================================================
# Tree
# ============================================================================


def coefficients(load, m, j):
    """u and v of path level j acting on level m, k(m) < k(j)."""
    p = pair_index(m // 2, j // 2)
    re_a, im_a = load["a"][p]
    re_n, im_n = load["a_norm"][p]
    if j % 2 == 1:
        return (re_a, re_n) if m % 2 == 1 else (im_a, im_n)
    return (-im_a, -im_n) if m % 2 == 1 else (re_a, re_n)


def point(index, bits):
    return 2 * index - ((1 << bits) - 1)


def children_inputs(load, level, path):
    """Residual and center of level for a parent whose path holds the point
    indices of every level above, each sum exact and saturated once."""
    z = load["resid"][level]
    c = load["center"][level]
    for j in range(level + 1, load["n_levels"]):
        if j // 2 > level // 2:
            u, v = coefficients(load, level, j)
            s = point(path[j], load["pam_bits"][j])
            z -= u * s
            c -= v * s
    return sat(z, Z_W), sat(c, CTR_W)


def increment(z, g, s):
    d = z - g * s
    return min((d * d) >> 12, PED_MAX)


def schnorr_euchner(z, c, g, bits):
    """Point indices of a level in enumeration order (Tree search,
    Enumeration, steps 1 to 4, stepped through the enumerator state)."""
    size = 1 << bits
    if size == 1:
        return [0]
    start = min(max((c >> 11) + size // 2, 0), size - 1)
    d0 = z - g * point(start, bits)
    if d0 > g and start < size - 1:
        best = start + 1
    elif d0 < -g and start > 0:
        best = start - 1
    else:
        best = start
    up = z - g * point(best, bits) >= 0
    order = [best]
    high = low = best
    last_up = not up
    while True:
        if high < size - 1 and (not last_up or low == 0):
            high += 1
            order.append(high)
            last_up = True
        elif low > 0:
            low -= 1
            order.append(low)
            last_up = False
        else:
            break
    return order


def ordered_flag(z, g, bits, best):
    """Ordered children as the engine defines them."""
    if g == 0:
        return True
    size = 1 << bits
    s = point(best, bits)
    upper = best == size - 1 or z - g * (s + 1) <= 0
    lower = best == 0 or z - g * (s - 1) >= 0
    return upper and lower


def label_of(tables, level, index, bits):
    if bits == 0:
        return 0
    table = tables[1] if level % 2 == 0 else tables[0]
    return (table >> (LABEL_OFFSET[bits] + bits * index)) & ((1 << bits) - 1)


# ============================================================================
# K-best search
# ============================================================================


def kbest_search(load, trace=None):
    """Leaves of the list, each (path, ped), path a list of 16 indices.
    With trace, every level's parents and children orders are recorded."""
    levels = load["n_levels"]
    k = load["kb_k"]
    survivors = [([0] * LEVELS, 0)]
    trace_ties = [0]
    for level in range(levels - 1, -1, -1):
        bits = load["pam_bits"][level]
        g = load["g"][level // 2]
        lists = []
        inputs = []
        for path, ped in survivors:
            z, c = children_inputs(load, level, path)
            order = schnorr_euchner(z, c, g, bits)
            inputs.append((z, c, order[0]))
            lists.append([(index, min(ped + increment(z, g, point(index, bits)), PED_MAX))
                          for index in order])
        position = [0] * len(lists)
        chosen = []
        for turn in range(TURNS):
            if turn >= k:
                continue
            pick = None
            for rank, children in enumerate(lists):
                if position[rank] >= len(children):
                    continue
                ped = children[position[rank]][1]
                if pick is None or ped < pick[1]:
                    pick = (rank, ped)
            if pick is None:
                continue
            if trace is not None:
                tied = sum(1 for r, children in enumerate(lists) if position[r] < len(children)
                           and children[position[r]][1] == pick[1])
                trace_ties[0] += tied > 1
            rank = pick[0]
            index, ped = lists[rank][position[rank]]
            position[rank] += 1
            path = list(survivors[rank][0])
            path[level] = index
            chosen.append((path, ped, rank, position[rank] - 1))
        if trace is not None:
            trace.append({"level": level, "lists": lists, "chosen": chosen, "inputs": inputs,
                          "tied_turns": trace_ties[0]})
        survivors = [(path, ped) for path, ped, _, _ in chosen]
    return survivors


def index_key(path, levels):
    return tuple(path[level] for level in range(levels - 1, -1, -1))


def existing_bits(load):
    levels = load["n_levels"]
    wide = levels > 8
    per_level = 3 if wide else 6
    return [(m, j) for m in range(levels) for j in range(min(load["pam_bits"][m], per_level))]


def max_log(load, labels, leaves):
    """ML leaf and counter-hypothesis metrics of a leaf list. Returns
    (path, lambda, cbar) with cbar a dict of (m, j) to metric."""
    levels = load["n_levels"]
    tables = labels[load["tag"]["desc_slot"]]
    ml_path, ml_ped = min(leaves, key=lambda leaf: (leaf[1], index_key(leaf[0], levels)))
    cbar = {}
    if not load["soft_en"]:
        return ml_path, ml_ped, cbar

    def leaf_labels(path):
        return [label_of(tables, m, path[m], load["pam_bits"][m]) for m in range(levels)]

    ml_labels = leaf_labels(ml_path)
    best = {bit: PED_MAX for bit in existing_bits(load)}
    for path, ped in leaves:
        own = leaf_labels(path)
        for (m, j) in best:
            if (own[m] >> j) & 1 != (ml_labels[m] >> j) & 1 and ped < best[(m, j)]:
                best[(m, j)] = ped
    for (m, j), value in best.items():
        cbar[(m, j)] = min(value, ml_ped + load["clip_metric"][m // 2], PED_MAX)
    return ml_path, ml_ped, cbar


def result_beats(load, ml_path, ml_ped, cbar):
    """Four result beats as head dict, beat and 12 cbar entries."""
    levels = load["n_levels"]
    head = {
        "tag": dict(load["tag"]),
        "perm": list(load["perm"]),
        "ml_idx": [ml_path[level] if level < levels else 0 for level in range(LEVELS)],
        "lambda_ml": ml_ped,
    }
    beats = []
    for beat in range(4):
        entries = [0] * CBAR_ENTRIES
        if load["soft_en"]:
            for e in range(CBAR_ENTRIES):
                if levels <= 8:
                    m = 2 * beat + 1 if e < 6 else 2 * beat
                    j = e % 6
                else:
                    stream = 2 * beat + e // 6
                    m = 2 * stream + 1 if e % 6 < 3 else 2 * stream
                    j = e % 3
                entries[e] = cbar.get((m, j), PED_MAX)
        beats.append((head, beat, entries))
    return beats


def kbest_result(load, labels, trace=None):
    leaves = kbest_search(load, trace)
    ml_path, ml_ped, cbar = max_log(load, labels, leaves)
    return result_beats(load, ml_path, ml_ped, cbar), leaves, (ml_path, ml_ped, cbar)


# ============================================================================
# Exhaustive max-log, for trees of a few leaves
# ============================================================================


def leaf_count(load):
    count = 1
    for level in range(load["n_levels"]):
        count *= 1 << load["pam_bits"][level]
    return count


def exhaustive_leaves(load, engine_order=False):
    """Every leaf with its PED. With engine_order the residuals are updated
    level by level and saturated after every update, as the engine does."""
    levels = load["n_levels"]
    sizes = [1 << load["pam_bits"][level] for level in range(levels)]
    leaves = []
    for flat in range(leaf_count(load)):
        path = [0] * LEVELS
        rest = flat
        for level in range(levels):
            path[level] = rest % sizes[level]
            rest //= sizes[level]
        ped = 0
        z = list(load["resid"][:levels])
        for level in range(levels - 1, -1, -1):
            bits = load["pam_bits"][level]
            g = load["g"][level // 2]
            s = point(path[level], bits)
            if engine_order:
                zl = z[level]
            else:
                zl = load["resid"][level]
                for j in range(level + 1, levels):
                    if j // 2 > level // 2:
                        zl -= coefficients(load, level, j)[0] * point(path[j], load["pam_bits"][j])
                zl = sat(zl, Z_W)
            ped = min(ped + increment(zl, g, s), PED_MAX)
            if engine_order:
                for m in range(level):
                    if m // 2 < level // 2:
                        z[m] = sat(z[m] - coefficients(load, m, level)[0] * s, Z_W)
        leaves.append((path, ped))
    return leaves


def exhaustive_max_log(load, labels, leaves):
    """Max-log over a whole tree, formed with arrays over the leaves."""
    levels = load["n_levels"]
    tables = labels[load["tag"]["desc_slot"]]
    paths = np.array([leaf[0][:levels] for leaf in leaves], dtype=np.int64)
    peds = np.array([leaf[1] for leaf in leaves], dtype=np.int64)
    keys = [paths[:, level] for level in range(levels)] + [peds]
    best = int(np.lexsort(keys)[0])
    ml_path = list(paths[best]) + [0] * (LEVELS - levels)
    ml_path = [int(index) for index in ml_path]
    ml_ped = int(peds[best])
    cbar = {}
    if not load["soft_en"]:
        return ml_path, ml_ped, cbar
    wide = levels > 8
    for m in range(levels):
        bits = load["pam_bits"][m]
        codes = np.array([label_of(tables, m, int(i), bits) for i in paths[:, m]])
        for j in range(min(bits, 3 if wide else 6)):
            flipped = ((codes >> j) & 1) != ((codes[best] >> j) & 1)
            nearest = int(peds[flipped].min()) if flipped.any() else PED_MAX
            clamp = min(ml_ped + load["clip_metric"][m // 2], PED_MAX)
            cbar[(m, j)] = min(nearest, clamp)
    return ml_path, ml_ped, cbar


# ============================================================================
# Packing of the ports' structures
# ============================================================================


def pack(fields):
    """fields: (width, value) from the most significant end."""
    word = 0
    for width, value in fields:
        word = (word << width) | (value & ((1 << width) - 1))
    return word


def tag_fields(tag):
    return [(width, tag[name]) for name, width in TAG_FIELDS]


def pack_load(load):
    fields = [(5, load["n_levels"])]
    fields += [(3, load["pam_bits"][i]) for i in reversed(range(LEVELS))]
    fields += [(G_W, load["g"][i]) for i in reversed(range(STREAMS))]
    for key, width in (("a", A_W), ("a_norm", AN_W)):
        for p in reversed(range(OFF_DIAG)):
            fields += [(width, load[key][p][1]), (width, load[key][p][0])]
    fields += [(CTR_W, load["center"][i]) for i in reversed(range(LEVELS))]
    fields += [(Z_W, load["resid"][i]) for i in reversed(range(LEVELS))]
    fields += [(1, load["soft_en"])]
    fields += [(PED_W, load["clip_metric"][i]) for i in reversed(range(STREAMS))]
    fields += [(CAP_W, load["cap"]), (1, load["cap_en"]), (KB_K_W, load["kb_k"])]
    fields += [(PERM_W, load["perm"][i]) for i in reversed(range(STREAMS))]
    fields += tag_fields(load["tag"])
    return pack(fields)


LOAD_W = 5 + 3 * 16 + 22 * 8 + 2 * 24 * 56 + 20 * 16 + 28 * 16 + 1 + 40 * 8 + 16 + 1 + 5 + 24 + 78
RESULT_W = 78 + 24 + 96 + 40 + 24 + 6 + 2 + 480
LABELS_W = 2 * LABEL_BITS


def pack_result(head, beat, entries):
    fields = tag_fields(head["tag"])
    fields += [(PERM_W, head["perm"][i]) for i in reversed(range(STREAMS))]
    fields += [(PT_IDX_W, head["ml_idx"][i]) for i in reversed(range(LEVELS))]
    fields += [(PED_W, head["lambda_ml"]), (PASS_W, 0)]
    # erasure, no_leaf, chan_bad, late, deadline_stop, budget_stop
    fields += [(1, 0)] * 6
    fields += [(2, beat)]
    fields += [(PED_W, entries[i]) for i in reversed(range(CBAR_ENTRIES))]
    return pack(fields)


def hex_word(value, width):
    return format(value, "0%dx" % ((width + 3) // 4))


# ============================================================================
# Labels
# ============================================================================


def label_table(rng, style):
    table = 0
    for bits in range(1, 7):
        size = 1 << bits
        if style == "gray":
            codes = [i ^ (i >> 1) for i in range(size)]
        elif style == "any":
            codes = [rng.randrange(size) for _ in range(size)]
        else:
            codes = list(range(size))
            rng.shuffle(codes)
        for index, code in enumerate(codes):
            table |= code << (LABEL_OFFSET[bits] + bits * index)
    return table


def draw_labels(rng, style):
    """Both descriptor slots, each (label_i, label_q)."""
    return [(label_table(rng, style), label_table(rng, style)) for _ in range(2)]


# ============================================================================
# Stimulus
# ============================================================================


def draw_mods(rng, n_streams):
    high = 6 if n_streams <= 4 else 3
    mods = [rng.randint(0, high) for _ in range(STREAMS)]
    if rng.random() < 0.3:
        mods = [mods[0]] * STREAMS
    return mods


def draw_clips(rng):
    clips = []
    for _ in range(STREAMS):
        roll = rng.random()
        if roll < 0.1:
            clips.append(PED_MAX)
        elif roll < 0.15:
            clips.append(rng.randint(1, 255))
        else:
            clips.append(int(2 ** rng.uniform(8, 39)))
    return clips


def draw_k(rng):
    if rng.random() < 0.3:
        return rng.choice([1, 2, 15, 16])
    return rng.randint(1, K_MAX)


def draw_tag(rng):
    return {name: rng.getrandbits(width) for name, width in TAG_FIELDS}


def quantize_record(r_matrix, perm, n_streams):
    record = {"r_diag": [0] * STREAMS, "inv_r": [0] * STREAMS,
              "r_off": [[0, 0] for _ in range(OFF_DIAG)], "perm": list(perm)}
    for k in range(n_streams):
        code = sat_u(int(round(abs(r_matrix[k, k]) * (1 << R_FRAC))), R_W)
        record["r_diag"][k] = code
        if code == 0:
            record["inv_r"][k] = (1 << INV_R_W) - 1
        else:
            record["inv_r"][k] = sat_u(((1 << (R_FRAC + INV_R_FRAC + 1)) // code + 1) // 2, INV_R_W)
    for p, (k, j) in enumerate(PAIRS):
        if j < n_streams:
            value = r_matrix[k, j]
            record["r_off"][p] = [sat(int(round(value.real * (1 << R_FRAC))), R_W),
                                  sat(int(round(value.imag * (1 << R_FRAC))), R_W)]
    return record


def quantize_vector(values, n_streams):
    result = [(0, 0)] * STREAMS
    for k in range(n_streams):
        result[k] = (sat(int(round(values[k].real * (1 << Z_FRAC))), Z_W),
                     sat(int(round(values[k].imag * (1 << Z_FRAC))), Z_W))
    return result


def full_perm(rng, order):
    rest = [i for i in range(STREAMS) if i not in order]
    rng.shuffle(rest)
    return list(order) + rest


def draw_channel(rng, nrng, n_streams, style):
    antennas = rng.randint(n_streams, 8)
    h = (nrng.standard_normal((antennas, n_streams))
         + 1j * nrng.standard_normal((antennas, n_streams))) / np.sqrt(2)
    if style == "singular":
        roll = rng.random()
        a, b = rng.sample(range(n_streams), 2) if n_streams > 1 else (0, 0)
        if n_streams > 1 and roll < 0.35:
            h[:, b] = h[:, a]
        elif n_streams > 1 and roll < 0.7:
            eps = 10 ** rng.uniform(-6, -2)
            h[:, b] = h[:, a] + eps * (nrng.standard_normal(antennas)
                                       + 1j * nrng.standard_normal(antennas))
        else:
            h[:, a] *= 10 ** rng.uniform(-6, -2)
    return h


def sorted_qr(rng, h, n_streams):
    """QR of the channel with its columns reordered, diagonal real and
    non-negative. Returns R, Q and the order of input streams."""
    if rng.random() < 0.5:
        order = list(np.argsort(np.linalg.norm(h, axis=0), kind="stable"))
    else:
        order = list(range(n_streams))
        rng.shuffle(order)
    q, r = np.linalg.qr(h[:, order])
    for k in range(n_streams):
        if abs(r[k, k]) > 0:
            phase = r[k, k] / abs(r[k, k])
            r[k, :] *= np.conj(phase)
            q[:, k] *= phase
    return r, q, [int(i) for i in order]


def symbols(rng, mods, n_streams):
    """Transmitted points per input stream: (index_i, index_q) and value."""
    indices, values = [], np.zeros(n_streams, dtype=complex)
    for i in range(n_streams):
        mod = mods[i]
        pi, pq = PAM_I[mod], PAM_Q[mod]
        index_i = rng.randrange(1 << pi)
        index_q = rng.randrange(1 << pq)
        indices.append((index_i, index_q))
        values[i] = K_MOD[mod] / 65536.0 * complex(point(index_i, pi), point(index_q, pq))
    return indices, values


def channel_load(rng, nrng, n_streams, style, mods):
    h = draw_channel(rng, nrng, n_streams, style)
    r, q, order = sorted_qr(rng, h, n_streams)
    _, x = symbols(rng, mods, n_streams)
    snr_db = rng.uniform(-5, 40)
    sigma = 10 ** (-snr_db / 20)
    noise = sigma * (nrng.standard_normal(h.shape[0])
                     + 1j * nrng.standard_normal(h.shape[0])) / np.sqrt(2)
    y = h @ x + noise
    if rng.random() < 0.05:
        y = 4 * (nrng.standard_normal(h.shape[0]) + 1j * nrng.standard_normal(h.shape[0]))
    ytilde = q.conj().T @ y
    return quantize_record(r, full_perm(rng, order), n_streams), quantize_vector(ytilde, n_streams)


def random_record(rng, n_streams, ytilde_limit):
    """R record and rotated vector with every code drawn over its format."""
    def edge(width, signed):
        low = -(1 << (width - 1)) if signed else 0
        high = (1 << (width - 1)) - 1 if signed else (1 << width) - 1
        roll = rng.random()
        if roll < 0.1:
            return low
        if roll < 0.2:
            return high
        if roll < 0.3:
            return rng.randint(-2, 2) if signed else rng.randint(0, 2)
        return rng.randint(low, high)

    record = {"r_diag": [0] * STREAMS, "inv_r": [0] * STREAMS,
              "r_off": [[0, 0] for _ in range(OFF_DIAG)],
              "perm": full_perm(rng, rng.sample(range(STREAMS), n_streams))}
    for k in range(n_streams):
        record["r_diag"][k] = edge(R_W, False)
        record["inv_r"][k] = edge(INV_R_W, False)
    for p, (k, j) in enumerate(PAIRS):
        if j < n_streams:
            record["r_off"][p] = [edge(R_W, True), edge(R_W, True)]
    ytilde = [(0, 0)] * STREAMS
    for k in range(n_streams):
        ytilde[k] = tuple(max(-ytilde_limit, min(ytilde_limit, edge(Z_W, True)))
                          for _ in range(2))
    return record, ytilde


def tie_vector(rng, load_args, record, n_streams):
    """Rotated vector that puts a chosen path exactly on its points, or
    halfway between two points, at every level."""
    load = prepare(record, [(0, 0)] * STREAMS, *load_args)
    levels = 2 * n_streams
    path = [0] * LEVELS
    resid = [0] * LEVELS
    for level in range(levels - 1, -1, -1):
        bits = load["pam_bits"][level]
        path[level] = rng.randrange(1 << bits)
        value = load["g"][level // 2] * point(path[level], bits)
        for j in range(level + 1, levels):
            if j // 2 > level // 2:
                value += coefficients(load, level, j)[0] * point(path[j], load["pam_bits"][j])
        roll = rng.random()
        if roll < 0.45:
            value += rng.choice([-1, 1]) * load["g"][level // 2]
        elif roll < 0.6:
            value += rng.randint(-3, 3)
        resid[level] = sat(value, Z_W)
    return [(resid[2 * k + 1], resid[2 * k]) for k in range(STREAMS)]


SMALL_TREES = [
    [0], [1], [2], [0, 0], [0, 1], [1, 0], [1, 1], [0, 0, 0], [0, 0, 1], [0, 1, 0],
    [1, 0, 0], [0, 0, 0, 0],
]


def make_load(rng, nrng, kind):
    """One load of the given kind: rayleigh, small, ties, singular, extreme,
    overrange, or mixed, which draws one of them."""
    if kind == "mixed":
        kind = rng.choice(["rayleigh", "rayleigh", "small", "ties", "singular", "extreme"])
    if kind == "small":
        tree = rng.choice(SMALL_TREES)
        n_streams = len(tree)
        style = rng.choice(["rayleigh", "rayleigh", "singular"])
    else:
        n_streams = rng.randint(1, STREAMS)
        if rng.random() < 0.25:
            n_streams = rng.choice([1, 4, 5, 8])
        style = {"ties": rng.choice(["rayleigh", "singular"]),
                 "singular": "singular"}.get(kind, "rayleigh")
    mods = draw_mods(rng, n_streams)
    kb_k = draw_k(rng)
    soft = rng.random() < 0.75
    clips = draw_clips(rng)
    tag = draw_tag(rng)
    cap = rng.getrandbits(CAP_W)
    cap_en = rng.getrandbits(1)

    if kind in ("extreme", "overrange"):
        limit = 256 << Z_FRAC if kind == "extreme" else 1 << (Z_W - 1)
        record, ytilde = random_record(rng, n_streams, limit)
    elif kind == "small":
        # The tree shape is given per sorted stream, so the modulations follow
        # the record's order of input streams
        record, ytilde = channel_load(rng, nrng, n_streams, style, [0] * STREAMS)
        for k in range(n_streams):
            mods[record["perm"][k]] = tree[k]
        if rng.random() < 0.5:
            kb_k = rng.randint(min(leaf_count_of(tree), K_MAX), K_MAX)
    else:
        record, ytilde = channel_load(rng, nrng, n_streams, style, mods)
        if kind == "ties":
            ytilde = tie_vector(rng, (mods, clips, n_streams, soft, kb_k, cap, cap_en, tag),
                                record, n_streams)
    return prepare(record, ytilde, mods, clips, n_streams, soft, kb_k, cap, cap_en, tag)


def leaf_count_of(tree_mods):
    count = 1
    for mod in tree_mods:
        count *= 1 << (PAM_I[mod] + PAM_Q[mod])
    return count


# ============================================================================
# Self-checks
# ============================================================================


def check_load(load, labels, stats):
    """Checks of the reference against itself. Returns a list of faults."""
    faults = []
    trace = []
    beats, leaves, (ml_path, ml_ped, cbar) = kbest_result(load, labels, trace)
    levels = load["n_levels"]

    # Enumeration visits every point once, ordered children are sorted
    for step in trace:
        bits = load["pam_bits"][step["level"]]
        for children in step["lists"]:
            if sorted(index for index, _ in children) != list(range(1 << bits)):
                faults.append("enumeration of level %d misses a point" % step["level"])

    # Children the engine calls ordered come in non-decreasing PED
    for step in trace:
        bits = load["pam_bits"][step["level"]]
        g = load["g"][step["level"] // 2]
        for (z, _, best), children in zip(step["inputs"], step["lists"]):
            if ordered_flag(z, g, bits, best):
                stats["ordered_parents"] += 1
                if any(a[1] > b[1] for a, b in zip(children, children[1:])):
                    faults.append("ordered children of level %d out of order" % step["level"])

    # Merge against a sort wherever every parent's children are sorted
    for step in trace:
        lists = step["lists"]
        if all(all(a[1] <= b[1] for a, b in zip(children, children[1:])) for children in lists):
            pool = [(ped, rank, place, index)
                    for rank, children in enumerate(lists)
                    for place, (index, ped) in enumerate(children)]
            pool.sort()
            want = pool[:min(load["kb_k"], TURNS)]
            got = [(ped, rank, place, path[step["level"]])
                   for path, ped, rank, place in step["chosen"]]
            stats["sorted_levels"] += 1
            if want != got:
                faults.append("merge of level %d differs from the sort" % step["level"])
        else:
            stats["unsorted_levels"] += 1

    # Survivor count
    nodes = 1
    for step in trace:
        nodes *= 1 << load["pam_bits"][step["level"]]
        if len(step["chosen"]) != min(nodes, load["kb_k"], TURNS):
            faults.append("level %d keeps %d survivors" % (step["level"], len(step["chosen"])))

    # Exhaustive max-log when the list must hold every leaf
    if leaf_count(load) <= 1024:
        every = exhaustive_leaves(load)
        engine = exhaustive_leaves(load, engine_order=True)
        if [ped for _, ped in every] != [ped for _, ped in engine]:
            stats["engine_differs"] += 1
        if leaf_count(load) <= load["kb_k"]:
            stats["exhaustive"] += 1
            if sorted(map(lambda leaf: (tuple(leaf[0]), leaf[1]), every)) != \
                    sorted(map(lambda leaf: (tuple(leaf[0]), leaf[1]), leaves)):
                faults.append("list differs from every leaf")
            full = exhaustive_max_log(load, labels, every)
            if full != (ml_path, ml_ped, cbar):
                faults.append("result differs from exhaustive max-log")
        # every leaf of the list is a leaf of the tree with its own PED
        peds = {tuple(path): ped for path, ped in every}
        for path, ped in leaves:
            if peds.get(tuple(path)) != ped:
                faults.append("leaf PED differs from the exhaustive PED")
    return faults


def selftest(seed, count):
    rng = random.Random(seed)
    nrng = np.random.default_rng(seed)
    stats = {"ordered_parents": 0, "sorted_levels": 0, "unsorted_levels": 0, "exhaustive": 0, "engine_differs": 0}
    faults = 0
    kinds = ["small", "small", "ties", "singular", "rayleigh", "extreme"]
    for n in range(count):
        kind = kinds[n % len(kinds)]
        load = make_load(rng, nrng, kind)
        labels = draw_labels(rng, rng.choice(["random", "gray", "any"]))
        for fault in check_load(load, labels, stats):
            faults += 1
            if faults <= 10:
                print("load %d (%s): %s" % (n, kind, fault))
    # Exhaustive equivalence must have been exercised
    if stats["exhaustive"] < count // 10 or stats["sorted_levels"] == 0:
        print("self-check exercised too little: %s" % stats)
        faults += 1
    print("self-check: %d loads, %d faults, %s" % (count, faults, stats))
    return faults == 0


# ============================================================================
# Vector files
# ============================================================================


def write_set(folder, seed, count, kind, label_style):
    rng = random.Random(seed)
    nrng = np.random.default_rng(seed)
    os.makedirs(folder, exist_ok=True)
    labels = draw_labels(rng, label_style)
    exhaustive = 0
    tied_turns = 0
    ml_ties = 0
    with open(os.path.join(folder, "labels.hex"), "w") as out:
        for label_i, label_q in labels:
            out.write(hex_word((label_i << LABEL_BITS) | label_q, LABELS_W) + "\n")
    with open(os.path.join(folder, "loads.hex"), "w") as loads, \
            open(os.path.join(folder, "expect.hex"), "w") as expect, \
            open(os.path.join(folder, "fields.txt"), "w") as fields:
        for _ in range(count):
            load = make_load(rng, nrng, kind)
            trace = []
            beats, leaves, (ml_path, ml_ped, _) = kbest_result(load, labels, trace)
            tied_turns += trace[-1]["tied_turns"] > 0
            ml_ties += sum(1 for _, ped in leaves if ped == ml_ped) > 1
            if leaf_count(load) <= load["kb_k"]:
                full = exhaustive_max_log(load, labels, exhaustive_leaves(load))
                if full != max_log(load, labels, leaves):
                    print("K-best differs from exhaustive max-log on a full list")
                    return False
                exhaustive += 1
            loads.write(hex_word(pack_load(load), LOAD_W) + "\n")
            for head, beat, entries in beats:
                expect.write(hex_word(pack_result(head, beat, entries), RESULT_W) + "\n")
            fields.write("%d %d %d %d %x\n" % (load["n_levels"], load["kb_k"], load["soft_en"],
                                               load["tag"]["t_slot"], ml_ped))
    print("%s: %d loads, %d with K at least the leaf count, %d with a tie in the merge, "
          "%d with a tie for the ML leaf" % (folder, count, exhaustive, tied_turns, ml_ties))
    return True


def cover(folders):
    """Stimulus coverage of the sets: every K, level count and modulation,
    both modes, and lists that hold every leaf."""
    ks, levels, bits, modes = set(), set(), set(), set()
    full = 0
    for folder in folders:
        with open(os.path.join(folder, "loads.hex")) as loads:
            for line in loads.read().split():
                load = unpack_load(int(line, 16))
                ks.add(load["kb_k"])
                levels.add(load["n_levels"])
                modes.add(load["soft_en"])
                bits.update(load["pam_bits"][:load["n_levels"]])
                full += leaf_count(load) <= load["kb_k"]
    missing = []
    missing += ["K %d" % k for k in range(1, K_MAX + 1) if k not in ks]
    missing += ["%d levels" % l for l in range(2, LEVELS + 1, 2) if l not in levels]
    missing += ["%d bits per axis" % b for b in range(0, 7) if b not in bits]
    missing += ["soft" if 1 not in modes else "", "hard" if 0 not in modes else ""]
    missing = [item for item in missing if item]
    if full < 50:
        missing.append("only %d loads with K at least the leaf count" % full)
    print("coverage: K %s, levels %s, bits per axis %s, %d full lists" % (
        sorted(ks), sorted(levels), sorted(bits), full))
    for item in missing:
        print("coverage: no load with %s" % item)
    return not missing


def read_load(folder, index):
    with open(os.path.join(folder, "loads.hex")) as loads:
        word = int(loads.read().split()[index], 16)
    return unpack_load(word)


def unpack_load(word):
    layout = [("n_levels", 5, 1)]
    layout += [("pam_bits", 3, LEVELS), ("g", G_W, STREAMS), ("a", A_W, 2 * OFF_DIAG),
               ("a_norm", AN_W, 2 * OFF_DIAG), ("center", CTR_W, LEVELS), ("resid", Z_W, LEVELS),
               ("soft_en", 1, 1), ("clip_metric", PED_W, STREAMS), ("cap", CAP_W, 1),
               ("cap_en", 1, 1), ("kb_k", KB_K_W, 1), ("perm", PERM_W, STREAMS)]
    layout += [(name, width, 1) for name, width in TAG_FIELDS]
    signed = {"a", "a_norm", "center", "resid"}
    position = LOAD_W
    raw = {}
    for name, width, count in layout:
        values = []
        for _ in range(count):
            position -= width
            value = (word >> position) & ((1 << width) - 1)
            if name in signed and value >> (width - 1):
                value -= 1 << width
            values.append(value)
        raw[name] = list(reversed(values)) if count > 1 else values[0]
    load = {name: raw[name] for name in raw if name not in dict(TAG_FIELDS)}
    load["a"] = [raw["a"][2 * p:2 * p + 2] for p in range(OFF_DIAG)]
    load["a_norm"] = [raw["a_norm"][2 * p:2 * p + 2] for p in range(OFF_DIAG)]
    load["tag"] = {name: raw[name] for name, _ in TAG_FIELDS}
    return load


def read_labels(folder):
    labels = []
    with open(os.path.join(folder, "labels.hex")) as lines:
        for line in lines.read().split():
            word = int(line, 16)
            labels.append((word >> LABEL_BITS, word & ((1 << LABEL_BITS) - 1)))
    return labels


def show(folder, index):
    """Prints one load of a set with its search, for a failure report."""
    load = read_load(folder, index)
    labels = read_labels(folder)
    levels = load["n_levels"]
    print("load %d of %s" % (index, folder))
    print("  n_levels %d  kb_k %d  soft_en %d  desc_slot %d" % (
        levels, load["kb_k"], load["soft_en"], load["tag"]["desc_slot"]))
    print("  pam_bits[L-1:0] %s" % [load["pam_bits"][l] for l in reversed(range(levels))])
    print("  g[k] %s" % load["g"][:levels // 2])
    print("  resid[L-1:0] %s" % [load["resid"][l] for l in reversed(range(levels))])
    print("  center[L-1:0] %s" % [load["center"][l] for l in reversed(range(levels))])
    for p, (k, j) in enumerate(PAIRS):
        if j < levels // 2:
            print("  pair %d (%d,%d): a %s a_norm %s" % (p, k, j, load["a"][p], load["a_norm"][p]))
    print("  clip_metric %s" % load["clip_metric"][:levels // 2])
    trace = []
    beats, leaves, (ml_path, ml_ped, cbar) = kbest_result(load, labels, trace)
    for step in trace:
        chosen = ["r%d:%d/%d" % (rank, path[step["level"]], ped)
                  for path, ped, rank, _ in step["chosen"]]
        print("  level %2d survivors (parent rank:index/PED) %s" % (step["level"], " ".join(chosen)))
    print("  ml_idx[L-1:0] %s  lambda_ml %d" % ([ml_path[l] for l in reversed(range(levels))], ml_ped))
    for head, beat, entries in beats:
        print("  beat %d cbar[11:0] %s" % (beat, list(reversed(entries))))


# ============================================================================
# Command line
# ============================================================================


def main():
    parser = argparse.ArgumentParser()
    sub = parser.add_subparsers(dest="command", required=True)
    gen = sub.add_parser("gen")
    gen.add_argument("folder")
    gen.add_argument("--seed", type=int, default=1)
    gen.add_argument("--count", type=int, default=100)
    gen.add_argument("--kind", default="mixed")
    gen.add_argument("--labels", default="random", choices=["random", "gray", "any"])
    check = sub.add_parser("selftest")
    check.add_argument("--seed", type=int, default=1)
    check.add_argument("--count", type=int, default=3000)
    covered = sub.add_parser("cover")
    covered.add_argument("folders", nargs="+")
    view = sub.add_parser("show")
    view.add_argument("folder")
    view.add_argument("index", type=int)
    args = parser.parse_args()
    if args.command == "gen":
        return 0 if write_set(args.folder, args.seed, args.count, args.kind, args.labels) else 1
    if args.command == "selftest":
        return 0 if selftest(args.seed, args.count) else 1
    if args.command == "cover":
        return 0 if cover(args.folders) else 1
    show(args.folder, args.index)
    return 0


if __name__ == "__main__":
    sys.exit(main())
