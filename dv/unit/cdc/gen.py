#!/usr/bin/env python3
"""Write the CD filter vectors and the model's expected spectra."""
import argparse
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))
from rk_model import cdc  # noqa: E402

SEED = 4711
BLOCKS = 24
DROPPED = 2
AFTER_RESET = 6
INT_MAX = 2047
COEF_ONE = 4096


def random_bank(rng):
    # Unit-magnitude phases with a gain ripple, as a dispersion table would look
    phase = rng.uniform(-np.pi, np.pi, 256)
    gain = rng.uniform(0.5, 1.0, 256)
    h = COEF_ONE * gain * np.exp(1j * phase)
    return np.round(h.real).astype(int), np.round(h.imag).astype(int)


def interpolants(rng):
    z = 572 * (rng.normal(size=160) + 1j * rng.normal(size=160))
    return (np.clip(np.round(z.real), -INT_MAX - 1, INT_MAX).astype(int),
            np.clip(np.round(z.imag), -INT_MAX - 1, INT_MAX).astype(int))


def schedule():
    """Per block: phase, tag, swap tag to request (or -1), commit tag (or -1), commit scale.

    Phase 2 blocks are sent just before a datapath reset and never come out.
    Phase 3 restarts the tags from 0 after the reset.
    """
    rows = []
    for tag in range(BLOCKS):
        phase = 0 if tag < 12 else 1
        swap = {2: 7, 13: 17}.get(tag, -1)
        commit, scale = (5, 0x56) if tag == 3 else (-1, 0)
        rows.append((phase, tag, swap, commit, scale))
    rows += [(2, BLOCKS + index, -1, -1, 0) for index in range(DROPPED)]
    rows += [(3, tag, -1, -1, 0) for tag in range(AFTER_RESET)]
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(SEED)

    # Phase 0 has random tables, phase 1 has ones in bank 0 and j in bank 1
    zeros = np.zeros(256, dtype=int)
    ones = np.full(256, COEF_ONE)
    banks = [[random_bank(rng), random_bank(rng)], [(ones, zeros), (zeros, ones)]]
    with open(out / "banks.txt", "w") as f:
        for phase, pair in enumerate(banks):
            for bank, (re, im) in enumerate(pair):
                f.write(" ".join(str(v) for v in [phase, bank, *re, *im]) + "\n")

    model = cdc.Cdc(scale=0x55, bank_sel=0)
    rows = schedule()
    current_phase = -1
    with open(out / "blocks.txt", "w") as blocks, open(out / "expected.txt", "w") as expected:
        for phase, tag, swap, commit, scale in rows:
            if phase != current_phase and phase < len(banks):
                for bank, (re, im) in enumerate(banks[phase]):
                    model.load_bank(bank, re, im)
            if phase == 3 and current_phase == 2:
                # The applied scale reloads from the active value, which the commit left at 0x56
                model.reset(scale=0x56)
            current_phase = phase
            if swap >= 0:
                model.swap(swap)
            if commit >= 0:
                model.commit(commit, scale)
            x_re, x_im = interpolants(rng)
            y_re, y_im = interpolants(rng)
            blocks.write(" ".join(str(v) for v in [phase, tag, swap, commit, scale, *x_re, *x_im, *y_re, *y_im])
                         + "\n")
            if phase == 2:
                continue
            result = model.process(tag, x_re, x_im, y_re, y_im)
            expected.write(" ".join(str(int(v)) for v in [tag, result["bank"], int(result["swap_done"]),
                                                         result["scale"], *result["x_re"], *result["x_im"],
                                                         *result["y_re"], *result["y_im"]]) + "\n")
    print(f"wrote {len(rows)} blocks with the model's spectra to {out}")


if __name__ == "__main__":
    main()
