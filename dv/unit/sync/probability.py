#!/usr/bin/env python3
"""Detection probabilities of the frame search at the reset threshold"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from rk_model import frame, sync  # noqa: E402

TERMS = 239
THRESH = 0x300
METRIC = THRESH // 4
POSITIONS = 128 * 120
SEED = 3
REFERENCE = (("DP-QPSK", 7.33), ("DP-16QAM", 13.90))


def summed_training():
    # S = D_X + D_Y for n = 1..239, each part -2 to 2
    return (sync.DIFF["x"][0][1:] + sync.DIFF["y"][0][1:], sync.DIFF["x"][1][1:] + sync.DIFF["y"][1][1:])


def false_detection():
    # Exact joint distribution of both parts of C for independent random signs
    s_re, s_im = summed_training()
    span = 2 * TERMS
    size = 2 * span + 1
    pmf = np.zeros((size, size))
    pmf[span, span] = 1.0
    for n in range(TERMS):
        step = np.zeros_like(pmf)
        for q_re in (1, -1):
            for q_im in (1, -1):
                d_re = int(q_re * s_re[n] + q_im * s_im[n])
                d_im = int(q_im * s_re[n] - q_re * s_im[n])
                step += 0.25 * np.roll(np.roll(pmf, d_re, axis=0), d_im, axis=1)
        pmf = step
    values = np.abs(np.arange(size) - span)
    size_of = np.maximum(values[:, None], values[None, :])
    return float(pmf[size_of >= METRIC].sum()), float(np.sqrt(np.sum(s_re ** 2 + s_im ** 2)))


def trial(rng, esn0_db, offset, theta, phi):
    # Summed metric of the model on one training with mixed outputs
    t = {pol: (lambda part: part[0] + 1j * part[1])(frame.training(pol)) for pol in ("x", "y")}
    turn = np.exp(2j * np.pi * (offset / 64e9 * np.arange(240) + rng.uniform()))
    mix = np.array([[np.cos(theta), -np.sin(theta) * np.exp(-1j * phi)],
                    [np.sin(theta) * np.exp(1j * phi), np.cos(theta)]])
    sigma = np.sqrt(frame.LEVEL ** 2 / 10 ** (esn0_db / 10))
    out = mix @ (np.vstack([t["x"], t["y"]]) * turn)
    out += sigma * (rng.normal(size=out.shape) + 1j * rng.normal(size=out.shape))
    total_re = total_im = 0
    for row in out:
        re = np.clip(np.floor(row.real + 0.5), -2048, 2047)
        im = np.clip(np.floor(row.imag + 0.5), -2048, 2047)
        p_re, p_im = sync.products(*sync.quantize_symbols(re, im))
        total_re, total_im = total_re + p_re, total_im + p_im
    neg_re, neg_im = sync.negative(total_re, total_im)
    return int(sync.metric(*sync.correlate_sum(neg_re[1:], neg_im[1:]))[0])


def detection(rng, esn0_db, theta, trials):
    values = np.array([trial(rng, esn0_db, rng.uniform(-4e9, 4e9), theta, rng.uniform(0, 2 * np.pi))
                       for _ in range(trials)])
    z = (values.mean() - METRIC) / values.std()
    return values, z


def main():
    rng = np.random.default_rng(SEED)
    print(f"probability: threshold 0x{THRESH:x}, metric {METRIC} of {2 * TERMS}")
    position, deviation = false_detection()
    print(f"probability: data deviation per part {deviation:.1f}, false detection per position {position:.2e}, "
          f"per frame at most {POSITIONS * position:.2e}")
    for mode, esn0_db in REFERENCE:
        for name, theta in (("unmixed", 0.0), ("45 degrees", np.pi / 4), ("random", None)):
            angle = rng.uniform(0, np.pi / 2) if theta is None else theta
            values, z = detection(rng, esn0_db, angle, 500)
            missed = int(np.sum(values < METRIC))
            print(f"probability: {mode} at {esn0_db} dB, {name}: mean {values.mean():.1f}, "
                  f"1st percentile {np.percentile(values, 1):.0f}, lowest {values.min()}, "
                  f"missed {missed} of {values.size}, threshold {z:.1f} deviations below the mean")
    return 0


if __name__ == "__main__":
    sys.exit(main())
