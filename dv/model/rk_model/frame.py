"""Frame training and pilots"""

from functools import lru_cache

import numpy as np

LFSR_WIDTH = 15
SEEDS = {"x": 0x5A3C, "y": 0x2B71}
TRAIN_SYMBOLS = 240
FRAME_BLOCKS = 128
BLOCK_SYMBOLS = 120
FIRST_PILOT_BLOCK = 2
PILOTS = FRAME_BLOCKS - FIRST_PILOT_BLOCK
LEVEL = 572


def lfsr_bits(seed, count):
    """Output bits of the x^15 + x^14 + 1 Fibonacci LFSR from ``seed``.

    The new bit is state bit 14 XOR bit 13. It shifts in at bit 0 and is
    the output bit. Returns an int64 array of ``count`` bits.
    """
    state = seed & ((1 << LFSR_WIDTH) - 1)
    out = np.empty(count, dtype=np.int64)
    for index in range(count):
        bit = ((state >> 14) ^ (state >> 13)) & 1
        state = ((state << 1) | bit) & ((1 << LFSR_WIDTH) - 1)
        out[index] = bit
    return out


@lru_cache(maxsize=None)
def _bits(pol):
    # Keep one read-only copy per polarization, because the model asks for the pilots on every block
    bits = lfsr_bits(SEEDS[pol.lower()], 2 * (TRAIN_SYMBOLS + PILOTS))
    bits.flags.writeable = False
    return bits


def sequence_bits(pol):
    """(I bits, Q bits) of the training followed by the pilots, 366 each."""
    bits = _bits(pol)
    return bits[0::2], bits[1::2]


def _levels(bits, level):
    # A 0 bit is the positive level
    return np.where(bits == 0, level, -level).astype(np.int64)


def training(pol, level=LEVEL):
    """Training of polarization ``pol`` ('x' or 'y') as (re, im), 240 int64 each."""
    i_bits, q_bits = sequence_bits(pol)
    return _levels(i_bits[:TRAIN_SYMBOLS], level), _levels(q_bits[:TRAIN_SYMBOLS], level)


def pilots(pol, level=LEVEL):
    """Pilots of frame blocks 2 to 127 as (re, im), 126 int64 each, index j - 2."""
    i_bits, q_bits = sequence_bits(pol)
    return _levels(i_bits[TRAIN_SYMBOLS:], level), _levels(q_bits[TRAIN_SYMBOLS:], level)


def pilot(pol, frame_block, level=LEVEL):
    """Pilot symbol (re, im) of frame block 2 to 127."""
    if not FIRST_PILOT_BLOCK <= frame_block < FRAME_BLOCKS:
        raise ValueError("frame blocks 2 to 127 carry a pilot")
    re, im = pilots(pol, level)
    return int(re[frame_block - 2]), int(im[frame_block - 2])


def table_words(pol):
    """Packed (training, pilot) integers as in rtl/rk_frame_tab.vh.

    Symbol n holds its I bit at bit 2n and its Q bit at bit 2n + 1.
    """
    bits = _bits(pol)
    train = 0
    for index, bit in enumerate(bits[:2 * TRAIN_SYMBOLS]):
        train |= int(bit) << index
    pilot_word = 0
    for index, bit in enumerate(bits[2 * TRAIN_SYMBOLS:]):
        pilot_word |= int(bit) << index
    return train, pilot_word


def frame_symbols(pol, level=LEVEL):
    """Known symbols of one frame at frame offset 0.

    Returns (re, im, known) arrays of 128*120 entries, where ``known`` marks
    training and pilot positions and the payload positions hold 0.
    """
    count = FRAME_BLOCKS * BLOCK_SYMBOLS
    re = np.zeros(count, dtype=np.int64)
    im = np.zeros(count, dtype=np.int64)
    known = np.zeros(count, dtype=bool)
    train_re, train_im = training(pol, level)
    re[:TRAIN_SYMBOLS] = train_re
    im[:TRAIN_SYMBOLS] = train_im
    known[:TRAIN_SYMBOLS] = True
    pilot_re, pilot_im = pilots(pol, level)
    positions = np.arange(FIRST_PILOT_BLOCK, FRAME_BLOCKS) * BLOCK_SYMBOLS
    re[positions] = pilot_re
    im[positions] = pilot_im
    known[positions] = True
    return re, im, known


def frame_position(tag, frame_ref_tag, frame_sym):
    """Frame block of the block with ``tag`` and the frame symbol of its symbols.

    Follows doc/units.rst: the frame block is (tag - frame_ref_tag) mod 128 and
    the frame starts at symbol ``frame_sym`` of frame block 0. Returns
    (frame_block, index) where ``index`` holds, for each of the 120 symbols,
    its symbol index within the frame (0 to 15359).
    """
    frame_block = (int(tag) - int(frame_ref_tag)) % FRAME_BLOCKS
    start = frame_block * BLOCK_SYMBOLS - int(frame_sym)
    index = (start + np.arange(BLOCK_SYMBOLS)) % (FRAME_BLOCKS * BLOCK_SYMBOLS)
    return frame_block, index
