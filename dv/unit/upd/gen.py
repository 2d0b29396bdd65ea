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
CASES = {"": (False, 0), "qam16": (True, 0), "radius": (True, 1), "radius_qpsk": (False, 1),
         "carrier": (False, 0), "decision": (False, 2), "decision_qam16": (True, 2), "switch": (False, 2),
         "unconfirmed": (False, 2), "switch_late": (False, 2)}

# Carrier cases: blocks with frame lock, first and last, and blocks whose corrected symbols are noisy
ROUTES = {"carrier": (0, BLOCKS - 1, None), "decision": (0, BLOCKS - 1, (330, 400)),
          "decision_qam16": (0, BLOCKS - 1, None), "switch": (200, 599, None),
          "unconfirmed": (0, BLOCKS - 1, None), "switch_late": (200, 599, None)}

# Cases whose frame lock is confirmed only from a later block. Elsewhere it is confirmed with the lock.
CONFIRM_FIRST = {"unconfirmed": 384}

# Cycles from y_* to rk_cpr's block on c_*. switch_late takes one more, as after a timing stuff, so at full
# width the last carrier block reaches rk_upd_err 8 cycles before the first tracker block after the skip.
CPR_DELAY = 38
CPR_DELAY_CASES = {"switch_late": 39}
FRAME_SYM = 37
FRAME_REF_TAG = 5
NOISE = 40
BURST_NOISE = 600


def tracker_matrix():
    """A fixed, slightly rotating tracker matrix in 12 fraction bits."""
    angle = 0.1
    entries = np.array([np.cos(angle) * np.exp(0.05j), -np.sin(angle),
                        np.sin(angle), np.cos(angle) * np.exp(-0.05j)])
    return np.round(entries.real * 4096) + 1j * np.round(entries.imag * 4096)


def word(value, width=14):
    return int(value) & ((1 << width) - 1)


def carrier_stream(qam16, route):
    """rk_cpr's blocks ahead of the line: corrected symbols with the frame and a phase per symbol.

    The symbols are not tied to the tracker output, because the test judges the update against the
    model and not its convergence.
    """
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
    from rk_model import frame  # noqa: E402

    first, last, burst = route
    rng = np.random.default_rng(SEED + 1)
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-frame.LEVEL, frame.LEVEL])
    known = {pol: frame.frame_symbols(pol) for pol in ("x", "y")}
    lock = np.zeros(BLOCKS, dtype=np.int64)
    lock[first:last + 1] = 1
    symbols = np.zeros((BLOCKS, 2, 2, 120), dtype=np.int64)
    phases = np.zeros((BLOCKS, 2, 120), dtype=np.int64)
    for block in range(BLOCKS):
        noise = BURST_NOISE if burst and burst[0] <= block <= burst[1] else NOISE
        _, index = frame.frame_position(block & 0xFF, FRAME_REF_TAG, FRAME_SYM)
        for pol_index, pol in enumerate(("x", "y")):
            re = rng.choice(levels, 120)
            im = rng.choice(levels, 120)
            mask = known[pol][2][index]
            re = np.where(mask, known[pol][0][index], re)
            im = np.where(mask, known[pol][1][index], im)
            symbols[block, pol_index, 0] = np.clip(re + np.round(rng.normal(0, noise, 120)), -2048, 2047)
            symbols[block, pol_index, 1] = np.clip(im + np.round(rng.normal(0, noise, 120)), -2048, 2047)
            phases[block, pol_index] = (block * 120 + np.arange(120)) * 211 + pol_index * 20000 + \
                rng.integers(-300, 300, 120)
    return lock, symbols, phases & 0xFFFF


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

    # Corrected symbols and phases, one line per block and symbol: x_re x_im y_re y_im phase_x phase_y
    route = ROUTES.get(args.case)
    if route:
        print(f"gen: frame lock in blocks {route[0]} to {route[1]}, frame symbol {FRAME_SYM}, "
              f"reference tag {FRAME_REF_TAG}, noisy blocks {route[2]}")
        lock, symbols, phases = carrier_stream(qam16, route)
        conf = lock.copy()
        conf[:CONFIRM_FIRST.get(args.case, 0)] = 0
        if args.case in CONFIRM_FIRST:
            print(f"gen: frame lock confirmed from block {CONFIRM_FIRST[args.case]}")
    else:
        lock = np.zeros(BLOCKS, dtype=np.int64)
        conf = lock.copy()
        symbols = np.zeros((BLOCKS, 2, 2, 120), dtype=np.int64)
        phases = np.zeros((BLOCKS, 2, 120), dtype=np.int64)
    with open(os.path.join(args.out, "c.hex"), "w") as handle:
        for block in range(BLOCKS):
            for n in range(120):
                packed = (word(symbols[block, 0, 0, n], 12) << 68 | word(symbols[block, 0, 1, n], 12) << 56
                          | word(symbols[block, 1, 0, n], 12) << 44 | word(symbols[block, 1, 1, n], 12) << 32
                          | int(phases[block, 0, n]) << 16 | int(phases[block, 1, n]))
                handle.write(f"{packed:020x}\n")
    with open(os.path.join(args.out, "lock.hex"), "w") as handle:
        for block in range(BLOCKS):
            handle.write(f"{lock[block] | conf[block] << 1:x}\n")

    # Plan for the testbench
    plan = {
        "blocks": BLOCKS,
        "mu_shift": MU_SHIFT,
        "freeze_first": FREEZE_FIRST,
        "freeze_last": FREEZE_LAST,
        "inject_after": BLOCKS if route else INJECT_AFTER,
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
        handle.write(f"{int(bool(route))}\n{FRAME_SYM}\n{FRAME_REF_TAG}\n")
        handle.write(f"{CPR_DELAY_CASES.get(args.case, CPR_DELAY)}\n")
    np.savez(os.path.join(args.out, "vectors.npz"), spec_x=spec_x[:8], spec_y=spec_y[:8],
             trk=trk, mu_shift=MU_SHIFT, qam16=qam16, err_mode=err_mode, route=bool(route))
    if route:
        np.savez(os.path.join(args.out, "route.npz"), spec_x=spec_x, spec_y=spec_y, lock=lock, conf=conf,
                 symbols=symbols,
                 phases=phases, frame_sym=FRAME_SYM, frame_ref_tag=FRAME_REF_TAG, freeze_first=FREEZE_FIRST,
                 freeze_last=FREEZE_LAST)
    print(f"gen: wrote {args.out}/cd.hex and plan.txt")


if __name__ == "__main__":
    main()
