"""Symbol-rate stimulus for the carrier recovery tests"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from rk_model import frame  # noqa: E402

BAUD = 64e9
BLOCK = 120
FRAME_BLOCKS = 128
QPSK_LEVEL = 572
QAM_STEP = 256


def reference_symbol(pol, frame_block):
    """Known symbol at the reference position of a frame block, as +-1 per dimension."""
    re, im = frame.training(pol, 1)
    if frame_block == 0:
        return complex(re[0], im[0])
    if frame_block == 1:
        return complex(re[120], im[120])
    return complex(*frame.pilot(pol, frame_block, 1))


def transmit(rng, blocks, qam16, frame_sym, ref_tag, pol, mode_block=None):
    """Transmitted symbols of one polarization and a mask of known positions.

    The modulation is ``qam16`` up to ``mode_block`` and the other one from there.
    """
    count = blocks * BLOCK
    levels = np.array([-3, -1, 1, 3])
    qam = QAM_STEP * (rng.choice(levels, count) + 1j * rng.choice(levels, count))
    qpsk = QPSK_LEVEL * (rng.choice([-1, 1], count) + 1j * rng.choice([-1, 1], count))
    mode = np.full(count, bool(qam16))
    if mode_block is not None:
        mode[BLOCK * mode_block:] = not qam16
    data = np.where(mode, qam, qpsk)
    known = np.zeros(count, dtype=bool)
    train_re, train_im = frame.training(pol, 1)
    start = BLOCK * ref_tag + frame_sym
    first = -((start + FRAME_BLOCKS * BLOCK) // (FRAME_BLOCKS * BLOCK)) - 1
    frame_index = first
    while start + frame_index * FRAME_BLOCKS * BLOCK < count:
        origin = start + frame_index * FRAME_BLOCKS * BLOCK
        for n in range(240):
            pos = origin + n
            if 0 <= pos < count:
                data[pos] = QPSK_LEVEL * complex(train_re[n], train_im[n])
                known[pos] = True
        for j in range(2, FRAME_BLOCKS):
            pos = origin + BLOCK * j
            if 0 <= pos < count:
                data[pos] = QPSK_LEVEL * reference_symbol(pol, j)
                known[pos] = True
        frame_index += 1
    return data, known


def channel(rng, data, esn0_db, linewidth, freq_offset, steps=()):
    """Phase noise, frequency offset, phase steps and AWGN; returns (rx, phase in cycles).

    ``steps`` lists (symbol, cycles). Without ``esn0_db`` no noise is added.
    """
    count = len(data)
    sigma2 = 2 * np.pi * linewidth / BAUD
    walk = np.cumsum(rng.normal(0.0, np.sqrt(sigma2), count)) / (2 * np.pi)
    phase = walk + freq_offset / BAUD * np.arange(count) + rng.uniform(0, 1)
    for position, cycles in steps:
        phase[position:] += cycles
    es = 2 * QPSK_LEVEL ** 2
    sigma = 0.0 if esn0_db is None else np.sqrt(es / (2 * 10 ** (esn0_db / 10)))
    noise = rng.normal(0, sigma, count) + 1j * rng.normal(0, sigma, count)
    rx = data * np.exp(2j * np.pi * phase) + noise
    return rx, phase


def quantize(values):
    re = np.clip(np.floor(values.real + 0.5), -2048, 2047).astype(np.int64)
    im = np.clip(np.floor(values.imag + 0.5), -2048, 2047).astype(np.int64)
    return re, im
