#!/usr/bin/env python3
"""Checks rk_cdiv results against NumPy"""
import argparse
import os
import sys

import numpy as np

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__)))))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from rk_model import cdiv as cdiv_model  # noqa: E402

BOUND = 2.0**-9
THRESH = 1 << 18
FITS = 1.95
SAT = 8191


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    data = np.load(os.path.join(args.out, "cdiv_cases.npz"))
    cases = data["h"]
    names = data["name"]
    slots = [data["slot0"], data["slot1"]]
    rows = np.loadtxt(os.path.join(args.out, "cdiv_out.txt"), dtype=np.int64, ndmin=2)
    print(f"check: {len(rows)} results for {len(cases)} matrices")
    if len(rows) != len(cases):
        print("FAIL check: result count")
        return 1

    failures = 0
    mismatches = 0

    # Bit-exact expected words from the transaction-level model
    expected_re, expected_im, expected_flag = cdiv_model.invert(
        np.stack([c.reshape(4).real for c in cases]).astype(np.int64),
        np.stack([c.reshape(4).imag for c in cases]).astype(np.int64))

    def report(text):
        if failures < 20:
            print(text)
    worst = {}
    flagged = {}
    for row in rows:
        engine, order, flag = int(row[0]), int(row[1]), int(row[2])
        index = slots[engine][order]
        name = str(names[index])
        hq = cases[index]
        if (np.any(row[3::2] != expected_re[index]) or np.any(row[4::2] != expected_im[index])
                or bool(flag) != bool(expected_flag[index])):
            if mismatches < 10:
                print(f"FAIL {name} #{index}: model {list(expected_re[index])} {list(expected_im[index])} "
                      f"{bool(expected_flag[index])}, seen {list(row[3::2])} {list(row[4::2])} {flag}")
            mismatches += 1
        w = (row[3::2] + 1j * row[4::2]).reshape(2, 2) / 4096.0
        h = hq / 4096.0

        # Exact det in units of 2^-24
        a, b, c, d = [complex(x) for x in hq.reshape(4)]
        det = a * d - b * c
        below = -THRESH <= det.real < THRESH and -THRESH <= det.imag < THRESH

        if below:
            if not flag or np.any(row[3:] != SAT):
                report(f"FAIL {name} #{index}: det {det} below the threshold, flag {flag}")
                failures += 1
            flagged[name] = flagged.get(name, 0) + 1
            continue

        inverse = np.linalg.inv(h)
        largest = max(np.max(np.abs(inverse.real)), np.max(np.abs(inverse.imag)))
        if flag:
            flagged[name] = flagged.get(name, 0) + 1
            if largest < FITS:
                report(f"FAIL {name} #{index}: flagged, inverse fits ({largest:.4f})")
                failures += 1
            continue

        error = w @ h - np.eye(2)
        value = max(np.max(np.abs(error.real)), np.max(np.abs(error.imag)))
        worst[name] = max(worst.get(name, 0.0), value)
        if value > BOUND:
            report(f"FAIL {name} #{index}: |WH - I| = {value:.6f}, bound {BOUND:.6f}")
            failures += 1

    for name in sorted(set(str(n) for n in names)):
        total = int(np.sum(names == name))
        print(f"check: {name:14s} {total:5d} matrices, {flagged.get(name, 0):5d} flagged, "
              f"worst |WH - I| {worst.get(name, 0.0):.6f} (2^{np.log2(max(worst.get(name, 1e-12), 1e-12)):.2f})")
    print(f"check: {len(rows) - mismatches} of {len(rows)} results equal to the model")
    if failures or mismatches:
        print(f"FAIL check: {failures} matrices off the bound, {mismatches} off the model")
        return 1
    print("PASS check")
    return 0


if __name__ == "__main__":
    sys.exit(main())
