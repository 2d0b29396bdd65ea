"""Frame search and frequency model (rk_sync)"""

import numpy as np
from numpy.lib.stride_tricks import sliding_window_view

from . import fixed, frame

TRAIN = frame.TRAIN_SYMBOLS
SYMBOLS = frame.BLOCK_SYMBOLS
FRAME_BLOCKS = frame.FRAME_BLOCKS
APPLY_BLOCKS = 24
EXCHANGE_BLOCKS = 32
MEASURE_GAP = 64
FREQ_BLOCKS = 64
FIRST_FREQ_BLOCKS = 96
WORD_GUARD = APPLY_BLOCKS + FREQ_BLOCKS
DECISION_GAP = 23
FREQ_W = 21
PEAK_LAG = 4
ANGLE_STEPS = 18
ANGLE_W = 18
CORDIC_W = 28
RECIP_120 = 2236962
ATAN = np.floor(2.0 ** 18 * np.arctan(2.0 ** -np.arange(ANGLE_STEPS)) / (2 * np.pi) + 0.5).astype(np.int64)
SEARCH, CONFIRM, LOCK = "SEARCH", "CONFIRM", "LOCK"


def _signs(pol):
    re, im = frame.training(pol, level=1)
    return re, im


def differential_training(pol, lag=1):
    """D[n] = T[n] conj(T[n-lag]) / 2 for n = lag..239 as (re, im), the first lag entries 0."""
    t_re, t_im = _signs(pol)
    d_re = np.zeros(TRAIN, dtype=np.int64)
    d_im = np.zeros(TRAIN, dtype=np.int64)
    d_re[lag:] = (t_re[lag:] * t_re[:-lag] + t_im[lag:] * t_im[:-lag]) // 2
    d_im[lag:] = (t_im[lag:] * t_re[:-lag] - t_re[lag:] * t_im[:-lag]) // 2
    return d_re, d_im


DIFF = {pol: differential_training(pol) for pol in ("x", "y")}
DIFF_PEAK = {pol: differential_training(pol, PEAK_LAG) for pol in ("x", "y")}


def reference_symbols(pol):
    """K[j] for frame blocks j = 0..127 as ±1 per dimension: training 0, training 120, pilots."""
    t_re, t_im = _signs(pol)
    p_re, p_im = frame.pilots(pol, level=1)
    return (np.concatenate([[t_re[0], t_re[120]], p_re]),
            np.concatenate([[t_im[0], t_im[120]], p_im]))


REFS = {pol: reference_symbols(pol) for pol in ("x", "y")}


def quantize_symbols(re, im):
    """a = sat(round(s / 2^7), 5) per dimension."""
    return fixed.rsat(re, 7, 5), fixed.rsat(im, 7, 5)


def products(a_re, a_im, prev_re=0, prev_im=0):
    """a[m] conj(a[m-1]) for a block, with the symbol before it, as (re, im)."""
    a_re = fixed.as_int(a_re)
    a_im = fixed.as_int(a_im)
    b_re = np.concatenate([[prev_re], a_re[:-1]])
    b_im = np.concatenate([[prev_im], a_im[:-1]])
    return a_re * b_re + a_im * b_im, a_im * b_re - a_re * b_im


def negative(p_re, p_im):
    """Sign flags, 1 for a negative part."""
    return (fixed.as_int(p_re) < 0).astype(np.int64), (fixed.as_int(p_im) < 0).astype(np.int64)


def differential(a_re, a_im, prev_re=0, prev_im=0):
    """Sign flags (1 for negative) of a[m] conj(a[m-1]) for a block, with the symbol before it."""
    return negative(*products(a_re, a_im, prev_re, prev_im))


def correlate(neg_re, neg_im, pol):
    """C(e) for every end position of a stream of sign flags of length 239 + n - 1.

    ``neg_re``/``neg_im``: sign flags of positions e - 238 .. of the last e,
    each standing for q = (1 - 2 neg_re) + j (1 - 2 neg_im).
    Returns (re, im) with one entry per end position.
    """
    d_re, d_im = DIFF[pol]
    q_re = 1 - 2 * fixed.as_int(neg_re)
    q_im = 1 - 2 * fixed.as_int(neg_im)
    win_re = sliding_window_view(q_re, TRAIN - 1)
    win_im = sliding_window_view(q_im, TRAIN - 1)
    c_re = win_re @ d_re[1:] + win_im @ d_im[1:]
    c_im = win_im @ d_re[1:] - win_re @ d_im[1:]
    return c_re, c_im


def metric(c_re, c_im):
    """M = max(|C_re|, |C_im|)."""
    return np.maximum(np.abs(c_re), np.abs(c_im))


def correlate_sum(neg_re, neg_im):
    """C(e) of the summed product against D_X + D_Y."""
    x_re, x_im = correlate(neg_re, neg_im, "x")
    y_re, y_im = correlate(neg_re, neg_im, "y")
    return x_re + y_re, x_im + y_im


def peak_symbols(re, im):
    """r = sat(round(s / 2^4), 8) per dimension."""
    return fixed.rsat(re, 4, 8), fixed.rsat(im, 4, 8)


def peak(window, index, crossed=False):
    """Full-precision correlation P at the end position ``index`` of the last of three blocks.

    ``window`` maps each output to (r_re, r_im) of 360 symbols, three blocks. Each pair
    spans PEAK_LAG symbols of the training. A crossed detection takes the training of
    the other polarization on each output.
    """
    start = index + 1
    p_re = 0
    p_im = 0
    for out, pol in (("x", "y"), ("y", "x")) if crossed else (("x", "x"), ("y", "y")):
        r_re, r_im = (fixed.as_int(v) for v in window[out])
        a_re = r_re[start + PEAK_LAG:start + TRAIN]
        a_im = r_im[start + PEAK_LAG:start + TRAIN]
        b_re = r_re[start:start + TRAIN - PEAK_LAG]
        b_im = r_im[start:start + TRAIN - PEAK_LAG]
        d_re, d_im = DIFF_PEAK[pol]
        u_re = a_re * b_re + a_im * b_im
        u_im = a_im * b_re - a_re * b_im
        p_re += int(np.sum(u_re * d_re[PEAK_LAG:] + u_im * d_im[PEAK_LAG:]))
        p_im += int(np.sum(u_im * d_re[PEAK_LAG:] - u_re * d_im[PEAK_LAG:]))
    return p_re, p_im


def frame_angle(window, index, crossed=False):
    """Angle (2^-10 cycles) of the correlation between the outputs over the training, for the tracker preset.

    c = sum of r_X(n) conj(r_Y(n)) conj(T_X'(n)) T_Y'(n), with T_X' and T_Y' the sequences that the outputs
    carry, is the phase of output X less that of output Y, with the carrier and the common phase removed.
    """
    start = index + 1
    x_re, x_im = (fixed.as_int(v)[start:start + TRAIN] for v in window["x"])
    y_re, y_im = (fixed.as_int(v)[start:start + TRAIN] for v in window["y"])
    a_re, a_im = _signs("y" if crossed else "x")
    b_re, b_im = _signs("x" if crossed else "y")
    u_re = x_re * y_re + x_im * y_im
    u_im = x_im * y_re - x_re * y_im
    w_re = a_re * b_re + a_im * b_im
    w_im = a_re * b_im - a_im * b_re
    c_re = int(np.sum(u_re * w_re - u_im * w_im))
    c_im = int(np.sum(u_re * w_im + u_im * w_re))
    return int(fixed.rnd(int(angle(*normalize_peak(c_re, c_im))), 8)) & 1023


def angle(x, y):
    """18-step vectoring CORDIC angle of (x, y) in 2^-18 cycles, 18-bit signed."""
    x = fixed.wrap(x, CORDIC_W).copy()
    y = fixed.wrap(y, CORDIC_W).copy()
    negative = x < 0
    x = np.where(negative, -x, x)
    y = np.where(negative, -y, y)
    z = np.where(negative, -(1 << 17), 0).astype(np.int64)
    for step in range(ANGLE_STEPS):
        up = y >= 0
        x_next = np.where(up, x + (y >> step), x - (y >> step))
        y_next = np.where(up, y - (x >> step), y + (x >> step))
        z = np.where(up, z + ATAN[step], z - ATAN[step])
        x, y = fixed.wrap(x_next, CORDIC_W), fixed.wrap(y_next, CORDIC_W)
    return fixed.wrap(z, ANGLE_W)


def coarse_word(peak_re, peak_im):
    """W_c = 8 angle(P), the angle over PEAK_LAG symbols in 2^-23 cycles per symbol."""
    return 8 * int(angle(peak_re, peak_im))


def fine_word(sum_re, sum_im, last_word):
    """W_f from the pilot sum F and the word presented last."""
    phase = int(angle(sum_re, sum_im))
    cycles = (120 * int(last_word) - 32 * phase + (1 << 22)) >> 23
    total = (cycles << 23) + 32 * phase
    return int(fixed.sat((total * RECIP_120 + (1 << 27)) >> 28, FREQ_W))


def normalize_peak(peak_re, peak_im):
    """Shift both parts right together until each fits 13 bits signed."""
    while not (-4096 <= peak_re < 4096 and -4096 <= peak_im < 4096):
        peak_re >>= 1
        peak_im >>= 1
    return peak_re, peak_im


def strip(re, im, k_re, k_im):
    """z = sat(round(s conj(K) / 2^4), 8) for K of ±1 per dimension."""
    z_re = re * k_re + im * k_im
    z_im = im * k_re - re * k_im
    return int(fixed.rsat(z_re, 4, 8)), int(fixed.rsat(z_im, 4, 8))


class Sync:
    """Block-level rk_sync.

    :meth:`process` takes one block of tracker output symbols (120 per
    polarization) with its tag and returns a dict: ``frame_lock``,
    ``frame_conf``, ``frame_sym`` and ``frame_ref_tag`` as a unit sampling them with beat 0
    of this block sees them, the events ``frame_event``,
    ``frame_miss_event``, ``frame_loss_event``, ``freq`` (a (word, tag)
    pair when a new word is presented, else None), ``exchange`` (the tag at
    which the tracker rows are exchanged, else None), the search result
    ``detect`` (winning index or None) and the detection report ``det``
    (None, or a dict with ``sym``, ``tag`` and ``confirm``) with ``det_drop``.
    ``det_peak`` is None, or a dict with the ``tag`` of a first detection and
    the normalized ``peak`` measured over its own training, present in the
    block of the detection.
    """

    def __init__(self, thresh=0x400, miss_limit=3):
        self.thresh = thresh
        self.miss_limit = miss_limit
        self.reset()

    def reset(self):
        self.prev = {"x": (0, 0), "y": (0, 0)}
        self.q_hist = {pol: (np.zeros(TRAIN - 2, dtype=np.int64), np.zeros(TRAIN - 2, dtype=np.int64))
                       for pol in ("x", "y", "sum")}
        self.r_hist = {pol: [] for pol in ("x", "y")}
        self.state = SEARCH
        self.x_tag = 0
        self.x_idx = 0
        self.misses = 0
        self.pending = []
        self.frame_lock = False
        self.frame_conf = False
        self.decisions = []
        self.word_end = None
        self.frame_sym = 0
        self.frame_ref_tag = 0
        self.freq_word = 0
        self.fine_sum = (0, 0)
        self.fine_count = 0
        self.fine_prev = None
        self.exchange_tag = None
        self.measure_end = None

    def _search(self, data):
        corr = {}
        total = [0, 0]
        for out in ("x", "y"):
            re, im = data[out]
            a_re, a_im = quantize_symbols(re, im)
            p_re, p_im = products(a_re, a_im, *self.prev[out])
            total = [total[0] + p_re, total[1] + p_im]
            q_re, q_im = negative(p_re, p_im)
            self.prev[out] = (int(a_re[-1]), int(a_im[-1]))
            hist_re, hist_im = self.q_hist[out]
            stream_re = np.concatenate([hist_re, q_re])
            stream_im = np.concatenate([hist_im, q_im])
            self.q_hist[out] = (stream_re[-(TRAIN - 2):], stream_im[-(TRAIN - 2):])
            for seq in ("x", "y"):
                corr[out + seq] = metric(*correlate(stream_re, stream_im, seq))
            self.r_hist[out] = (self.r_hist[out] + [peak_symbols(re, im)])[-3:]

        # Detect on the sum of both outputs, which no mixing of the outputs changes
        q_re, q_im = negative(*total)
        hist_re, hist_im = self.q_hist["sum"]
        stream_re = np.concatenate([hist_re, q_re])
        stream_im = np.concatenate([hist_im, q_im])
        self.q_hist["sum"] = (stream_re[-(TRAIN - 2):], stream_im[-(TRAIN - 2):])
        summed = metric(*correlate_sum(stream_re, stream_im))
        hits = np.flatnonzero(4 * summed >= self.thresh)
        if hits.size == 0:
            return None, False

        # Pair the outputs with the sequences at the detection
        index = int(hits[0])
        crossed = corr["xy"][index] + corr["yx"][index] > corr["xx"][index] + corr["yy"][index]
        return index, bool(crossed)

    def _window(self):
        return {pol: (np.concatenate([r[0] for r in self.r_hist[pol]]),
                      np.concatenate([r[1] for r in self.r_hist[pol]])) for pol in ("x", "y")}

    def _position(self, tag, index):
        if index < SYMBOLS - 1:
            return index + 1, (tag - 2) & 0xFF
        return 0, (tag - 1) & 0xFF

    def _fine(self, tag, data, flagged=False):
        # A block without a product clears the sum, so a word needs all 127 products of its frame
        if not self.frame_conf or flagged:
            self.fine_prev = None
            self.fine_sum = (0, 0)
            self.fine_count = 0
            return None
        block = (tag - self.frame_ref_tag) % FRAME_BLOCKS
        zs = {}
        for pol in ("x", "y"):
            k_re, k_im = REFS[pol][0][block], REFS[pol][1][block]
            re, im = data[pol]
            zs[pol] = strip(int(re[self.frame_sym]), int(im[self.frame_sym]), int(k_re), int(k_im))
        if self.fine_prev is None or self.fine_prev[0] != block - 1:
            self.fine_sum = (0, 0)
            self.fine_count = 0
        else:
            sum_re, sum_im = self.fine_sum
            for pol in ("x", "y"):
                z_re, z_im = zs[pol]
                w_re, w_im = self.fine_prev[1][pol]
                sum_re += z_re * w_re + z_im * w_im
                sum_im += z_im * w_re - z_re * w_im
            self.fine_sum = (sum_re, sum_im)
            self.fine_count += 1
        self.fine_prev = (block, zs)
        if block == FRAME_BLOCKS - 1 and self.fine_count == FRAME_BLOCKS - 1:
            self.freq_word = fine_word(self.fine_sum[0], self.fine_sum[1], self.freq_word)
            return self.freq_word, (tag + FREQ_BLOCKS) & 0xFF
        return None

    def process(self, tag, x_re, x_im, y_re, y_im, restart=False, hold=False,
                thresh=None, miss_limit=None):
        tag = int(tag) & 0xFF
        if thresh is not None:
            self.thresh = thresh
        if miss_limit is not None:
            self.miss_limit = miss_limit
        events = {"frame_event": False, "frame_miss_event": False, "frame_loss_event": False}
        det = None
        drop = False
        exchange = None

        # Restart and hold end the search on this block, and a held lock falls with the decision delay
        apply_tag = (tag + APPLY_BLOCKS + 1) & 0xFF
        held = restart or hold

        # Apply frame outputs decided 24 blocks earlier, a drop keeping the frame position
        for entry in list(self.pending):
            if entry[0] == tag:
                lock, conf, sym, ref = entry[1]
                self.frame_lock = lock
                self.frame_conf = conf
                if lock:
                    self.frame_sym, self.frame_ref_tag = sym, ref
                self.pending.remove(entry)
        out = {"tag": tag, "frame_lock": self.frame_lock, "frame_conf": self.frame_conf,
               "frame_sym": self.frame_sym, "frame_ref_tag": self.frame_ref_tag}

        data = {"x": (fixed.as_int(x_re), fixed.as_int(x_im)), "y": (fixed.as_int(y_re), fixed.as_int(y_im))}
        freq = self._fine(tag, data, held)
        index, crossed = self._search(data)

        # Blocks ahead of a pending exchange still carry the old rows
        if self.exchange_tag == tag:
            self.exchange_tag = None

        # Measure the coarse peak where a first detection expects its confirmation
        window_peak = None
        if self.state == CONFIRM and tag == self.x_tag:
            window_peak = peak(self._window(), self.x_idx)

        # A first detection is measured over its own training when none was in the last MEASURE_GAP blocks
        if self.measure_end == tag:
            self.measure_end = None
        det_peak = None
        word_end = self.word_end
        word_free = word_end is None

        # A new lock needs at most one frame decision on the 23 blocks before it
        open_ = len(self.decisions) <= 1

        def decide(lock, conf=False):
            sym, ref = self._position(tag, index) if lock else (None, None)
            self.pending.append((apply_tag, (lock, conf, sym, ref)))
            self.decisions.append(tag)

        def report(confirm):
            sym, ref = self._position(tag, index)
            return {"sym": sym, "tag": ref, "confirm": confirm}

        def take_first():
            nonlocal det, det_peak, freq
            det = report(False)
            if self.measure_end is None:
                self.measure_end = (tag + MEASURE_GAP) & 0xFF
                value = peak(self._window(), index, exchange is not None)
                self.frame = (exchange is not None, frame_angle(self._window(), index, exchange is not None))
                det_peak = {"tag": det["tag"], "peak": normalize_peak(*value), "frame": self.frame}
                if word_free:
                    if freq is not None:
                        raise RuntimeError(f"two frequency words on block {tag}")
                    self.word_end = (tag + FIRST_FREQ_BLOCKS) & 0xFF
                    self.freq_word = coarse_word(*value)
                    freq = (self.freq_word, self.word_end)
            self.state = CONFIRM
            self.x_tag = (tag + FRAME_BLOCKS) & 0xFF
            self.x_idx = index
            decide(True)

        def end_lock():
            events["frame_loss_event"] = True
            self.word_end = (tag + WORD_GUARD) & 0xFF
            decide(False)

        # Step the lock state machine
        limit = max(1, self.miss_limit)

        # The confirming training may lie one symbol either side of the expected position
        near = False
        if self.state == CONFIRM and index is not None and not crossed:
            offset = ((tag - self.x_tag + 1) & 0xFF) * SYMBOLS + index - self.x_idx - SYMBOLS
            near = abs(offset) <= 1
        deadline = (self.x_tag + (1 if self.x_idx == SYMBOLS - 1 else 0)) & 0xFF

        # Take a training on the crossed outputs as a first detection and exchange the tracker rows
        first = (index is not None and self.state != LOCK and not near and open_ and not held
                 and (not crossed or self.exchange_tag is None))
        if crossed and first:
            exchange = (tag + EXCHANGE_BLOCKS) & 0xFF
            self.exchange_tag = exchange
        elif crossed:
            index = None
        match = tag == self.x_tag and index is not None and index == self.x_idx and not crossed
        if held:
            if self.state == LOCK:
                end_lock()
            elif self.state == CONFIRM:
                drop = True
                events["frame_loss_event"] = True
                decide(False)
            self.state = SEARCH
            self.misses = 0
        elif self.state == SEARCH:
            if first:
                take_first()
        elif self.state == CONFIRM:
            if near:
                det = report(True)
                self.state = LOCK
                self.misses = 0
                events["frame_event"] = True
                self.x_tag = (tag + FRAME_BLOCKS) & 0xFF
                self.x_idx = index
                decide(True, True)
                if match:
                    if freq is not None:
                        raise RuntimeError(f"two frequency words on block {tag}")
                    self.freq_word = coarse_word(*window_peak)
                    freq = (self.freq_word, (tag + FREQ_BLOCKS) & 0xFF)
            elif first:
                # A newer first detection replaces the pending one
                drop = True
                take_first()
            elif tag == deadline:
                drop = True
                events["frame_loss_event"] = True
                decide(False)
                self.state = SEARCH
        elif tag == self.x_tag:
            self.x_tag = (self.x_tag + FRAME_BLOCKS) & 0xFF
            if match:
                det = report(True)
                events["frame_event"] = True
                self.misses = 0
            else:
                events["frame_miss_event"] = True
                self.misses += 1
                if self.misses >= limit:
                    self.state = SEARCH
                    self.misses = 0
                    end_lock()

        # Let the decision window and the word guard run out by tag
        self.decisions = [p for p in self.decisions if ((tag - p) & 0xFF) < DECISION_GAP]
        if word_end == tag and self.word_end == word_end:
            self.word_end = None

        out.update(events)
        out.update({"exchange": exchange, "freq": freq, "detect": index, "det": det, "det_drop": drop, "det_peak": det_peak, "state": self.state})
        return out
