"""CD filter model (rk_cdc)"""

import numpy as np

from . import fft, fixed

BLOCK = 160
OLD = 96
POINTS = 256
LATENCY = {1: 22, 4: 27}


def window(previous, current, first=False):
    """Overlap-save window of one polarization.

    ``previous`` and ``current``: int64 arrays (..., 160) of interpolants.
    Returns (..., 256) with w[n] = previous[64 + n] for n < 96 and
    current[n - 96] otherwise. ``first`` puts zeros in the old part, as after
    the datapath reset.
    """
    current = fixed.as_int(current)
    if first or previous is None:
        old = np.zeros(current.shape[:-1] + (OLD,), dtype=np.int64)
    else:
        old = fixed.as_int(previous)[..., BLOCK - OLD:]
    return np.concatenate([old, current], axis=-1)


def windows(stream):
    """Windows of consecutive blocks of one polarization from the datapath reset.

    ``stream``: (blocks, 160). Returns (blocks, 256). The first window has a
    zero old part.
    """
    stream = fixed.as_int(stream)
    previous = np.concatenate([np.zeros((1, BLOCK), dtype=np.int64), stream[:-1]], axis=0)
    return window(previous, stream)


def filter_spectrum(re, im, coef_re, coef_im, scale=fft.DEFAULT_SCALE):
    """Transform windows and multiply by CD coefficients.

    ``re``/``im``: windows (..., 256) of 12-bit interpolants. ``coef_re``/
    ``coef_im``: 256 coefficients in natural bin order, 14-bit with 12
    fraction bits (or one row per block, (..., 256)). ``scale``: forward
    stage shifts. Returns (re, im) of the CD spectrum, (..., 256) in natural
    bin order, 14-bit. Transform and multiply saturation are not reported.
    """
    spec_re, spec_im, _ = fft.fwd256(re, im, scale)
    return fixed.cmul(spec_re, spec_im, coef_re, coef_im, 12, 14)


class Cdc:
    """Block-level rk_cdc.

    Give the coefficient banks with :meth:`load_bank`, the pending swap with
    :meth:`swap` and a pending commit of ``cfg_fft_scale`` with
    :meth:`commit`. :meth:`process` takes one block of interpolants per
    polarization (160 each, time order) with its tag and returns a dict with
    the CD spectrum ``x_re x_im y_re y_im`` (256 bins each, natural order),
    ``swap_done`` (the block took the other bank) and ``bank`` (bank used).
    """

    def __init__(self, scale=fft.DEFAULT_SCALE, bank_sel=0):
        self.coef = [(np.zeros(POINTS, dtype=np.int64), np.zeros(POINTS, dtype=np.int64))
                     for _ in range(2)]
        self.bank = bank_sel
        self.reset(scale)

    def reset(self, scale=fft.DEFAULT_SCALE):
        """Datapath reset: zero old window, reload the applied scale, drop pending requests."""
        self.previous = None
        self.scale = scale
        self.swaps = fixed.TagQueue()
        self.commits = fixed.TagQueue()

    def load_bank(self, bank, coef_re, coef_im):
        self.coef[bank] = (fixed.as_int(coef_re).copy(), fixed.as_int(coef_im).copy())

    def swap(self, tag):
        """Pending CD swap at the block with ``tag`` (cd_swap_pend and cd_swap_tag)."""
        self.swaps.add(tag)

    def commit(self, tag, scale):
        """Pending commit: the block with ``tag`` and later use ``scale``."""
        self.commits.add(tag, scale)

    def process(self, tag, x_re, x_im, y_re, y_im):
        tag = int(tag) & 0xFF

        # Apply commit at the block with the commit tag
        scale = self.commits.take(tag)
        if scale is not None:
            self.scale = scale

        # Decide the bank once per block
        swap_done = self.swaps.take(tag) is not None
        if swap_done:
            self.bank ^= 1
        coef_re, coef_im = self.coef[self.bank]

        out = {"tag": tag, "swap_done": swap_done, "bank": self.bank, "scale": self.scale}
        current = {"x": (x_re, x_im), "y": (y_re, y_im)}
        previous = self.previous or {}
        win_re, win_im = [], []
        for pol in ("x", "y"):
            old = previous.get(pol, (None, None))
            win_re.append(window(old[0], current[pol][0], first=self.previous is None))
            win_im.append(window(old[1], current[pol][1], first=self.previous is None))
        spec_re, spec_im = filter_spectrum(np.stack(win_re), np.stack(win_im), coef_re, coef_im, self.scale)
        out["x_re"], out["y_re"] = spec_re
        out["x_im"], out["y_im"] = spec_im
        self.previous = {pol: (fixed.as_int(v[0]).copy(), fixed.as_int(v[1]).copy())
                         for pol, v in current.items()}
        return out
