#!/usr/bin/env python3
"""Write the rk_upd unit-test vectors: a static channel and the test plan."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import upd_ref  # noqa: E402

BLOCKS = 1200
MU_SHIFT = 8
FREEZE_FIRST = 953
FREEZE_LAST = 1039
INJECT_AFTER = 904
COST_FIRST = (0, 40)
COST_LAST = (800, 880)
ANGLE = 0.3
PHASE = 0.7
DGD = 0.5
SEED = 7

# Case name: 16QAM and the code of UPD_CFG.ERR_MODE
CASES = {"": (False, 0), "qam16": (True, 0), "radius": (True, 1), "radius_qpsk": (False, 1)}


def tracker_matrix():
    """A fixed, slightly rotating tracker matrix in 12 fraction bits."""
    angle = 0.1
    entries = np.array([np.cos(angle) * np.exp(0.05j), -np.sin(angle),
                        np.sin(angle), np.cos(angle) * np.exp(-0.05j)])
    return np.round(entries.real * 4096) + 1j * np.round(entries.imag * 4096)


def word(value, width=14):
    return int(value) & ((1 << width) - 1)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)

    if args.case not in CASES:
        parser.error(f"unknown case {args.case}")
    qam16, err_mode = CASES[args.case]
    mode = "16QAM" if qam16 else "QPSK"
    print(f"gen: {mode}, error mode {err_mode}, on a static channel, {BLOCKS} blocks, angle {ANGLE} rad, "
          f"DGD {DGD} samples")
    spec_x, spec_y = upd_ref.make_channel(BLOCKS, SEED, ANGLE, PHASE, DGD, qam16)
    trk = tracker_matrix()

    # Spectra, one line per block and bin: x_re x_im y_re y_im
    with open(os.path.join(args.out, "cd.hex"), "w") as handle:
        for block in range(BLOCKS):
            for k in range(256):
                packed = (word(spec_x[block, k].real) << 42 | word(spec_x[block, k].imag) << 28
                          | word(spec_y[block, k].real) << 14 | word(spec_y[block, k].imag))
                handle.write(f"{packed:014x}\n")

    # Plan for the testbench
    plan = {
        "blocks": BLOCKS,
        "mu_shift": MU_SHIFT,
        "freeze_first": FREEZE_FIRST,
        "freeze_last": FREEZE_LAST,
        "inject_after": INJECT_AFTER,
        "cost_first_lo": COST_FIRST[0],
        "cost_first_hi": COST_FIRST[1],
        "cost_last_lo": COST_LAST[0],
        "cost_last_hi": COST_LAST[1],
        "qam16": int(qam16),
        "err_mode": err_mode,
    }
    with open(os.path.join(args.out, "plan.txt"), "w") as handle:
        for key, value in plan.items():
            handle.write(f"{value}\n")
        for entry in trk:
            handle.write(f"{int(entry.real)} {int(entry.imag)}\n")
    np.savez(os.path.join(args.out, "vectors.npz"), spec_x=spec_x[:8], spec_y=spec_y[:8],
             trk=trk, mu_shift=MU_SHIFT, qam16=qam16, err_mode=err_mode)
    print(f"gen: wrote {args.out}/cd.hex and plan.txt")


if __name__ == "__main__":
    main()
