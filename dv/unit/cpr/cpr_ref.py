"""Floating-point blind phase search used as the independent reference"""

import numpy as np

LEVEL_QPSK = 572.0
QAM_LEVELS = np.array([256.0, 768.0])
HALF = 16


def nearest(values, qam16):
    mag = np.abs(values)
    if qam16:
        level = np.where(mag < 512, QAM_LEVELS[0], QAM_LEVELS[1])
    else:
        level = LEVEL_QPSK
    return np.sign(values) * level


def distance(symbols, qam16):
    err = symbols - (nearest(symbols.real, qam16) + 1j * nearest(symbols.imag, qam16))
    return np.abs(err) ** 2


def window(values):
    return np.convolve(values, np.ones(2 * HALF + 1), mode="same")


def bps(symbols, qam16):
    """Two-stage search on derotated symbols; returns the phase per symbol in cycles (-1/8..1/8)."""
    coarse = (np.arange(16) - 8) / 64
    sums = np.array([window(distance(symbols * np.exp(-2j * np.pi * p), qam16)) for p in coarse])
    best = coarse[np.argmin(sums, axis=0)]
    fine = (np.arange(8) - 4) / 512
    base = symbols * np.exp(-2j * np.pi * best)
    sums = np.array([window(distance(base * np.exp(-2j * np.pi * p), qam16)) for p in fine])
    return best + fine[np.argmin(sums, axis=0)]


def unwrap(phase):
    step = np.diff(phase, prepend=0.0)
    jump = np.where(step < -0.125, 1, np.where(step > 0.125, -1, 0))
    return phase + np.cumsum(jump) / 4
