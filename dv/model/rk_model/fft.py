"""Transform model (rk_fft)"""

import numpy as np

from . import fixed

WORD = 14
FRAC = 12
C3 = 3547
FWD_POINTS = 256
INV_POINTS = 192
DEFAULT_SCALE = 0x55
LATENCY = {("fwd", 1): 18, ("fwd", 4): 22, ("inv", 1): 19, ("inv", 4): 23}


def _table(points, sign):
    angle = sign * 2.0 * np.pi * np.arange(points) / points
    re = np.floor(4096.0 * np.cos(angle) + 0.5).astype(np.int64)
    im = np.floor(4096.0 * np.sin(angle) + 0.5).astype(np.int64)
    return re, im


T256_RE, T256_IM = _table(FWD_POINTS, -1)
T192I_RE, T192I_IM = _table(INV_POINTS, +1)


def _stage_twiddles(table_re, table_im, steps):
    return [(table_re[step * np.arange(rows)[:, None] * np.arange(columns)[None, :]],
             table_im[step * np.arange(rows)[:, None] * np.arange(columns)[None, :]])
            for step, rows, columns in steps]


# Twiddles of each stage, indexed (output index of the stage, remaining input index)
TW256 = _stage_twiddles(T256_RE, T256_IM, ((1, 4, 64), (4, 4, 16), (16, 4, 4)))
TW192I = _stage_twiddles(T192I_RE, T192I_IM, ((4, 3, 16), (12, 4, 4), (1, 4, 48)))


def stage_shifts(scale):
    """Four stage shifts from an 8-bit scale word (stage 0 in bits 1:0)."""
    scale = np.asarray(scale, dtype=np.int64)
    return [(scale >> (2 * stage)) & 3 for stage in range(4)]


class _Flags:
    def __init__(self, shape):
        self.ovf = np.zeros(shape, dtype=bool)

    def mark(self, flag):
        # Collapse every axis past the block axes
        extra = tuple(range(self.ovf.ndim, flag.ndim))
        self.ovf |= flag.any(axis=extra) if extra else flag


def _shift_for(shift, ndim):
    shift = np.asarray(shift, dtype=np.int64)
    return shift.reshape(shift.shape + (1,) * (ndim - shift.ndim))


LIMITS = {width: fixed.limits(width) for width in range(2, 33)}


def _round(value, shift, width, flags):
    if np.ndim(shift) == 0:
        shift = int(shift)
        if shift > 0:
            value = (value + (1 << (shift - 1))) >> shift
    else:
        shift = _shift_for(shift, value.ndim)
        half = np.where(shift > 0, np.left_shift(1, np.maximum(shift - 1, 0)), 0)
        value = (value + half) >> shift
    low, high = LIMITS[width]

    # Saturate a single block only when it overflows, which is rare
    if flags.ovf.ndim == 0:
        if value.min() >= low and value.max() <= high:
            return value
        flags.ovf |= True
        return np.minimum(np.maximum(value, low), high)
    out = np.minimum(np.maximum(value, low), high)
    flags.mark(out != value)
    return out


def _radix4(re, im, axis, inverse):
    """Exact radix-4 sums over ``axis`` (size 4); output index replaces the input index."""
    head = (slice(None),) * axis
    x_re = [re[head + (n,)] for n in range(4)]
    x_im = [im[head + (n,)] for n in range(4)]

    # Even and odd pairs, then the odd difference times u = -j forward and +j inverse
    a_re, a_im = x_re[0] + x_re[2], x_im[0] + x_im[2]
    b_re, b_im = x_re[0] - x_re[2], x_im[0] - x_im[2]
    c_re, c_im = x_re[1] + x_re[3], x_im[1] + x_im[3]
    d_re, d_im = x_re[1] - x_re[3], x_im[1] - x_im[3]
    if inverse:
        u_re, u_im = -d_im, d_re
    else:
        u_re, u_im = d_im, -d_re

    out_re = [a_re + c_re, b_re + u_re, a_re - c_re, b_re - u_re]
    out_im = [a_im + c_im, b_im + u_im, a_im - c_im, b_im - u_im]
    return np.stack(out_re, axis=axis), np.stack(out_im, axis=axis)


def _stage4(re, im, axis, inverse, shift, width, flags):
    sum_re, sum_im = _radix4(re, im, axis, inverse)
    return _round(sum_re, shift, width, flags), _round(sum_im, shift, width, flags)


def _stage3(re, im, axis, shift, flags):
    head = (slice(None),) * axis
    x_re = [re[head + (n,)] for n in range(3)]
    x_im = [im[head + (n,)] for n in range(3)]
    p_re, p_im = x_re[1] + x_re[2], x_im[1] + x_im[2]
    d_re, d_im = x_re[1] - x_re[2], x_im[1] - x_im[2]

    y0_re = _round(x_re[0] + p_re, shift, WORD, flags)
    y0_im = _round(x_im[0] + p_im, shift, WORD, flags)
    base_re = 4096 * x_re[0] - 2048 * p_re
    base_im = 4096 * x_im[0] - 2048 * p_im
    shift12 = np.asarray(shift, dtype=np.int64) + FRAC
    y1_re = _round(base_re - C3 * d_im, shift12, WORD, flags)
    y1_im = _round(base_im + C3 * d_re, shift12, WORD, flags)
    y2_re = _round(base_re + C3 * d_im, shift12, WORD, flags)
    y2_im = _round(base_im - C3 * d_re, shift12, WORD, flags)
    return (np.stack([y0_re, y1_re, y2_re], axis=axis),
            np.stack([y0_im, y1_im, y2_im], axis=axis))


def _twiddle(re, im, w_re, w_im, flags):
    prod_re = re * w_re - im * w_im
    prod_im = re * w_im + im * w_re
    return _round(prod_re, FRAC, WORD, flags), _round(prod_im, FRAC, WORD, flags)


def _prepare(re, im, scale):
    re = fixed.as_int(re)
    im = fixed.as_int(im)
    if re.shape != im.shape:
        raise ValueError("re and im differ in shape")
    lead = re.shape[:-1]
    shifts = stage_shifts(scale)
    for shift in shifts:
        if shift.ndim and shift.shape != lead:
            raise ValueError("a per-block scale must have one entry per block")
    return re, im, lead, shifts


def fwd256(re, im, scale=DEFAULT_SCALE, out_w=WORD):
    """Forward 256-point transform as rk_fft computes it (INVERSE = 0).

    ``re`` and ``im``: int64 arrays of shape (..., 256), samples in time
    order, each at most 14 bits signed. ``scale``: the 8-bit stage shift word
    (scalar, or one entry per block). Returns (re, im, ovf): bins in natural
    order k = 0..255 as int64 arrays of shape (..., 256), ``out_w`` bits
    signed, and ``ovf`` a bool array of shape (...) that is True where any
    rounding or twiddle multiply of the block saturated.
    """
    re, im, lead, shifts = _prepare(re, im, scale)
    if re.shape[-1] != FWD_POINTS:
        raise ValueError("fwd256 takes 256 samples per block")
    flags = _Flags(lead)
    nd = len(lead)

    # Run stage 0 over n2, x[n1 + 64*n2]
    re = re.reshape(lead + (4, 64))
    im = im.reshape(lead + (4, 64))
    re, im = _stage4(re, im, nd, False, shifts[0], WORD, flags)
    re, im = _twiddle(re, im, *TW256[0], flags)

    # Run stage 1 over r, n1 = q + 16*r
    re = re.reshape(lead + (4, 4, 16))
    im = im.reshape(lead + (4, 4, 16))
    re, im = _stage4(re, im, nd + 1, False, shifts[1], WORD, flags)
    re, im = _twiddle(re, im, *TW256[1], flags)

    # Run stage 2 over f, q = e + 4*f
    re = re.reshape(lead + (4, 4, 4, 4))
    im = im.reshape(lead + (4, 4, 4, 4))
    re, im = _stage4(re, im, nd + 2, False, shifts[2], WORD, flags)
    re, im = _twiddle(re, im, *TW256[2], flags)

    # Run stage 3 over e, axes now (k2, c, g, h)
    re, im = _stage4(re, im, nd + 3, False, shifts[3], out_w, flags)

    # Reorder to bin k = k2 + 4*c + 16*g + 64*h
    order = tuple(range(nd)) + (nd + 3, nd + 2, nd + 1, nd)
    re = re.transpose(order).reshape(lead + (FWD_POINTS,))
    im = im.transpose(order).reshape(lead + (FWD_POINTS,))
    return re, im, flags.ovf


def inv192(re, im, scale=DEFAULT_SCALE, out_w=WORD):
    """Unnormalized inverse 192-point transform as rk_fft computes it (INVERSE = 1).

    ``re`` and ``im``: int64 arrays of shape (..., 192), bins in natural order
    k = 0..191. Returns (re, im, ovf) with samples in time order, shape
    (..., 192), and the per-block saturation flag. The gain is
    192 * ifft / 2^(sum of the stage shifts).
    """
    re, im, lead, shifts = _prepare(re, im, scale)
    if re.shape[-1] != INV_POINTS:
        raise ValueError("inv192 takes 192 bins per block")
    flags = _Flags(lead)
    nd = len(lead)

    # Gather set k2 of X[k2 + 4*p + 64*q] as (k2, q, p)
    order = tuple(range(nd)) + (nd + 2, nd, nd + 1)
    re = re.reshape(lead + (3, 16, 4)).transpose(order)
    im = im.reshape(lead + (3, 16, 4)).transpose(order)

    # Run stage 0, radix 3 over q
    re, im = _stage3(re, im, nd + 1, shifts[0], flags)
    re, im = _twiddle(re, im, *TW192I[0], flags)

    # Run stage 1 over f, p = e + 4*f
    re = re.reshape(lead + (4, 3, 4, 4))
    im = im.reshape(lead + (4, 3, 4, 4))
    re, im = _stage4(re, im, nd + 2, True, shifts[1], WORD, flags)
    re, im = _twiddle(re, im, *TW192I[1], flags)

    # Run stage 2 over e, axes now (k2, r, g, h)
    re, im = _stage4(re, im, nd + 3, True, shifts[2], WORD, flags)
    order = tuple(range(nd)) + (nd, nd + 3, nd + 2, nd + 1)
    re = re.transpose(order).reshape(lead + (4, 48))
    im = im.transpose(order).reshape(lead + (4, 48))
    re, im = _twiddle(re, im, *TW192I[2], flags)

    # Run stage 3 over k2, output y[n1 + 48*n2]
    re, im = _stage4(re, im, nd, True, shifts[3], out_w, flags)
    re = re.reshape(lead + (INV_POINTS,))
    im = im.reshape(lead + (INV_POINTS,))
    return re, im, flags.ovf


def _negate(value):
    # Negate exactly, so -8192 becomes +8192. rk_upd folds its conjugations into its own formulas instead.
    return -fixed.as_int(value)


def fwd192(re, im, scale=DEFAULT_SCALE, out_w=WORD):
    """Forward 192-point transform by conjugating the input and output of :func:`inv192`.

    Same shapes as :func:`inv192`. The imaginary part is negated exactly on
    both sides, so an input of -8192 becomes +8192 before the transform.
    """
    out_re, out_im, ovf = inv192(re, _negate(im), scale, out_w)
    return out_re, _negate(out_im), ovf


def inv256(re, im, scale=DEFAULT_SCALE, out_w=WORD):
    """Inverse 256-point transform by conjugating the input and output of :func:`fwd256`."""
    out_re, out_im, ovf = fwd256(re, _negate(im), scale, out_w)
    return out_re, _negate(out_im), ovf


def error_bound(kind, scale, peak=11585.0):
    """Output error bound in LSB from the accuracy rule of the transform page.

    ``kind`` is 'fwd' or 'inv', ``peak`` bounds the magnitude at every
    twiddle input.
    """
    shifts = [int(s) for s in stage_shifts(scale)]

    def stage4(error, shift):
        return 4 * error / 2 ** shift + (0.71 if shift > 0 else 0.0)

    def twiddle(error):
        return 1.0002 * error + 1.6e-4 * peak + 0.71

    error = 0.0
    if kind == "fwd":
        for stage in range(3):
            error = twiddle(stage4(error, shifts[stage]))
        return stage4(error, shifts[3])
    error = (3 * error + 5.9e-5 * 23170) / 2 ** shifts[0] + 0.71
    error = twiddle(error)
    error = twiddle(stage4(error, shifts[1]))
    error = twiddle(stage4(error, shifts[2]))
    return stage4(error, shifts[3])


class Fft:
    """Block-level rk_fft: one call per block, whole block at once.

    ``inverse`` selects the 192-point inverse. ``process(re, im, scale)``
    takes one block in natural order (time for the forward input, bins for
    the inverse input) and returns (re, im, ovf) as the stateless functions
    do. The unit keeps no state between blocks.
    """

    def __init__(self, inverse=False, out_w=WORD):
        self.inverse = inverse
        self.out_w = out_w

    def process(self, re, im, scale=DEFAULT_SCALE):
        if self.inverse:
            return inv192(re, im, scale, self.out_w)
        return fwd256(re, im, scale, self.out_w)

    def latency(self, block_beats):
        """Cycles from input beat 0 to output beat 0."""
        return LATENCY[("inv" if self.inverse else "fwd", block_beats)]
