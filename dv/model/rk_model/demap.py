"""Demapper model (rk_demap)"""

import numpy as np

from . import fixed

LLR_MAX = 15
BLOCK_SYMBOLS = 120
LATENCY = 5


def scale_for(noise_scale, qam16):
    """Beat scale S: ``noise_scale`` for 16QAM, (572*noise_scale + 128) >> 8 for QPSK."""
    noise_scale = fixed.as_int(noise_scale)
    if qam16:
        return noise_scale
    return (572 * noise_scale + 128) >> 8


def metrics(value, qam16):
    """Metrics of one dimension: (sign, magnitude) for 16QAM, (sign, None) for QPSK."""
    value = fixed.as_int(value)
    if not qam16:
        return value, None
    sign = np.where(value > 512, 2 * value - 512, np.where(value < -512, 2 * value + 512, value))
    return sign, 512 - np.abs(value)


def quantize(metric, scale):
    """LLR from a metric: floor((m*S + 16384) / 32768) saturated to ±15."""
    return np.clip((fixed.as_int(metric) * fixed.as_int(scale) + 16384) >> 15, -LLR_MAX, LLR_MAX)


def llr(re, im, noise_scale, qam16):
    """Max-log LLRs of symbols.

    ``re``/``im``: int64 arrays (...) of 12-bit symbols. ``noise_scale``:
    16-bit unsigned, 8 fraction bits (scalar or broadcastable). Returns an
    int64 array (..., 4) with LLR j of each symbol in [..., j]: b0 I sign,
    b1 Q sign, b2 I magnitude, b3 Q magnitude. QPSK gives zeros in 2 and 3.
    """
    scale = scale_for(noise_scale, qam16)
    i_sign, i_mag = metrics(re, qam16)
    q_sign, q_mag = metrics(im, qam16)
    out = np.zeros(np.shape(i_sign) + (4,), dtype=np.int64)
    out[..., 0] = quantize(i_sign, scale)
    out[..., 1] = quantize(q_sign, scale)
    if qam16:
        out[..., 2] = quantize(i_mag, scale)
        out[..., 3] = quantize(q_mag, scale)
    return out


def pack_llrs(values):
    """Bus integer of one beat: LLR j of symbol i in bits [20*i + 5*j +: 5]."""
    return fixed.pack(fixed.as_int(values).reshape(-1), 5)


def block_sof(tag, frame_lock, frame_sym, frame_ref_tag):
    """(sof, position) of a block: a frame starts at symbol ``position`` of this block."""
    frame_block = (int(tag) - int(frame_ref_tag)) % 128
    sof = bool(frame_lock) and frame_block == 0 and int(frame_sym) < BLOCK_SYMBOLS
    return sof, int(frame_sym) if sof else 0


def beat_sideband(sof, position, block_beats):
    """Per-beat (m_llr_sof, m_llr_sof_pos) lists of a block for ``block_beats`` beats."""
    per_beat = BLOCK_SYMBOLS // block_beats
    flags = [False] * block_beats
    places = [0] * block_beats
    if sof:
        beat = position // per_beat
        flags[beat] = True
        places[beat] = position - beat * per_beat
    return flags, places


class Demap:
    """Block-level rk_demap.

    :meth:`process` takes one block (120 symbols per polarization) with its
    tag and the frame position from rk_sync, and returns a dict: ``llr_x``
    and ``llr_y`` (120, 4), ``qam16`` (mode used), ``scale_x`` and
    ``scale_y`` (noise scales used), ``sof`` and ``sof_pos`` (block level,
    see :func:`beat_sideband` for beats) and ``commit_done``.

    The mode, the scale select (``noise_ovr``) and the override scale are
    applied at a commit tag. The monitor's estimates are applied at their own
    tag (:meth:`estimate`), one pending at a time.
    """

    def __init__(self, qam16=False, noise_ovr=True, noise_scale=0x100):
        self.reset(qam16, noise_ovr, noise_scale)

    def reset(self, qam16=False, noise_ovr=True, noise_scale=0x100):
        """Datapath reset: the applied copies follow the inputs, the estimates take the override."""
        self.qam16 = bool(qam16)
        self.noise_ovr = bool(noise_ovr)
        self.ovr_scale = int(noise_scale)
        self.est = (int(noise_scale), int(noise_scale))
        self.pending = None
        self.commits = fixed.TagQueue()

    def commit(self, tag, qam16, noise_ovr=None, noise_scale=None):
        self.commits.add(tag, (bool(qam16), noise_ovr, noise_scale))

    def estimate(self, tag, scale_x, scale_y):
        """A monitor estimate for the block ``tag``, replacing any pending one."""
        self.pending = (int(tag) & 0xFF, int(scale_x), int(scale_y))

    def scales(self):
        return (self.ovr_scale, self.ovr_scale) if self.noise_ovr else self.est

    def process(self, tag, x_re, x_im, y_re, y_im, frame_lock=False, frame_sym=0, frame_ref_tag=0):
        tag = int(tag) & 0xFF
        committed = self.commits.take(tag)
        commit_done = committed is not None
        if commit_done:
            qam16, noise_ovr, noise_scale = committed
            self.qam16 = qam16
            if noise_ovr is not None:
                self.noise_ovr = bool(noise_ovr)
            if noise_scale is not None:
                self.ovr_scale = int(noise_scale)
        if self.pending is not None and self.pending[0] == tag:
            self.est = self.pending[1:]
            self.pending = None
        scale_x, scale_y = self.scales()
        sof, position = block_sof(tag, frame_lock, frame_sym, frame_ref_tag)
        return {
            "tag": tag,
            "llr_x": llr(x_re, x_im, scale_x, self.qam16),
            "llr_y": llr(y_re, y_im, scale_y, self.qam16),
            "qam16": self.qam16,
            "scale_x": scale_x,
            "scale_y": scale_y,
            "sof": sof,
            "sof_pos": position,
            "commit_done": commit_done,
        }
