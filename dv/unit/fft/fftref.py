"""Floating-point evaluation of the transform steps, for bounds and overflow."""
import numpy as np

WORD_MAX = 8191
TWIDDLE_ERR = 1.6e-4
C3_ERR = 5.9e-5
D_MAX = 23170
HALF = 0.71


def shifts(scale):
    return [(scale >> (2 * i)) & 3 for i in range(4)]


def dft(x, axis, inverse):
    # Unnormalized DFT along one axis
    if inverse:
        return np.fft.ifft(x, axis=axis) * x.shape[axis]
    return np.fft.fft(x, axis=axis)


def peak(x):
    return max(np.max(np.abs(x.real)), np.max(np.abs(x.imag)))


class Steps:
    """Walks the steps, keeping the error bound and the rounding-point peaks."""

    def __init__(self):
        self.err = 0.0
        self.points = []

    def stage(self, value, radix, shift, extra=0.0):
        self.err = (radix * self.err + extra) / 2 ** shift + (HALF if shift or extra else 0.0)
        self.points.append((peak(value), self.err))

    def twiddle(self, before, after):
        amp = np.max(np.abs(before))
        self.err = (1 + TWIDDLE_ERR) * self.err + TWIDDLE_ERR * amp + HALF
        self.points.append((peak(after), self.err))

    def verdict(self):
        must = any(p > WORD_MAX + 1 + e for p, e in self.points)
        safe = all(p < WORD_MAX - e for p, e in self.points)
        return must, safe


def fwd256(x, scale):
    s = shifts(scale)
    steps = Steps()
    w256 = np.exp(-2j * np.pi * np.arange(256) / 256)
    # stage 0 over n2, rows k2, columns n1
    a = dft(x.reshape(4, 64), 0, False) / 2 ** s[0]
    steps.stage(a, 4, s[0])
    n1 = np.arange(64)
    t = a * w256[(np.outer(np.arange(4), n1)) % 256]
    steps.twiddle(a, t)
    # stage 1 over r with n1 = q + 16 r
    b = dft(t.reshape(4, 4, 16), 1, False) / 2 ** s[1]
    steps.stage(b, 4, s[1])
    q = np.arange(16)
    tb = b * w256[(4 * np.outer(np.arange(4), q)) % 256][None, :, :]
    steps.twiddle(b, tb)
    # stage 2 over f with q = e + 4 f, axes [k2][c][f][e]
    v = dft(tb.reshape(4, 4, 4, 4), 2, False) / 2 ** s[2]
    steps.stage(v, 4, s[2])
    eg = 16 * np.outer(np.arange(4), np.arange(4))  # [g][e]
    tv = v * w256[eg % 256][None, None, :, :]
    steps.twiddle(v, tv)
    # stage 3 over e, axes [k2][c][g][h]
    z = dft(tv, 3, False) / 2 ** s[3]
    steps.stage(z, 4, s[3])
    out = np.zeros(256, complex)
    for k2 in range(4):
        for c in range(4):
            for g in range(4):
                for h in range(4):
                    out[k2 + 4 * (c + 4 * g + 16 * h)] = z[k2, c, g, h]
    return out, steps


def inv192(X, scale):
    s = shifts(scale)
    steps = Steps()
    w192i = np.exp(2j * np.pi * np.arange(192) / 192)
    sets = X.reshape(48, 4).T  # [k2][k1]
    # stage 0 radix-3 over q with k1 = p + 16 q, axes [k2][q][p]
    a = dft(sets.reshape(4, 3, 16), 1, True) / 2 ** s[0]
    steps.stage(a, 3, s[0], C3_ERR * D_MAX)
    rp = 4 * np.outer(np.arange(3), np.arange(16))
    ta = a * w192i[rp % 192][None, :, :]
    steps.twiddle(a, ta)
    # stage 1 over f with p = e + 4 f, axes [k2][r][f][e]
    b = dft(ta.reshape(4, 3, 4, 4), 2, True) / 2 ** s[1]
    steps.stage(b, 4, s[1])
    ge = 12 * np.outer(np.arange(4), np.arange(4))  # [g][e]
    tb = b * w192i[ge % 192][None, None, :, :]
    steps.twiddle(b, tb)
    # stage 2 over e, axes [k2][r][g][h]
    z = dft(tb, 3, True) / 2 ** s[2]
    steps.stage(z, 4, s[2])
    zn = np.zeros((4, 48), complex)
    for r in range(3):
        for g in range(4):
            for h in range(4):
                zn[:, r + 3 * g + 12 * h] = z[:, r, g, h]
    tz = zn * w192i[np.outer(np.arange(4), np.arange(48)) % 192]
    steps.twiddle(zn, tz)
    y = dft(tz, 0, True) / 2 ** s[3]
    steps.stage(y, 4, s[3])
    return y.reshape(192), steps
