#!/usr/bin/env python3
# ============================================================================
# check_qrd.py : model QRD against the QRD section's bit-exact model
# ============================================================================
"""Compares sit_model_qrd_one of the reference model library with qrd_fixed
of the QR decomposition section's model on random matrices of every kind.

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
    # Every kind as drawn, then with counts above 8 antennas or 4 streams
    cases = [(kind, False) for kind in qrd_ref.KINDS * args.count]
    cases += [(kind, True) for kind in qrd_ref.KINDS * max(1, args.count // 10)]
    for kind, over in cases:
        h, n_ant, n_str, mmse, sigma2, sigma = qrd_ref.random_case(rng, kind)
        if over:
            n_ant = int(rng.integers(8, 16))
            n_str = int(rng.integers(4, 8))
            if n_ant == 8 and n_str == 4:
                n_ant = 15
        columns = (word * 32)()
        for j in range(4):
            for i in range(8):
                columns[8 * j + i] = (h[i][j][0] & 0xFFFF) | ((h[i][j][1] & 0xFFFF) << 16)
        qh = (word * 32)()
        rrec = (word * 14)()
        lib.sit_model_qrd_one(columns, n_str, n_ant, mmse, (word * 4)(*sigma2),
                              (word * 4)(*sigma), qh, rrec)
        ref = qrd_ref.qrd_fixed(h, n_ant, n_str, mmse, sigma2, sigma)

        # Record bits of the packed response, below subcarrier and flags
        got = 0
        for index in reversed(range(14)):
            got = (got << 32) | rrec[index]
        expected = (qrd_ref.pack_rsp(ref, 0, 0, 0, 0) >> 13) & ((1 << 424) - 1)
        same = got == expected
        for k in range(4):
            for i in range(8):
                value = qh[8 * k + i]
                if (value & 0xFFFF) != (ref["qh"][k][i][0] & 0xFFFF):
                    same = False
                if (value >> 16) != (ref["qh"][k][i][1] & 0xFFFF):
                    same = False
        checked += 1
        if not same:
            failed += 1
            if failed <= 3:
                print("mismatch: %s, %d antennas, %d streams, mmse %d" % (
                    kind, n_ant, n_str, mmse))
    print("qrd: %d matrices compared (%d with counts above the port sizes), %d differ" % (
        checked, sum(1 for _, over in cases if over), failed))
    print("%d passed, %d failed" % (checked - failed, failed))
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
