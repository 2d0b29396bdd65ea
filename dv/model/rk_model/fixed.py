"""Fixed-point arithmetic"""

import numpy as np


def as_int(value):
    """Return ``value`` as an int64 array (scalars become 0-d arrays)."""
    if type(value) is np.ndarray and value.dtype == np.int64:
        return value
    return np.asarray(value, dtype=np.int64)


def limits(width):
    """Return (min, max) of a signed word of ``width`` bits."""
    return -(1 << (width - 1)), (1 << (width - 1)) - 1


def sat(value, width):
    """Saturate to a signed word of ``width`` bits."""
    low, high = limits(width)
    return np.minimum(np.maximum(as_int(value), low), high)


def sat_flag(value, width):
    """Saturate to ``width`` bits and return (result, overflow) as arrays."""
    value = as_int(value)
    low, high = limits(width)
    return np.minimum(np.maximum(value, low), high), (value < low) | (value > high)


def usat(value, width):
    """Saturate to an unsigned word of ``width`` bits."""
    return np.clip(as_int(value), 0, (1 << width) - 1)


def wrap(value, width):
    """Keep the low ``width`` bits as a signed two's complement word."""
    value = as_int(value)
    half = 1 << (width - 1)
    return ((value + half) & ((1 << width) - 1)) - half


def uwrap(value, width):
    """Keep the low ``width`` bits as an unsigned word."""
    return as_int(value) & ((1 << width) - 1)


def rnd(value, shift):
    """Round half up by ``shift`` bits without saturation.

    Half an LSB is added and the sum is shifted arithmetically, so -0.5
    rounds to 0 and +0.5 rounds to +1.
    """
    value = as_int(value)
    if shift <= 0:
        return value << -shift
    return (value + (1 << (shift - 1))) >> shift


def rsat(value, shift, width):
    """Round half up by ``shift`` bits and saturate to ``width`` bits (rk_rsat)."""
    return sat(rnd(value, shift), width)


def rsat_flag(value, shift, width):
    """As :func:`rsat`, returning (result, overflow)."""
    return sat_flag(rnd(value, shift), width)


def trunc(value, shift):
    """Arithmetic right shift (floor)."""
    return as_int(value) >> shift


def mul(a, b, shift, width):
    """Real product rounded by ``shift`` and saturated to ``width`` (rk_mul and rk_rsat)."""
    return rsat(as_int(a) * as_int(b), shift, width)


def cmul(a_re, a_im, b_re, b_im, shift=12, width=14):
    """Complex product as rk_cmul forms it.

    The full products are combined first (rr - ii, ri + ir) and each sum is
    rounded half up by ``shift`` bits and saturated to ``width`` bits.
    Returns (re, im).
    """
    a_re, a_im, b_re, b_im = (as_int(v) for v in (a_re, a_im, b_re, b_im))
    re = a_re * b_re - a_im * b_im
    im = a_re * b_im + a_im * b_re
    return rsat(re, shift, width), rsat(im, shift, width)


def cmul_conj(a_re, a_im, b_re, b_im, shift=12, width=14):
    """Product of ``a`` and the conjugate of ``b``, rounded as :func:`cmul`."""
    return cmul(a_re, a_im, b_re, -as_int(b_im), shift, width)


def check_range(value, width, name="value"):
    """Raise ValueError when ``value`` does not fit a signed ``width``-bit word."""
    value = as_int(value)
    low, high = limits(width)
    if value.size and (value.min() < low or value.max() > high):
        raise ValueError(f"{name} does not fit {width} signed bits")
    return value


def pack(values, width):
    """Pack a 1-d array into a bus integer, element i in bits [i*width +: width]."""
    mask = (1 << width) - 1
    bus = 0
    for index, value in enumerate(np.asarray(values, dtype=np.int64).ravel()):
        bus |= (int(value) & mask) << (index * width)
    return bus


def unpack(bus, count, width, signed=True):
    """Split a bus integer into ``count`` elements of ``width`` bits."""
    mask = (1 << width) - 1
    out = np.empty(count, dtype=np.int64)
    for index in range(count):
        field = (int(bus) >> (index * width)) & mask
        if signed and field >> (width - 1):
            field -= 1 << width
        out[index] = field
    return out


def to_hex(values, width):
    """Format signed words as fixed-width hex strings, one per element."""
    digits = (width + 3) // 4
    mask = (1 << width) - 1
    return [f"{int(v) & mask:0{digits}x}" for v in np.asarray(values, dtype=np.int64).ravel()]


def from_hex(words, width):
    """Parse hex strings as signed ``width``-bit words."""
    out = np.array([int(w, 16) for w in words], dtype=np.int64)
    return wrap(out, width)


def leading_one(value):
    """Bit position of the leading one of non-negative values (-1 for zero)."""
    value = as_int(value)
    out = np.full(value.shape, -1, dtype=np.int64)
    work = value.copy()
    for bit in range(62, -1, -1):
        hit = (out < 0) & ((work >> bit) & 1).astype(bool)
        out[hit] = bit
    return out


def time_beats(block, beats):
    """Split a time-order block (last axis N) into ``beats`` beats, beat b = indices b*N/B onward.

    Returns an array of shape (..., beats, N/beats).
    """
    block = as_int(block)
    return block.reshape(block.shape[:-1] + (beats, block.shape[-1] // beats))


def time_block(beat_data):
    """Join time-order beats of shape (..., B, N/B) back into a block."""
    beat_data = as_int(beat_data)
    return beat_data.reshape(beat_data.shape[:-2] + (-1,))


def bin_beats(block, beats):
    """Split a natural-order spectrum (last axis N) into beats, element i of beat b = bin i*B + b.

    Returns an array of shape (..., beats, N/beats).
    """
    block = as_int(block)
    size = block.shape[-1]
    grid = block.reshape(block.shape[:-1] + (size // beats, beats))
    return np.swapaxes(grid, -1, -2)


def bin_block(beat_data):
    """Join spectrum beats of shape (..., B, N/B) back into natural bin order."""
    beat_data = as_int(beat_data)
    grid = np.swapaxes(beat_data, -1, -2)
    return grid.reshape(grid.shape[:-2] + (-1,))


class TagQueue:
    """Requests waiting for the block with their tag (commits and swaps).

    Several requests can wait at once as long as their tags differ. All
    requests with the tag of a block are taken by that block, and the value
    of the last one given wins.
    """

    def __init__(self):
        self.entries = []

    def add(self, tag, value=True):
        self.entries.append((int(tag) & 0xFF, value))

    def take(self, tag):
        """Remove and return the value for ``tag``, or None."""
        tag = int(tag) & 0xFF
        found = [value for entry_tag, value in self.entries if entry_tag == tag]
        self.entries = [entry for entry in self.entries if entry[0] != tag]
        return found[-1] if found else None

    def pending(self):
        return bool(self.entries)

    def clear(self):
        self.entries = []
