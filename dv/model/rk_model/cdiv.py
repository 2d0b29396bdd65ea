"""Matrix inversion model (rk_cdiv, rk_recip)"""

import numpy as np

from . import fixed

LATENCY = 24
RECIP_LATENCY = 7
SEED_BITS = 3
SINGULAR_BIT = 18
SINGULAR_WORD = 8191
SEED_TABLE = np.floor(2.0 ** 14 / (1 + (np.arange(8) + 0.5) / 8) ** 2 + 0.5).astype(np.int64)


def _round(value, shift):
    return fixed.rnd(value, shift)


def _round_var(value, shift):
    shift = fixed.as_int(shift)
    half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
    return (fixed.as_int(value) + half) >> shift


def recip(x):
    """rk_recip: ``y`` close to 2^27 / x for 14-bit ``x`` with bit 13 set.

    ``x``: int64 array of normalized operands (8192 to 16383). Returns the
    14-bit unsigned ``y`` (1/X with 14 fraction bits for X = x / 2^13).
    """
    x = fixed.as_int(x)
    if np.any((x < 8192) | (x > 16383)):
        raise ValueError("recip takes operands 8192 to 16383")

    # Look up the seed and scale it by the operand
    table = SEED_TABLE[(x >> 10) & 7]
    operand = (x & ~0x3FF) | (~x & 0x3FF)
    y0 = np.minimum((table * operand + (1 << 12)) >> 13, 16383)

    # Refine with one Newton-Raphson step
    residual = fixed.sat(_round((1 << 27) - x * y0, 6), 14)
    return np.clip(y0 + _round(y0 * residual, 21), 0, 16383)


def seed(x):
    """Seed ``y0`` of rk_recip before the iteration (for error checks)."""
    x = fixed.as_int(x)
    table = SEED_TABLE[(x >> 10) & 7]
    operand = (x & ~0x3FF) | (~x & 0x3FF)
    return np.minimum((table * operand + (1 << 12)) >> 13, 16383)


def top_bit(value):
    """t(v): highest bit i (0 to 28) where bit i differs from bit i+1, or -1."""
    value = fixed.as_int(value)
    magnitude = np.where(value < 0, ~value, value)
    return fixed.leading_one(magnitude)


def invert(h_re, h_im):
    """Inverse of 2x2 complex matrices as one rk_cdiv engine computes it.

    ``h_re``/``h_im``: int64 arrays (..., 4) holding a b c d of H = [a b; c d],
    14-bit signed with 12 fraction bits. Returns (w_re, w_im, singular):
    W = H^-1 as (..., 4) in the same order and format, and a bool array (...)
    that is True for a singular det (all words 8191) or a saturated output.
    """
    h_re = fixed.as_int(h_re)
    h_im = fixed.as_int(h_im)
    a_re, b_re, c_re, d_re = (h_re[..., i] for i in range(4))
    a_im, b_im, c_im, d_im = (h_im[..., i] for i in range(4))

    # Form the determinant, 24 fraction bits
    det_re = (a_re * d_re - a_im * d_im) - (b_re * c_re - b_im * c_im)
    det_im = (a_re * d_im + a_im * d_re) - (b_re * c_im + b_im * c_re)

    # Prescale by the leading one
    high = np.maximum(top_bit(det_re), top_bit(det_im))
    singular = high < SINGULAR_BIT
    shift = np.where(singular, 0, 28 - high)
    m_re = fixed.sat(_round(det_re << shift, 16), 14)
    m_im = fixed.sat(_round(det_im << shift, 16), 14)

    # Normalize the modulus
    modulus = m_re * m_re + m_im * m_im
    k = np.where(singular, 0, fixed.leading_one(modulus) - 24)
    x = np.where(singular, 8192, modulus >> np.maximum(11 + k, 0))
    y = recip(x)

    # Form 1/det
    j = k // 2
    z_re = fixed.sat(_round_var(m_re * y, 14 + j), 14)
    z_im = fixed.sat(_round_var(-m_im * y, 14 + j), 14)

    # Multiply the adjugate by 1/det
    def product(p_re, p_im, sign):
        return sign * (p_re * z_re - p_im * z_im), sign * (p_re * z_im + p_im * z_re)

    entries = [product(d_re, d_im, 1), product(b_re, b_im, -1),
               product(c_re, c_im, -1), product(a_re, a_im, 1)]

    # Post-scale and round
    post = 16 + k - j - shift
    w_re = np.empty(h_re.shape, dtype=np.int64)
    w_im = np.empty(h_im.shape, dtype=np.int64)
    saturated = np.zeros(singular.shape, dtype=bool)
    for index, (p_re, p_im) in enumerate(entries):
        w_re[..., index], flag_re = fixed.sat_flag(_round_var(p_re, post), 14)
        w_im[..., index], flag_im = fixed.sat_flag(_round_var(p_im, post), 14)
        saturated |= flag_re | flag_im

    w_re[singular] = SINGULAR_WORD
    w_im[singular] = SINGULAR_WORD
    return w_re, w_im, singular | saturated


class Cdiv:
    """rk_cdiv with its two engines.

    :meth:`process` takes the matrices of both engines, (2, 4) each, with
    their identifiers and valid flags, and returns a dict with ``valid``,
    ``id``, ``re``, ``im`` and ``singular`` as they leave 24 cycles later.
    """

    latency = LATENCY

    def process(self, h_re, h_im, ids=(0, 0), valid=(True, True)):
        w_re, w_im, singular = invert(h_re, h_im)
        return {"valid": tuple(bool(v) for v in valid), "id": tuple(int(i) for i in ids),
                "re": w_re, "im": w_im, "singular": singular}
