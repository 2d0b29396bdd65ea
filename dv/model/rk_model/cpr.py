"""Carrier recovery model (rk_cpr)"""

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import fixed, frame, sync

SYMBOLS = 120
HALF = 16
REACH = 2 * HALF
PHASE_W = 23
EP_SLIP = 32
COARSE = 16
FINE = 8
LOCATE_BLOCKS = 16
DELAY_BLOCKS = 28


def _nearest(value):
    return np.floor(value + 0.5).astype(np.int64)


ROT_C = _nearest(4096 * np.cos(2 * np.pi * np.arange(256) / 1024))
ROT_S = _nearest(4096 * np.sin(2 * np.pi * np.arange(256) / 1024))
COARSE_C = _nearest(128 * np.cos(2 * np.pi * (np.arange(COARSE) - 8) / 64))
COARSE_S = _nearest(128 * np.sin(2 * np.pi * (np.arange(COARSE) - 8) / 64))
FINE_C = _nearest(1024 * np.cos(2 * np.pi * (np.arange(FINE) - 4) / 512))
FINE_S = _nearest(1024 * np.sin(2 * np.pi * (np.arange(FINE) - 4) / 512))
PHASE_C = _nearest(4096 * np.cos(2 * np.pi * (np.arange(128) - 68) / 512))
PHASE_S = _nearest(4096 * np.sin(2 * np.pi * (np.arange(128) - 68) / 512))


def rotation(theta):
    """(c, s) of the 1024-point table for accumulator phases ``theta`` (2^-23 cycles)."""
    x = ((fixed.as_int(theta) + (1 << 12)) >> 13) & 1023
    quarter = x >> 8
    c0 = ROT_C[x & 255]
    s0 = ROT_S[x & 255]
    c = np.choose(quarter, [c0, -s0, -c0, s0])
    s = np.choose(quarter, [s0, c0, -s0, -c0])
    return c, s


def rotate(re, im, c, s):
    """Rotate by the negative table angle: sat(round((s_re c + s_im s) / 2^12), 12) and its pair."""
    re = fixed.as_int(re)
    im = fixed.as_int(im)
    return fixed.rsat(re * c + im * s, 12, 12), fixed.rsat(im * c - re * s, 12, 12)


def phases(base, word, count=SYMBOLS):
    """theta(n) of one block: (base + i*word) mod 2^23."""
    return (int(base) + np.arange(count) * int(word)) % (1 << PHASE_W)


def distance(v_re, v_im, qam16):
    """Metric floor((e5_re^2 + e5_im^2) / 8) with e5 = min(floor(e / 4), 31).

    ``e`` is the distance per dimension to the nearest level of the mode:
    16QAM where ``qam16`` is True (scalar or per position), QPSK elsewhere.
    """
    def one(v):
        a = np.abs(v)
        qam = np.where(a < 128, np.abs(a - 64), np.abs(a - 192))
        e = np.where(qam16, qam, np.abs(a - 143))
        return np.minimum(e >> 2, 31)

    e_re = one(v_re)
    e_im = one(v_im)
    return (e_re * e_re + e_im * e_im) >> 3


def known_symbols(tag, frame_lock, frame_sym, frame_ref_tag):
    """Mask of the training and pilot symbols of a block, from its frame values."""
    if not frame_lock:
        return np.zeros(SYMBOLS, dtype=bool)
    _, index = frame.frame_position(tag, frame_ref_tag, frame_sym)
    pilot = (index % SYMBOLS == 0) & (index >= 2 * SYMBOLS)
    return (index < frame.TRAIN_SYMBOLS) | pilot


def trial_rotate(u_re, u_im, cos_tab, sin_tab, shift):
    """Rotate by the test phases: floor((u_re C + u_im S + half) / 2^shift), one row per phase."""
    half = 1 << (shift - 1)
    v_re = (u_re[None, :] * cos_tab[:, None] + u_im[None, :] * sin_tab[:, None] + half) >> shift
    v_im = (u_im[None, :] * cos_tab[:, None] - u_re[None, :] * sin_tab[:, None] + half) >> shift
    return v_re, v_im


def window_sum(metric):
    """33-symbol sums along the last axis; output position m is centred on input m + 16."""
    return sliding_window_view(metric, 2 * HALF + 1, axis=-1).sum(axis=-1)


def estimate(r_re, r_im, qam16, pad=None):
    """Phase estimates p(n) of the middle symbols of a derotated stretch.

    ``r_re``/``r_im``: derotated symbols of 32 + n + 32 positions.
    ``qam16``: True where a position takes the 16QAM distance (scalar or
    per position). ``pad``: True at the positions before the first symbol
    after reset, whose coarse metrics are 0. Returns p (n,) in 2^-9 cycles,
    -68 to 59.
    """
    u_re = fixed.rsat(r_re, 2, 10)
    u_im = fixed.rsat(r_im, 2, 10)
    mode = np.broadcast_to(np.asarray(qam16, dtype=bool), u_re.shape)

    # Search the coarse phases wherever a fine window reaches
    v_re, v_im = trial_rotate(u_re, u_im, COARSE_C, COARSE_S, 7)
    coarse_metric = distance(v_re, v_im, mode[None, :])
    if pad is not None:
        coarse_metric = np.where(pad[None, :], 0, coarse_metric)
    coarse = window_sum(coarse_metric)
    best_c = np.argmin(coarse, axis=0)
    centre = np.arange(best_c.size) + HALF

    # Search the fine phases around each coarse winner
    uc_re = v_re[best_c, centre]
    uc_im = v_im[best_c, centre]
    g_re, g_im = trial_rotate(uc_re, uc_im, FINE_C, FINE_S, 10)
    fine = window_sum(distance(g_re, g_im, mode[None, HALF:-HALF]))
    best_f = centre_of_ties(fine)
    return 8 * best_c[HALF:-HALF] + best_f - 68


def centre_of_ties(sums):
    """Middle of the smallest sums along axis 0: (lowest + highest + 1) >> 1."""
    lowest = np.argmin(sums, axis=0)
    highest = sums.shape[0] - 1 - np.argmin(sums[::-1], axis=0)
    return (lowest + highest + 1) >> 1


def decide(value, qam16):
    """2-bit level code of one dimension."""
    value = fixed.as_int(value)
    if qam16:
        return np.where(value < -512, 0, np.where(value < 0, 1, np.where(value < 512, 2, 3)))
    return np.where(value < 0, 0, 3)


def quarter_turn(re, im, q):
    """Rotate by -90 degrees per unit of q with saturating negation."""
    neg_re = np.minimum(-re, 2047)
    neg_im = np.minimum(-im, 2047)
    out_re = np.choose(q, [re, im, neg_re, neg_im])
    out_im = np.choose(q, [im, neg_re, neg_im, re])
    return out_re, out_im


def slip_quadrant(z_re, z_im):
    """Slip 0 to 3 from the quadrant of the pilot sum Z."""
    u = z_re - z_im
    v = z_re + z_im
    if u >= 0:
        return 0 if v >= 0 else 3
    return 1 if v >= 0 else 2


def locate(window, slip):
    """Age (0 = newest) of the block where a slip of ``slip`` started.

    ``window`` lists (u, v, usable) per block, newest first. The start is the
    block that maximizes the sum of the pilot gain from it to the newest
    block, among the usable blocks before the first unusable one; the newest
    block wins a tie.
    """
    best_age = 0
    best_sum = None
    total = 0
    for age, (u, v, usable) in enumerate(window):
        if not usable:
            break
        total += -u if slip == 1 else (-u - v if slip == 2 else -v)
        if best_sum is None or total > best_sum:
            best_age, best_sum = age, total
    return best_age


class _Polarization:
    def __init__(self):
        self.tail_re = np.zeros(REACH, dtype=np.int64)
        self.tail_im = np.zeros(REACH, dtype=np.int64)
        self.tail_mode = np.zeros(REACH, dtype=bool)
        self.tail_pad = np.ones(REACH, dtype=bool)
        self.p_last = 0
        self.k_last = 0
        self.offset = 0
        self.pending = []
        self.decided = 0
        self.group_sum = (0, 0)
        self.group_count = 0
        self.group_valid = False
        self.window = []
        self.starts = []
        self.true_offset = 0


class Cpr:
    """Block-level rk_cpr.

    :meth:`process` takes one block of tracker output (120 symbols per
    polarization) with its tag, the frame position sampled at its beat 0 and
    the ``slip_blocks_log2`` committed for it.
    The search windows reach 32 symbols ahead and the corrected blocks wait
    ``DELAY_BLOCKS`` blocks for late slip decisions, so it returns the output
    of the block ``DELAY_BLOCKS + 1`` blocks back (a dict, or None while the
    line fills): corrected symbols ``x_re x_im y_re y_im``,
    ``phase_x``/``phase_y`` (16-bit unsigned), ``dec_x``/``dec_y`` (I code
    in bits 1:0, Q code in bits 3:2), ``p_x``/``p_y`` (estimates),
    ``psi_x``/``psi_y`` (unwrapped phase), ``fix_x``/``fix_y`` (quarter turns
    added in the line), ``qam16`` and the frame values used for the block
    (``frame_lock``, ``frame_sym``, ``frame_ref_tag``, the ``m_frame_*``
    outputs). :attr:`core` holds the block that left the unwrap in the same
    call, with ``slip_x``/``slip_y`` (slip decided on it) and ``phase_mon``.
    :meth:`set_freq` gives a word presented with ``freq_upd``.
    """

    def __init__(self, qam16=False, slip_blocks_log2=3):
        self.slip_blocks_log2 = slip_blocks_log2
        self.reset(qam16)

    def reset(self, qam16=False):
        self.qam16 = bool(qam16)
        self.commits = fixed.TagQueue()
        self.word = 0
        self.base = 0
        self.freq_pending = None
        self.pol = {"x": _Polarization(), "y": _Polarization()}
        self.held = None
        self.phase_mon = 0
        self.line = []
        self.core = None

    def set_freq(self, word, tag):
        self.freq_pending = (int(word), int(tag) & 0xFF)

    def commit(self, tag, qam16):
        self.commits.add(tag, bool(qam16))

    def process(self, tag, x_re, x_im, y_re, y_im, frame_lock=False, frame_sym=0,
                frame_ref_tag=0, slip_blocks_log2=None, frame_conf=None):
        tag = int(tag) & 0xFF
        if slip_blocks_log2 is not None:
            self.slip_blocks_log2 = slip_blocks_log2

        # Sample the block's configuration at beat 0
        qam16 = self.commits.take(tag)
        if qam16 is not None:
            self.qam16 = qam16
        if self.freq_pending is not None and tag == self.freq_pending[1]:
            self.word = self.freq_pending[0]
            self.freq_pending = None

        # Derotate by the frequency word
        theta = phases(self.base, self.word)
        self.base = (self.base + SYMBOLS * self.word) % (1 << PHASE_W)
        c, s = rotation(theta)
        block = {"tag": tag, "theta16": ((theta + (1 << 6)) >> 7) & 0xFFFF, "qam16": self.qam16,
                 "frame": (bool(frame_lock), int(frame_sym), int(frame_ref_tag) & 0xFF),
                 "conf": bool(frame_lock if frame_conf is None else frame_conf),
                 "slip_log2": self.slip_blocks_log2}
        for name, (re, im) in (("x", (x_re, x_im)), ("y", (y_re, y_im))):
            block[name] = rotate(re, im, c, s)

        # Finish the held block now that its look-ahead is here
        block["mode"] = self.qam16 & ~known_symbols(tag, *block["frame"])
        self.core = None
        if self.held is not None:
            self.core = self._finish(self.held, block)
            self.line.append(self.core)
        self.held = block

        # Correct the block leaving the delay line
        if len(self.line) <= DELAY_BLOCKS:
            return None
        return self._correct(self.line.pop(0))

    def _correct(self, core):
        out = dict(core)
        for name, state in self.pol.items():
            if state.starts and state.starts[0][0] == core["tag"]:
                state.true_offset = state.starts.pop(0)[1]
            fix = (state.true_offset - core["offset_" + name]) % 4
            sym_re, sym_im = quarter_turn(core[name + "_re"], core[name + "_im"], fix)
            out[name + "_re"], out[name + "_im"] = sym_re, sym_im
            out["phase_" + name] = (core["phase_" + name] + (fix << 14)) & 0xFFFF
            out["psi_" + name] = fixed.wrap(core["psi_" + name] + 128 * fix, 9)
            out["dec_" + name] = decide(sym_re, core["qam16"]) | (decide(sym_im, core["qam16"]) << 2)
            out["fix_" + name] = fix
        return out

    def _finish(self, block, following):
        tag = block["tag"]
        qam16 = block["qam16"]
        lock, frame_sym, ref_tag = block["frame"]
        out = {"tag": tag, "qam16": qam16, "frame_lock": lock, "frame_sym": frame_sym,
               "frame_ref_tag": ref_tag, "frame_conf": block["conf"]}
        for name, state in self.pol.items():
            r_re, r_im = block[name]
            next_re, next_im = following[name]
            stretch_re = np.concatenate([state.tail_re, r_re, next_re[:REACH]])
            stretch_im = np.concatenate([state.tail_im, r_im, next_im[:REACH]])
            modes = np.concatenate([state.tail_mode, block["mode"], following["mode"][:REACH]])
            pad = np.concatenate([state.tail_pad, np.zeros(SYMBOLS + REACH, dtype=bool)])
            p = estimate(stretch_re, stretch_im, modes, pad)
            state.tail_re, state.tail_im = r_re[-REACH:], r_im[-REACH:]
            state.tail_mode = block["mode"][-REACH:]
            state.tail_pad = np.zeros(REACH, dtype=bool)

            # Take the slip offset due at this block
            if state.pending and state.pending[0][0] == tag:
                state.offset = state.pending.pop(0)[1]

            # Unwrap the quadrant
            delta = np.diff(np.concatenate([[state.p_last], p]))
            step = np.where(delta < -64, 1, np.where(delta > 64, -1, 0))
            k = (state.k_last + np.cumsum(step)) % 4
            state.p_last, state.k_last = int(p[-1]), int(k[-1])
            q = (k + state.offset) % 4
            psi = fixed.wrap(p + 128 * q, 9)

            # Correct the symbols and decide
            y0_re, y0_im = rotate(r_re, r_im, PHASE_C[p + 68], PHASE_S[p + 68])
            sym_re, sym_im = quarter_turn(y0_re, y0_im, q)
            out[name + "_re"], out[name + "_im"] = sym_re, sym_im
            out["phase_" + name] = (block["theta16"] + 128 * psi) & 0xFFFF
            out["dec_" + name] = decide(sym_re, qam16) | (decide(sym_im, qam16) << 2)
            out["p_" + name] = p
            out["psi_" + name] = psi
            out["offset_" + name] = state.offset
            out["slip_" + name] = self._slip(state, name, tag, block["conf"], frame_sym, ref_tag, sym_re, sym_im,
                                             block["slip_log2"])

        self.phase_mon = int(out["phase_x"][-1])
        out["phase_mon"] = self.phase_mon
        return out

    def _slip(self, state, name, tag, lock, frame_sym, ref_tag, sym_re, sym_im, slip_log2):
        if not lock:
            state.group_valid = False
            state.window = [(0, 0, False)] + state.window[:LOCATE_BLOCKS - 1]
            return 0
        size_log2 = min(max(int(slip_log2), 1), 3)
        size = 1 << size_log2
        block = (tag - ref_tag) % sync.FRAME_BLOCKS

        # Strip the reference modulation
        k_re = int(sync.REFS[name][0][block])
        k_im = int(sync.REFS[name][1][block])
        y_re, y_im = int(sym_re[frame_sym]), int(sym_im[frame_sym])
        z_re = y_re * k_re + y_im * k_im
        z_im = y_im * k_re - y_re * k_im

        # Turn the pilot by the decided slips that the unwrap has not applied yet
        for _ in range((state.decided - state.offset) % 4):
            z_re, z_im = z_im, -z_re
        state.window = [(z_re - z_im, z_re + z_im, True)] + state.window[:LOCATE_BLOCKS - 1]

        if block % size == 0:
            state.group_sum = (0, 0)
            state.group_count = 0
            state.group_valid = True
        state.group_sum = (state.group_sum[0] + z_re, state.group_sum[1] + z_im)
        state.group_count += 1
        if block % size != size - 1 or not state.group_valid or state.group_count != size:
            return 0

        slip = slip_quadrant(*state.group_sum)
        if slip:
            state.decided = (state.decided + slip) % 4
            state.pending.append(((tag + EP_SLIP) & 0xFF, state.decided))
            age = locate(state.window, slip)
            state.starts.append(((tag - age) & 0xFF, state.decided))

            # Later starts are located only among the blocks after this decision
            state.window = [(0, 0, False)]
        return slip
