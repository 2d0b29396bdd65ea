"""H estimation reference in NumPy"""

import os
import re
import sys

import numpy as np

ROOT = os.path.abspath(os.path.join(os.path.dirname(__file__), "..", "..", ".."))
sys.path.insert(0, os.path.join(ROOT, "dv", "model"))
from rk_model import cdiv  # noqa: E402

LEVEL = 572
SPAN = 6
ROT_AMPLITUDE = 5866
RAMP_AMPLITUDE = 2860
SYMBOL_RATE = 64e9


def rnd(value, shift):
    value = np.asarray(value, dtype=np.int64)
    return (value + (1 << (shift - 1))) >> shift


def sat(value, width):
    limit = 1 << (width - 1)
    return np.clip(np.asarray(value, dtype=np.int64), -limit, limit - 1)


def training(pol):
    # Read the training bits from the frame table
    text = open(os.path.join(ROOT, "rtl", "rk_frame_tab.vh")).read()
    word = int(re.search(rf"RK_TRAIN_{pol.upper()} 480'h([0-9a-f]+)", text).group(1), 16)
    bits = [(word >> n) & 1 for n in range(480)]
    return np.array([(1 - 2 * bits[2 * n]) + 1j * (1 - 2 * bits[2 * n + 1])
                     for n in range(240)])


def rot_table():
    angle = 2 * np.pi * np.arange(1024) / 1024
    return (np.floor(ROT_AMPLITUDE * np.cos(angle) + 0.5).astype(np.int64),
            np.floor(ROT_AMPLITUDE * np.sin(angle) + 0.5).astype(np.int64))


def ramp_table():
    nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
    out = []
    for phi in range(3):
        angle = 2 * np.pi * nu * phi / 768
        out.append((np.floor(RAMP_AMPLITUDE * np.cos(angle) + 0.5).astype(np.int64),
                    np.floor(RAMP_AMPLITUDE * np.sin(angle) + 0.5).astype(np.int64)))
    return out


class Channel:
    """Band-limited 2x2 channel: pulse, rotation, DGD and residual dispersion."""

    def __init__(self, theta=0.5, dgd=0.5, dispersion=0.8, beta=0.3, offset_hz=0.0):
        self.theta = theta
        self.dgd = dgd
        self.dispersion = dispersion
        self.beta = beta
        self.offset = offset_hz / SYMBOL_RATE

    def pulse(self, f):
        a = np.abs(f)
        low, high = (1 - self.beta) / 2, (1 + self.beta) / 2
        out = np.where(a <= low, 1.0, 0.0)
        edge = (a > low) & (a <= high)
        return np.where(edge, 0.5 * (1 + np.cos(np.pi / self.beta * (a - low))), out)

    def response(self, f):
        """2x2 response at f cycles per symbol, unit gain in the pass band."""
        c, s = np.cos(self.theta), np.sin(self.theta)
        rotation = np.array([[c, -s], [s, c]])
        delay = np.exp(-1j * np.pi * f * self.dgd)
        common = np.exp(1j * 2 * np.pi * self.dispersion * f ** 2) * self.pulse(f)
        out = np.zeros((len(f), 2, 2), complex)
        for p in range(2):
            for q in range(2):
                diag = (delay, np.conj(delay))[q]
                out[:, p, q] = rotation[p, q] * diag * common
        return out

    def true_h(self):
        """Response that rk_mimo must invert on the 256 bins (shifted by the offset)."""
        nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
        return self.response(nu * 4 / (3 * 256) - self.offset)


def make_spectra(channel, frame_sym, ref_block, blocks, seed=1):
    """CD spectra (blocks, 2 pols, 256 bins) of a stream with one training.

    Block u covers interpolants 160u - 48 to 160u + 207 and symbol i of block
    u sits at interpolant 160u + 4i/3.
    """
    rng = np.random.default_rng(seed)
    symbols = blocks * 120 + 240
    data = (rng.choice([-1, 1], (2, symbols)) + 1j * rng.choice([-1, 1], (2, symbols)))
    start = ref_block * 120 + frame_sym + 120
    for pol, name in enumerate("xy"):
        data[pol, start:start + 240] = training(name)
    data *= LEVEL

    # Build the interpolant stream in the frequency domain
    points = symbols * 4 // 3
    freq = np.fft.fftfreq(points) * 4 / 3
    spectrum = np.fft.fft(data, axis=1)
    index = np.round(freq * symbols).astype(int) % symbols
    response = channel.response(freq - channel.offset)
    shifted = spectrum[:, (index - int(round(channel.offset * symbols))) % symbols]
    stream = np.einsum("fpq,qf->pf", response, shifted)
    stream = np.fft.ifft(stream, axis=1) * points / symbols
    carrier = np.exp(2j * np.pi * channel.offset * 0.75 * np.arange(points))
    stream = stream * 0 + np.fft.ifft(np.einsum("fpq,qf->pf", channel.response(freq),
                                                  spectrum[:, index]), axis=1) * points / symbols
    stream = stream * carrier

    # Cut windows and transform them as rk_cdc would after ideal CD removal
    origin = 160
    out_re = np.zeros((blocks, 2, 256), np.int64)
    out_im = np.zeros((blocks, 2, 256), np.int64)
    for block in range(blocks):
        first = origin + 160 * block - 48
        window = stream[:, first:first + 256]
        spec = np.fft.fft(window, axis=1) / 16
        out_re[block] = sat(np.floor(spec.real + 0.5), 14)
        out_im[block] = sat(np.floor(spec.imag + 0.5), 14)
    return out_re, out_im


def fwd256(re, im, shift):
    """Forward transform with one final rounding (reference, not bit-exact)."""
    spec = np.fft.fft(np.asarray(re) + 1j * np.asarray(im), axis=-1) / (1 << shift)
    return sat(np.floor(spec.real + 0.5), 14), sat(np.floor(spec.imag + 0.5), 14)


FIT_SPAN = 4


def fit_matrix(frame_sym):
    """160 times the inverse of A^H A, where A maps the taps of lags -4 to 4 of both trainings
    and all three phases onto the 492 samples of the stream."""
    train = [training("x"), training("y")]
    sigma = frame_sym + np.arange(240)
    phase = sigma % 3
    base = 4 * (sigma // 3) + phase
    lags = range(-FIT_SPAN, FIT_SPAN + 1)
    columns = []
    for q in range(2):
        for phi in range(3):
            for lag in lags:
                column = np.zeros(492 + 8, complex)
                pick = phase == phi
                column[base[pick] + lag + SPAN] = train[q][pick]
                columns.append(column)
    a = np.array(columns).T
    return 160 * np.linalg.inv(a.conj().T @ a)


def estimate(spec_re, spec_im, frame_sym, word):
    """H(k) as (256, 4) re and im words (xx xy yx yy) from three CD spectra."""
    rot_re, rot_im = rot_table()

    # Return the three blocks to time (conjugate, forward, conjugate)
    stream = np.zeros((2, 492), complex)
    for p in range(2):
        windows = []
        for q in range(3):
            g_re, g_im = fwd256(spec_re[q, p], sat(-spec_im[q, p], 14), 4)
            windows.append((g_re, sat(-g_im, 14)))
        for j in range(-SPAN, 486):
            q = 0 if j < 160 else (1 if j < 320 else 2)
            m = 48 + j - 160 * q
            stream[p, j + SPAN] = windows[q][0][m] + 1j * windows[q][1][m]
    v_re = stream.real.astype(np.int64)
    v_im = stream.imag.astype(np.int64)

    # Derotate by the frequency word
    j = np.arange(-SPAN, 486)
    iota = rnd(3 * word * j, 15) % 1024
    d_re = sat(rnd(v_re * rot_re[iota] + v_im * rot_im[iota], 12), 14)
    d_im = sat(rnd(v_im * rot_re[iota] - v_re * rot_im[iota], 12), 14)

    # Correlate with the training on the 4/3 grid
    train = [training("x"), training("y")]
    sigma = frame_sym + np.arange(240)
    phase = sigma % 3
    base = 4 * (sigma // 3) + phase
    ramps = ramp_table()
    h = np.zeros((256, 4), complex)
    fit = fit_matrix(frame_sym)
    for p in range(2):
        # Correlate both trainings, then solve for the taps of lags -4 to 4
        taps = np.zeros((2, 3, 2 * SPAN + 1), complex)
        for q in range(2):
            for phi in range(3):
                pick = phase == phi
                for lag in range(-SPAN, SPAN + 1):
                    idx = base[pick] + lag + SPAN
                    t_re = train[q][pick].real.astype(np.int64)
                    t_im = train[q][pick].imag.astype(np.int64)
                    c_re = np.sum(d_re[p, idx] * t_re + d_im[p, idx] * t_im)
                    c_im = np.sum(d_im[p, idx] * t_re - d_re[p, idx] * t_im)
                    taps[q, phi, lag + SPAN] = sat(rnd(c_re, 7), 14) + 1j * sat(rnd(c_im, 7), 14)
        inner = taps[:, :, SPAN - FIT_SPAN:SPAN + FIT_SPAN + 1].ravel()
        solved = (fit @ inner).reshape(2, 3, 2 * FIT_SPAN + 1)
        solved = sat(np.floor(solved.real + 0.5), 14) + 1j * sat(np.floor(solved.imag + 0.5), 14)

        for q in range(2):
            total_re = np.zeros(256, np.int64)
            total_im = np.zeros(256, np.int64)
            for phi in range(3):
                taps_re = np.zeros(256, np.int64)
                taps_im = np.zeros(256, np.int64)
                for lag in range(-FIT_SPAN, FIT_SPAN + 1):
                    c_re = int(solved[q, phi, lag + FIT_SPAN].real)
                    c_im = int(solved[q, phi, lag + FIT_SPAN].imag)
                    kappa = rnd(word * (3 * lag - phi), 15) % 1024
                    taps_re[lag % 256] = sat(rnd(c_re * rot_re[kappa] - c_im * rot_im[kappa], 12), 14)
                    taps_im[lag % 256] = sat(rnd(c_re * rot_im[kappa] + c_im * rot_re[kappa], 12), 14)
                f_re, f_im = fwd256(taps_re, taps_im, 0)
                r_re, r_im = ramps[phi]
                total_re += f_re * r_re - f_im * r_im
                total_im += f_re * r_im + f_im * r_re
            h[:, 2 * p + q] = sat(rnd(total_re, 12), 14) + 1j * sat(rnd(total_im, 12), 14)
    return h.real.astype(np.int64), h.imag.astype(np.int64)


def combine(h_re, h_im, previous_re, previous_im):
    """Weights (256, 4) from H by rk_cdiv, the fold pairs and the flags."""
    inv_re, inv_im, singular = cdiv.invert(h_re, h_im)
    w_re = previous_re.copy()
    w_im = previous_im.copy()

    # Unfolded bins
    for k in list(range(64)) + list(range(192, 256)):
        if not singular[k]:
            w_re[k], w_im[k] = inv_re[k], inv_im[k]

    # Fold pairs
    power = np.sum(h_re * h_re + h_im * h_im, axis=1)
    for k in range(64, 128):
        partner = k + 64
        total = int(power[k] + power[partner])
        if total == 0 or (singular[k] and singular[partner]):
            continue
        if singular[k] or singular[partner]:
            weight = 0 if singular[k] else 4096
        else:
            top = total.bit_length() - 1
            x = total << (13 - top) if top < 13 else total >> (top - 13)
            z = int(power[k]) << (13 - top) if top < 13 else int(power[k]) >> (top - 13)
            y = int(cdiv.recip(np.array([x]))[0])
            weight = min(int(rnd(z * y, 15)), 4096)
        for bin_index, scale in ((k, weight), (partner, 4096 - weight)):
            w_re[bin_index] = sat(rnd(scale * inv_re[bin_index], 12), 14)
            w_im[bin_index] = sat(rnd(scale * inv_im[bin_index], 12), 14)
    return w_re, w_im, singular


def matrix(re, im):
    return (re + 1j * im).reshape(-1, 2, 2) / 4096.0


def identity_error(w_re, w_im, h_re, h_im, singular):
    """Largest entry error of W H against I over unfolded bins and folded sums."""
    w = matrix(w_re, w_im)
    h = matrix(h_re, h_im)
    product = np.einsum("kij,kjl->kil", w, h)
    worst = 0.0
    for k in list(range(64)) + list(range(192, 256)):
        if not singular[k]:
            worst = max(worst, np.abs(product[k] - np.eye(2)).max())
    for k in range(64, 128):
        if not (singular[k] and singular[k + 64]):
            worst = max(worst, np.abs(product[k] + product[k + 64] - np.eye(2)).max())
    return worst


def single_flag_pairs(singular):
    """Low bins k of the fold pairs in which exactly one of k and k + 64 is flagged."""
    low = np.arange(64, 128)
    return low[singular[low] != singular[low + 64]]


def folded_error(w_re, w_im, h_re, h_im, low):
    """Largest entry error of W(k) H(k) + W(k + 64) H(k + 64) against I over the pairs ``low``."""
    w = matrix(w_re, w_im)
    h = matrix(h_re, h_im)
    product = np.einsum("kij,kjl->kil", w, h)
    folded = product[low] + product[low + 64]
    return float(np.abs(folded - np.eye(2)).max())


def formed_bins(h_re, h_im):
    """Bins whose weight the combination forms, as against a previous weight that it keeps."""
    _, _, singular = cdiv.invert(h_re, h_im)
    power = np.sum(h_re * h_re + h_im * h_im, axis=1)
    formed = ~singular.copy()
    for k in range(64, 128):
        if power[k] + power[k + 64] == 0 or (singular[k] and singular[k + 64]):
            formed[k] = formed[k + 64] = False
        else:
            formed[k] = formed[k + 64] = True
    return formed


def turn_index(advance):
    """Table index of every bin for a difference of two timing phase reports."""
    d = int(advance) % (1 << 20)
    if d >= 1 << 19:
        d -= 1 << 20
    d = min(max(d, -4095), 4095)
    step = int(rnd(d * 1398101, 16))
    nu = np.array([k if k < 128 else k - 256 for k in range(256)])
    return rnd(nu * step, 14) % 1024


def turn(w_re, w_im, formed, advance):
    """Weights (256, 4) with every formed bin turned forward by its table index."""
    index = turn_index(advance)
    angle = 2 * np.pi * (index % 256) / 1024
    c = np.floor(4096 * np.cos(angle) + 0.5).astype(np.int64)
    s = np.floor(4096 * np.sin(angle) + 0.5).astype(np.int64)
    out_re = w_re.copy()
    out_im = w_im.copy()
    for k in np.flatnonzero(formed):
        for entry in range(4):
            re, im = int(w_re[k, entry]), int(w_im[k, entry])
            for _ in range(index[k] // 256):
                re, im = int(sat(-im, 14)), re
            out_re[k, entry] = sat(rnd(re * c[k] - im * s[k], 12), 14)
            out_im[k, entry] = sat(rnd(re * s[k] + im * c[k], 12), 14)
    return out_re, out_im


def unturn(w_re, w_im, advance):
    """Weights (256, 4) as complex values with the turn of every bin taken out again."""
    index = turn_index(advance)
    return (w_re + 1j * w_im) * np.exp(-2j * np.pi * index / 1024)[:, None]
