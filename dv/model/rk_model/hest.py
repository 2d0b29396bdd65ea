"""H estimation from the training (rk_upd)"""

import numpy as np

from . import cdiv, cpr, fft, fixed, frame

TRAIN = frame.TRAIN_SYMBOLS
LAGS = np.arange(-6, 7)
MARGIN = 6
STREAM = 3 * 160 + 2 * MARGIN
WINDOW_FIRST = 48
PHASES = 3
TIME_SCALE = 0x55
TAP_SCALE = 0x00
EP_HEST = 576
ROT_MAGNITUDE = 5866
RAMP_MAGNITUDE = 2860
UNFOLDED = np.r_[0:64, 192:256]
FOLD_LOW = np.arange(64, 128)
FIT_LAGS = np.arange(-4, 5)
FIT_SIZE = 2 * PHASES * FIT_LAGS.size
FIT_ONE = 4096
PHASE_BACK = 96
PHASE_LAG = 32
PHASE_SLOTS = 64
PHASE_LIMIT = 4095
TURN_STEP = 1398101


def _nearest(value):
    return np.floor(value + 0.5).astype(np.int64)


ROT_RE = _nearest(ROT_MAGNITUDE * np.cos(2 * np.pi * np.arange(1024) / 1024))
ROT_IM = _nearest(ROT_MAGNITUDE * np.sin(2 * np.pi * np.arange(1024) / 1024))
_NU = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
RAMP_RE = _nearest(RAMP_MAGNITUDE * np.cos(2 * np.pi * _NU[None, :] * np.arange(PHASES)[:, None] / 768))
RAMP_IM = _nearest(RAMP_MAGNITUDE * np.sin(2 * np.pi * _NU[None, :] * np.arange(PHASES)[:, None] / 768))


def neg14(value):
    return fixed.sat(-fixed.as_int(value), 14)


def time_samples(spec_re, spec_im):
    """Window samples (re, im) of a CD spectrum, conj(FWD256(S*, 0x55)) with neg_14."""
    g_re, g_im, _ = fft.fwd256(fixed.as_int(spec_re), neg14(spec_im), TIME_SCALE)
    return g_re, neg14(g_im)


def training_stream(windows):
    """v(j) for j = -6 to 485 from the window samples of blocks r, r + 1, r + 2.

    ``windows``: three (re, im) pairs of 256 window samples. Returns (re, im)
    of 492 samples, index 0 holding j = -6.
    """
    j = np.arange(-MARGIN, STREAM - MARGIN)
    block = np.where(j < 160, 0, np.where(j < 320, 1, 2))
    sample = WINDOW_FIRST + j - 160 * block
    re = np.array([windows[b][0][s] for b, s in zip(block, sample)], dtype=np.int64)
    im = np.array([windows[b][1][s] for b, s in zip(block, sample)], dtype=np.int64)
    return re, im


def derotate(v_re, v_im, word):
    """d(j) = sat_14(rnd_12(v(j) conj(ROT[iota(j)]))) with iota(j) = rnd_15(3 w j) mod 1024."""
    j = np.arange(-MARGIN, STREAM - MARGIN)
    iota = fixed.rnd(3 * int(word) * j, 15) % 1024
    c, s = ROT_RE[iota], ROT_IM[iota]
    v_re = fixed.as_int(v_re)
    v_im = fixed.as_int(v_im)
    return fixed.rsat(v_re * c + v_im * s, 12, 14), fixed.rsat(v_im * c - v_re * s, 12, 14)


def correlate(d_re, d_im, frame_sym, pol):
    """Taps c (re, im) of one receive stream against training ``pol``, shape (3, 13) per phase."""
    t_re, t_im = frame.training(pol, level=1)
    sigma = int(frame_sym) + np.arange(TRAIN)
    phase = sigma % PHASES
    base = 4 * (sigma // PHASES) + phase
    c_re = np.zeros((PHASES, LAGS.size), dtype=np.int64)
    c_im = np.zeros((PHASES, LAGS.size), dtype=np.int64)
    for phi in range(PHASES):
        pick = phase == phi
        for index, lag in enumerate(LAGS):
            at = base[pick] + lag + MARGIN
            a_re, a_im = d_re[at], d_im[at]
            total_re = np.sum(a_re * t_re[pick] + a_im * t_im[pick])
            total_im = np.sum(a_im * t_re[pick] - a_re * t_im[pick])
            c_re[phi, index] = total_re
            c_im[phi, index] = total_im
    return fixed.rsat(c_re, 7, 14), fixed.rsat(c_im, 7, 14)


def training_gram(rest):
    """Correlation of the training with itself on the 4/3 grid, (54, 54) complex.

    Entry (a, b) is the sum over samples j of conj(A(j, a)) A(j, b), where column (q, phi, l)
    of A holds T_q(n) at sample j_n + l for the training symbols n of phase phi. It depends on
    the frame symbol f only through ``rest`` = f mod 3.
    """
    sigma = int(rest) + np.arange(TRAIN)
    phase = sigma % PHASES
    base = 4 * (sigma // PHASES) + phase
    columns = np.zeros((STREAM + 8, FIT_SIZE), dtype=complex)
    for q, pol in enumerate("xy"):
        t_re, t_im = frame.training(pol, level=1)
        for phi in range(PHASES):
            pick = phase == phi
            for index, lag in enumerate(FIT_LAGS):
                columns[base[pick] + lag + MARGIN, (q * PHASES + phi) * FIT_LAGS.size + index] = \
                    t_re[pick] + 1j * t_im[pick]
    return columns.conj().T @ columns


def fit_table(rest):
    """Fit matrix (re, im) of shape (54, 54): round(4096 * 160 * inverse of the training gram)."""
    gram = training_gram(rest)
    inverse = np.linalg.inv(gram) * np.real(gram[0, 0]) * FIT_ONE
    return _nearest(inverse.real), _nearest(inverse.imag)


FIT_TABLES = [fit_table(rest) for rest in range(PHASES)]


def fit(taps, frame_sym):
    """Least-squares taps of one receive polarization from its correlation taps.

    ``taps``: dict by training polarization of (c_re, c_im), each (3, 13). Returns the
    same layout with lags -4 to 4 replaced by sat_14(rnd_12(M c)) and the outer lags zero.
    """
    m_re, m_im = FIT_TABLES[int(frame_sym) % PHASES]
    inner = slice(MARGIN + FIT_LAGS[0], MARGIN + FIT_LAGS[-1] + 1)
    c_re = np.concatenate([fixed.as_int(taps[pol][0])[:, inner].ravel() for pol in "xy"])
    c_im = np.concatenate([fixed.as_int(taps[pol][1])[:, inner].ravel() for pol in "xy"])
    total_re = m_re @ c_re - m_im @ c_im
    total_im = m_re @ c_im + m_im @ c_re
    out_re = fixed.rsat(total_re, 12, 14).reshape(2, PHASES, FIT_LAGS.size)
    out_im = fixed.rsat(total_im, 12, 14).reshape(2, PHASES, FIT_LAGS.size)
    result = {}
    for q, pol in enumerate("xy"):
        full_re = np.zeros((PHASES, LAGS.size), dtype=np.int64)
        full_im = np.zeros((PHASES, LAGS.size), dtype=np.int64)
        full_re[:, inner] = out_re[q]
        full_im[:, inner] = out_im[q]
        result[pol] = (full_re, full_im)
    return result


def rotate_taps(c_re, c_im, word):
    """e = sat_14(rnd_12(c ROT[kappa])) with kappa = rnd_15(w (3 l - phi)) mod 1024."""
    lag_offset = 3 * LAGS[None, :] - np.arange(PHASES)[:, None]
    kappa = fixed.rnd(int(word) * lag_offset, 15) % 1024
    r_re, r_im = ROT_RE[kappa], ROT_IM[kappa]
    return fixed.rsat(c_re * r_re - c_im * r_im, 12, 14), fixed.rsat(c_re * r_im + c_im * r_re, 12, 14)


def response(e_re, e_im):
    """H of one entry (re, im), 256 bins, from the rotated taps of the three phases."""
    place_re = np.zeros((PHASES, 256), dtype=np.int64)
    place_im = np.zeros((PHASES, 256), dtype=np.int64)
    place_re[:, LAGS % 256] = e_re
    place_im[:, LAGS % 256] = e_im
    f_re, f_im, _ = fft.fwd256(place_re, place_im, TAP_SCALE)
    total_re = np.sum(f_re * RAMP_RE - f_im * RAMP_IM, axis=0)
    total_im = np.sum(f_re * RAMP_IM + f_im * RAMP_RE, axis=0)
    return fixed.rsat(total_re, 12, 14), fixed.rsat(total_im, 12, 14)


def estimate(spectra, frame_sym, word):
    """H (re, im) of shape (256, 4), entries xx xy yx yy, from the CD spectra of blocks r to r + 2.

    ``spectra``: three dicts with ``x_re x_im y_re y_im`` (256 bins each).
    ``frame_sym``: f of the report. ``word``: the latched frequency word.
    """
    h_re = np.zeros((256, 4), dtype=np.int64)
    h_im = np.zeros((256, 4), dtype=np.int64)
    for p, rx in enumerate("xy"):
        windows = [time_samples(s[rx + "_re"], s[rx + "_im"]) for s in spectra]
        d_re, d_im = derotate(*training_stream(windows), word)
        fitted = fit({pol: correlate(d_re, d_im, frame_sym, pol) for pol in "xy"}, frame_sym)
        for q, pol in enumerate("xy"):
            e_re, e_im = rotate_taps(*fitted[pol], word)
            entry = 2 * p + q
            h_re[:, entry], h_im[:, entry] = response(e_re, e_im)
    return h_re, h_im


def _normalize(value, top):
    shift = 13 - top
    return np.where(shift >= 0, value << np.maximum(shift, 0), value >> np.maximum(-shift, 0))


def fold_weights(h_re, h_im):
    """Weights c and c' of the fold pairs k = 64..127 and k + 64 from the power of H."""
    power = np.sum(h_re * h_re + h_im * h_im, axis=1)
    low = power[FOLD_LOW]
    total = low + power[FOLD_LOW + 64]
    top = fixed.leading_one(total)
    zero = total == 0
    x = np.where(zero, 8192, _normalize(total, top))
    z = np.where(zero, 0, _normalize(low, top))
    c = np.minimum(fixed.rnd(z * cdiv.recip(x), 15), 4096)
    return c, 4096 - c, zero


def timing_index(advance):
    """Table index j(k) of every bin for the difference of two timing phase reports of rk_tr."""
    d = ((int(advance) + (1 << 19)) & ((1 << 20) - 1)) - (1 << 19)
    d = max(-PHASE_LIMIT, min(PHASE_LIMIT, d))
    step = int(fixed.rnd(d * TURN_STEP, 16))
    return fixed.rnd(_NU * step, 14) % 1024


def timing_turn(w_re, w_im, index):
    """Weights (256,) of one entry turned forward by the table index of each bin."""
    quarter = index >> 8
    c = cpr.ROT_C[index & 255]
    s = cpr.ROT_S[index & 255]
    v_re = fixed.as_int(w_re)
    v_im = fixed.as_int(w_im)
    for turn in range(1, 4):
        turned = quarter >= turn
        v_re, v_im = np.where(turned, neg14(v_im), v_re), np.where(turned, v_re, v_im)
    return fixed.rsat(v_re * c - v_im * s, 12, 14), fixed.rsat(v_re * s + v_im * c, 12, 14)


def new_weights(h_re, h_im, previous_re, previous_im, advance=None):
    """Training-derived weights (re, im), (4, 256), and the singular flag of every bin.

    ``previous_*``: the active weights (4, 256), kept where the table of the
    page keeps them. ``advance``: the difference of the timing phase reports
    of the swap and the training, which turns every weight that the combination
    forms (None leaves them as they are).
    """
    inv_re, inv_im, flag = cdiv.invert(h_re, h_im)
    out_re = fixed.as_int(previous_re).T.copy()
    out_im = fixed.as_int(previous_im).T.copy()

    # Take the unfolded bins that are not flagged
    take = UNFOLDED[~flag[UNFOLDED]]
    out_re[take] = inv_re[take]
    out_im[take] = inv_im[take]
    formed = np.zeros(256, dtype=bool)
    formed[take] = True

    # Combine the fold pairs
    c, c_pair, zero = fold_weights(h_re, h_im)
    for index, k in enumerate(FOLD_LOW):
        pair = k + 64
        if zero[index] or (flag[k] and flag[pair]):
            continue
        formed[k] = formed[pair] = True
        if flag[k]:
            out_re[k], out_im[k] = 0, 0
            out_re[pair], out_im[pair] = inv_re[pair], inv_im[pair]
        elif flag[pair]:
            out_re[k], out_im[k] = inv_re[k], inv_im[k]
            out_re[pair], out_im[pair] = 0, 0
        else:
            for bin_index, weight in ((k, c[index]), (pair, c_pair[index])):
                out_re[bin_index] = fixed.rsat(int(weight) * inv_re[bin_index], 12, 14)
                out_im[bin_index] = fixed.rsat(int(weight) * inv_im[bin_index], 12, 14)

    # Turn the formed weights by the timing advance since the training
    if advance is not None:
        index = timing_index(advance)
        for entry in range(4):
            turned_re, turned_im = timing_turn(out_re[:, entry], out_im[:, entry], index)
            out_re[formed, entry] = turned_re[formed]
            out_im[formed, entry] = turned_im[formed]
    return out_re.T.copy(), out_im.T.copy(), flag


def apply_check(w_re, w_im, h_re, h_im):
    """Largest deviation from identity of W H per unfolded bin and folded pair, in units of 2^-12."""
    w = (fixed.as_int(w_re) + 1j * fixed.as_int(w_im)).T.reshape(256, 2, 2) / 4096.0
    h = (fixed.as_int(h_re) + 1j * fixed.as_int(h_im)).reshape(256, 2, 2) / 4096.0
    products = w @ h
    folded = products[FOLD_LOW] + products[FOLD_LOW + 64]
    unfolded = products[UNFOLDED]
    eye = np.eye(2)
    return (np.max(np.abs(unfolded - eye), axis=(1, 2)) * 4096, np.max(np.abs(folded - eye), axis=(1, 2)) * 4096)

