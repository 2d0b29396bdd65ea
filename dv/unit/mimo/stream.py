"""Spectra for the rk_mimo unit test."""

import numpy as np

QPSK = 572
QAM16_LEVELS = (-768, -256, 256, 768)


def place(f192):
    """Put 192 inverse bins into 256 CD bins so that the fold returns them."""
    out = np.zeros(f192.shape[:-1] + (256,), dtype=complex)
    out[..., 0:96] = f192[..., 0:96]
    out[..., 160:256] = f192[..., 96:192]
    return out


def spectrum_for(time_x, time_y, gain=12.0):
    """CD bins (x_re, x_im, y_re, y_im) whose identity-weight inverse gives the time blocks."""
    fx = place(np.fft.fft(time_x) / gain)
    fy = place(np.fft.fft(time_y) / gain)
    parts = [fx.real, fx.imag, fy.real, fy.imag]
    return [np.clip(np.round(p), -8192, 8191).astype(np.int64) for p in parts]


def jones(theta, phi):
    """Unitary polarization rotation."""
    c, s = np.cos(theta), np.sin(theta)
    return np.array([[c, -s * np.exp(-1j * phi)], [s * np.exp(1j * phi), c]])


def rotated_qpsk(rng, matrix, noise=0.0):
    """192-point time blocks of a rotated DP-QPSK stream."""
    sx = QPSK * (rng.choice([-1, 1], 192) + 1j * rng.choice([-1, 1], 192))
    sy = QPSK * (rng.choice([-1, 1], 192) + 1j * rng.choice([-1, 1], 192))
    tx = matrix[0, 0] * sx + matrix[0, 1] * sy
    ty = matrix[1, 0] * sx + matrix[1, 1] * sy
    if noise:
        tx = tx + noise * (rng.normal(size=192) + 1j * rng.normal(size=192))
        ty = ty + noise * (rng.normal(size=192) + 1j * rng.normal(size=192))
    return tx, ty


def rotated_16qam(rng, matrix, noise=0.0):
    """192-point time blocks of a rotated DP-16QAM stream at the same power as DP-QPSK."""
    sx = rng.choice(QAM16_LEVELS, 192) + 1j * rng.choice(QAM16_LEVELS, 192)
    sy = rng.choice(QAM16_LEVELS, 192) + 1j * rng.choice(QAM16_LEVELS, 192)
    tx = matrix[0, 0] * sx + matrix[0, 1] * sy
    ty = matrix[1, 0] * sx + matrix[1, 1] * sy
    if noise:
        tx = tx + noise * (rng.normal(size=192) + 1j * rng.normal(size=192))
        ty = ty + noise * (rng.normal(size=192) + 1j * rng.normal(size=192))
    return tx, ty


def tone(bin192, amplitude):
    """Complex tone at inverse bin ``bin192`` as time blocks in both polarizations."""
    n = np.arange(192)
    tx = amplitude * np.exp(2j * np.pi * bin192 * n / 192)
    return tx, 0.5 * tx


def random_spectrum(rng, rms=572.0):
    """Gaussian CD bins at the nominal level."""
    return [np.clip(np.round(rng.normal(0, rms, 256)), -8192, 8191).astype(np.int64)
            for _ in range(4)]
