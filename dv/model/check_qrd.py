#!/usr/bin/env python3
# ============================================================================
# check_qrd.py : model QRD against the QRD section's bit-exact model
# ============================================================================
"""Compares sit_model_qrd_wide of the reference model library with qrd_fixed
of the QR decomposition section's model on random matrices of every kind,
of four and of eight columns.

Usage: python3 dv/model/check_qrd.py LIBRARY [--count N] [--seed S]
where LIBRARY is the shared model library (make -C dv/model builds
build/model/libsit_model.so).
"""

import argparse
import ctypes
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, os.path.join(HERE, "..", "qrd"))
import qrd_ref  # noqa: E402

STREAMS = qrd_ref.STREAMS
ANTENNAS = qrd_ref.ANTENNAS

# Packed sit_rrec_t of eight streams: r_diag, inv_r, r_off, perm
RREC_W = (STREAMS * qrd_ref.R_W + STREAMS * qrd_ref.INV_R_W
          + len(qrd_ref.PAIRS) * 2 * qrd_ref.R_W + STREAMS * qrd_ref.PERM_W)
RREC_WORDS = (RREC_W + 31) // 32

# Fields of the response below the record: subcarrier, bank, end and last
RSP_TAIL_W = qrd_ref.SC_W + 3


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("library")
    parser.add_argument("--count", type=int, default=300)
    parser.add_argument("--seed", type=int, default=11)
    args = parser.parse_args()

    lib = ctypes.CDLL(os.path.abspath(args.library))
    word = ctypes.c_uint32
    rng = np.random.default_rng(args.seed)
    checked = 0
    failed = 0

    # Every kind as drawn with four and with eight columns, then counts
    # above the port sizes for both
    cases = [(kind, False) for kind in qrd_ref.KINDS * args.count]
    cases += [(kind, True) for kind in qrd_ref.KINDS * args.count]
    over = max(1, args.count // 10)
    cases += [("overcount", False)] * over + [("overcount", True)] * over
    wide_count = sum(1 for _, wide in cases if wide)

    for kind, wide in cases:
        h, n_ant, n_str, mmse, sigma2, sigma = qrd_ref.random_case(rng, kind, wide=wide)
        columns = (word * (8 * STREAMS))()
        for j in range(STREAMS):
            for i in range(ANTENNAS):
                columns[8 * j + i] = (h[i][j][0] & 0xFFFF) | ((h[i][j][1] & 0xFFFF) << 16)
        qh = (word * (8 * STREAMS))()
        rrec = (word * RREC_WORDS)()
        lib.sit_model_qrd_wide(columns, n_str, n_ant, mmse, (word * STREAMS)(*sigma2),
                               (word * STREAMS)(*sigma), qh, rrec)
        ref = qrd_ref.qrd_fixed(h, n_ant, n_str, mmse, sigma2, sigma)

        # Record bits of the packed response, above the tail fields
        got = 0
        for index in reversed(range(RREC_WORDS)):
            got = (got << 32) | rrec[index]
        expected = (qrd_ref.pack_rsp(ref, 0, 0, 0, 0) >> RSP_TAIL_W) & ((1 << RREC_W) - 1)
        same = got == expected
        for k in range(STREAMS):
            for i in range(ANTENNAS):
                value = qh[8 * k + i]
                if (value & 0xFFFF) != (ref["qh"][k][i][0] & 0xFFFF):
                    same = False
                if (value >> 16) != (ref["qh"][k][i][1] & 0xFFFF):
                    same = False
        checked += 1
        if not same:
            failed += 1
            if failed <= 3:
                print("mismatch: %s, %d columns, %d antennas, %d streams, mmse %d" % (
                    kind, STREAMS if wide else qrd_ref.NARROW, n_ant, n_str, mmse))

    print("qrd: %d matrices compared (%d of eight columns, %d with counts above the port "
          "sizes), %d differ" % (checked, wide_count, 2 * over, failed))
    print("%d passed, %d failed" % (checked - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
