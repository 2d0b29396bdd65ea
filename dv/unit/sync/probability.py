#!/usr/bin/env python3
"""Detection probabilities of the frame search at the reset threshold"""

import sys
from collections import defaultdict
from fractions import Fraction
from math import comb
from pathlib import Path

import numpy as np
from scipy.stats import binom

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from rk_model import fixed, frame, sync  # noqa: E402

TERMS = 239
SUM = 256
SEED = 3


def false_detection():
    # Exact for independent signs: each part of C is 239 - 2N with N binomial
    sizes = defaultdict(int)
    for count in range(TERMS + 1):
        sizes[abs(TERMS - 2 * count)] += comb(TERMS, count)
    below = 0
    metric = {}
    for size in sorted(sizes):
        above = below + sizes[size]
        metric[size] = above ** 2 - below ** 2
        below = above
    tail = sum(pa * pb for a, pa in metric.items() for b, pb in metric.items() if a + b >= SUM)
    return float(Fraction(tail, 2 ** (4 * TERMS)))


def sign_error(esn0_db, turn, rng, count=2_000_000):
    # Dominant sign of one stripped differential product of QPSK with AWGN
    sigma = np.sqrt(1 / (2 * 10 ** (esn0_db / 10)))
    noise = sigma * (rng.normal(size=(2, count)) + 1j * rng.normal(size=(2, count)))
    product = (1 + noise[1] * np.exp(-1j * turn)) * np.conj(1 + noise[0])
    return float(np.mean((product * np.exp(1j * turn)).real < 0))


def level_sweep(rng, trials=40):
    # Matched sum of the model on the training alone at Es/N0 = 9 dB
    low, high = 478, 0
    for level in (0.5, 1.0, 1.5):
        for offset in (0.0, 2e9, 4e9):
            for _ in range(trials):
                total = 0
                for pol in ("x", "y"):
                    t_re, t_im = frame.training(pol, level=1)
                    size = 572 * level
                    sigma = np.sqrt(size ** 2 / 10 ** 0.9)
                    turn = np.exp(2j * np.pi * (offset / 64e9 * np.arange(240) + rng.uniform()))
                    rx = (t_re + 1j * t_im) * size * turn + sigma * (rng.normal(size=240) + 1j * rng.normal(size=240))
                    re = np.clip(np.round(rx.real), -2048, 2047)
                    im = np.clip(np.round(rx.imag), -2048, 2047)
                    neg_re, neg_im = sync.differential(*sync.quantize_symbols(re, im))
                    total += int(sync.metric(*sync.correlate(neg_re[1:], neg_im[1:], pol))[0])
                low, high = min(low, total), max(high, total)
        print(f"probability: level {level} done, matched sum so far {low} to {high}")
    return low, high


def main():
    rng = np.random.default_rng(SEED)
    print(f"probability: false detection per position at a sum of {SUM}: {false_detection():.2e}")
    for esn0_db in (7.33, 6.25):
        for name, turn in (("0", 0.0), ("4 GHz", np.pi / 8)):
            error = sign_error(esn0_db, turn, rng)
            miss = binom.sf((2 * TERMS - SUM) // 2, 2 * TERMS, error)
            print(f"probability: Es/N0 {esn0_db} dB, offset {name}: sign error {error:.4f}, miss {miss:.1e}")
    low, high = level_sweep(rng)
    print(f"probability: levels 0.5 to 1.5, offsets 0 to 4 GHz, matched sum {low} to {high} of 478")
    return 0


if __name__ == "__main__":
    sys.exit(main())
