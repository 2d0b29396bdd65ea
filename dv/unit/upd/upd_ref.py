"""Floating-point reference and static channel for the rk_upd unit test."""

import numpy as np

SYMBOL_LEVEL = 572
BLOCK_SYMBOLS = 120
KEEP_FIRST = 36
FWD_POINTS = 256
INV_POINTS = 192
NEW_SAMPLES = 160
CMA_RADIUS = 654368
QAM_RADIUS = 865075
KEPT_LAGS = list(range(0, 7)) + list(range(250, 256))


def error_bin(k):
    """Error bin m(k) that rk_mimo's fold maps bin k onto."""
    k = np.asarray(k)
    return np.where(k < 128, k, k - 64)


def make_channel(blocks, seed, angle, phase, dgd, qam16=False):
    """Cut a static-channel QPSK or 16QAM stream into CD spectra.

    Returns (spec_x, spec_y), integer arrays of shape (blocks, 256), the
    spectrum of every overlap-save window at the nominal level.
    """
    rng = np.random.default_rng(seed)
    symbols = BLOCK_SYMBOLS * (blocks + 4)
    if qam16:
        levels = np.array([-768, -256, 256, 768])
        data = levels[rng.integers(0, 4, (2, 2, symbols))]
    else:
        data = SYMBOL_LEVEL * (1 - 2 * rng.integers(0, 2, (2, 2, symbols)))
    tx = data[:, 0] + 1j * data[:, 1]

    # Resample to 4/3 samples per symbol by zero padding the spectrum
    samples = symbols * 4 // 3
    spectrum = np.fft.fft(tx, axis=1)
    padded = np.zeros((2, samples), complex)
    half = symbols // 2
    padded[:, :half] = spectrum[:, :half]
    padded[:, samples - (symbols - half):] = spectrum[:, half:]
    freq = np.fft.fftfreq(samples)

    # Apply rotation, differential group delay and rotation back
    cos_a, sin_a = np.cos(angle), np.sin(angle)
    rotate = np.array([[cos_a, -sin_a * np.exp(1j * phase)],
                       [sin_a * np.exp(-1j * phase), cos_a]])
    delay = np.exp(1j * np.pi * freq * dgd)
    mixed = rotate @ padded
    mixed = np.stack([mixed[0] * delay, mixed[1] / delay])
    rx = np.fft.ifft(mixed, axis=1) * samples / symbols

    spec = np.zeros((2, blocks, FWD_POINTS), complex)
    for block in range(blocks):
        start = NEW_SAMPLES * block
        window = rx[:, start:start + FWD_POINTS]
        spec[:, block] = np.fft.fft(window, axis=1) / 16
    spec_int = np.round(spec.real) + 1j * np.round(spec.imag)
    spec_int.real = np.clip(spec_int.real, -8192, 8191)
    spec_int.imag = np.clip(spec_int.imag, -8192, 8191)
    return spec_int[0], spec_int[1]


def equalize(weights, spec_x, spec_y):
    """Float butterfly, fold, inverse 192 and discard of one block.

    weights: complex (4, 256) in units of 1.0. Returns the kept symbols
    (2, 120) before rounding.
    """
    u_x = weights[0] * spec_x + weights[1] * spec_y
    u_y = weights[2] * spec_x + weights[3] * spec_y
    out = []
    for u in (u_x, u_y):
        folded = np.zeros(INV_POINTS, complex)
        folded[:128] += u[:128]
        folded[64:] += u[128:]
        time = np.fft.ifft(folded) * INV_POINTS / 16
        out.append(time[KEEP_FIRST:KEEP_FIRST + BLOCK_SYMBOLS])
    return np.array(out)


def ring_constant(power, qam16, radius=False):
    if qam16 and radius:
        rings = np.array([131072.0, 655360.0, 1179648.0])
        return rings[np.argmin(np.abs(power[..., None] - rings), axis=-1)]
    return np.full_like(power, QAM_RADIUS if qam16 else CMA_RADIUS)


def clip14(value):
    """Clamp both parts to the 14-bit word, where the hardware saturates."""
    return np.clip(value.real, -8192, 8191) + 1j * np.clip(value.imag, -8192, 8191)


def gradient(spec_x, spec_y, z, trk, qam16, radius=False):
    """Projected gradient P of the four entries, float, shape (4, 256).

    z: tracker output (2, 120) complex integers; trk: (4,) complex tracker
    matrix in units of 4096 (xx xy yx yy).
    """
    power = z.real ** 2 + z.imag ** 2
    d = np.clip((power - ring_constant(power, qam16, radius)) / 256, -8192, 8191)
    # The 16QAM error is halved against the tracker's, and the step shift is one less
    e = z * d / (2048 if qam16 else 1024)
    e = clip14(e)
    r = np.asarray(trk) / 4096
    e_in_x = np.conj(r[0]) * e[0] + np.conj(r[2]) * e[1]
    e_in_y = np.conj(r[1]) * e[0] + np.conj(r[3]) * e[1]
    m = error_bin(np.arange(FWD_POINTS))
    spectra = (spec_x, spec_y)
    errors = []
    for e_in in (e_in_x, e_in_y):
        frame = np.zeros(INV_POINTS, complex)
        frame[KEEP_FIRST:KEEP_FIRST + BLOCK_SYMBOLS] = e_in
        errors.append(clip14(np.fft.fft(clip14(frame)) / 4))
    out = np.zeros((4, FWD_POINTS), complex)
    for entry in range(4):
        err = errors[entry // 2][m]
        spec = spectra[entry % 2]
        grad = clip14(err * np.conj(spec) / 512)
        taps = clip14(np.fft.ifft(grad) * FWD_POINTS / 64)
        masked = np.zeros(FWD_POINTS, complex)
        masked[KEPT_LAGS] = taps[KEPT_LAGS]
        out[entry] = clip14(np.fft.fft(masked))
    return out


def update(weights_int, projected, mu):
    """Float weight update in LSB, before rounding."""
    return weights_int - projected / 2.0 ** mu


def cma_cost(z):
    """Mean |p - K| / K of a block of tracker outputs, QPSK."""
    power = z.real ** 2 + z.imag ** 2
    return float(np.mean(np.abs(power - CMA_RADIUS)) / CMA_RADIUS)
