"""Equalizer model (rk_mimo)"""

import numpy as np

from . import cdiv, fft, fixed

BINS = 256
INV_BINS = 192
KEEP_FIRST = 36
SYMBOLS = 120
ENTRIES = 4
XX, XY, YX, YY = range(4)
ONE = 4096
TRK_ONE = 1 << 18
TRK_W = 20
EP_TRK = 16
RATE_W = 24
RATE_SHIFT = 8
GRAM_ONE = 1 << 24
GRAM_SHIFT = 10
GRAM_W = 14
LEAK_SHIFT = 17
LOOPS = ("first", "second")
PRESET_STORE = 64
PRESET_AHEAD = 64
PRESET_BACK = 4
PRESET_RATE_BACK = 20
PRESET_POWER_LOW = 1 << 24
PRESET_POWER_HIGH = 1 << 26
PRESET_SHIFT = 6
PRESET_RATE_SHIFT = 12
LOCK_BLOCKS = 16
LATENCY = {"fft_in": {1: 6, 4: 6}, "t": {1: 26, 4: 32}, "m": {1: 31, 4: 37}}

RADIUS_QPSK = 654368
RADIUS_16QAM = 865075

# The lock rule of 16QAM measures the distance to the nearest ring, 2, 10 and 18 A^2 with A = 256
RING_16QAM = (131072, 655360, 1179648)
RING_EDGES = (393216, 917504)


def identity_weights():
    """Weights (re, im) of shape (4, 256) with xx = yy = 1.0."""
    re = np.zeros((ENTRIES, BINS), dtype=np.int64)
    re[XX] = ONE
    re[YY] = ONE
    return re, np.zeros((ENTRIES, BINS), dtype=np.int64)


def butterfly(x_re, x_im, y_re, y_im, w_re, w_im):
    """Per-bin 2x2 butterfly.

    ``x_*``/``y_*``: CD spectrum bins (..., 256). ``w_re``/``w_im``: weights
    (4, 256) or (..., 4, 256) with entries xx xy yx yy. Returns
    (ux_re, ux_im, uy_re, uy_im), 14-bit, (..., 256).
    """
    x_re, x_im, y_re, y_im = (fixed.as_int(v) for v in (x_re, x_im, y_re, y_im))
    w_re = fixed.as_int(w_re)
    w_im = fixed.as_int(w_im)

    def row(first, second):
        a_re, a_im = w_re[..., first, :], w_im[..., first, :]
        b_re, b_im = w_re[..., second, :], w_im[..., second, :]
        out_re = a_re * x_re - a_im * x_im + b_re * y_re - b_im * y_im
        out_im = a_re * x_im + a_im * x_re + b_re * y_im + b_im * y_re
        return fixed.rsat(out_re, 12, 14), fixed.rsat(out_im, 12, 14)

    ux_re, ux_im = row(XX, XY)
    uy_re, uy_im = row(YX, YY)
    return ux_re, ux_im, uy_re, uy_im


def fold(u_re, u_im):
    """Fold 256 butterfly outputs (..., 256) onto 192 inverse bins (..., 192)."""
    u_re = fixed.as_int(u_re)
    u_im = fixed.as_int(u_im)

    def one(u):
        return np.concatenate([u[..., 0:64],
                               fixed.sat(u[..., 64:128] + u[..., 128:192], 14),
                               u[..., 192:256]], axis=-1)

    return one(u_re), one(u_im)


def inverse_keep(f_re, f_im, scale=fft.DEFAULT_SCALE):
    """Inverse 192-point transform and discard: returns (t_re, t_im), 12-bit (..., 120)."""
    v_re, v_im, _ = fft.inv192(f_re, f_im, scale)
    keep = slice(KEEP_FIRST, KEEP_FIRST + SYMBOLS)
    return fixed.sat(v_re[..., keep], 12), fixed.sat(v_im[..., keep], 12)


def equalize(x_re, x_im, y_re, y_im, w_re, w_im, scale=fft.DEFAULT_SCALE):
    """Butterfly, fold, inverse transform and discard of CD spectra.

    Returns (tx_re, tx_im, ty_re, ty_im): the tracker input symbols, 12-bit,
    (..., 120) each.
    """
    ux_re, ux_im, uy_re, uy_im = butterfly(x_re, x_im, y_re, y_im, w_re, w_im)

    # Transform both polarizations in one call
    f_re, f_im = fold(np.stack([ux_re, uy_re]), np.stack([ux_im, uy_im]))
    if np.ndim(scale) > 0:
        scale = np.stack([scale, scale])
    t_re, t_im = inverse_keep(f_re, f_im, scale)
    return t_re[0], t_im[0], t_re[1], t_im[1]


def trk_identity():
    """Tracker accumulator at identity: (re, im) of shape (4,), 18 fraction bits."""
    re = np.zeros(ENTRIES, dtype=np.int64)
    re[XX] = TRK_ONE
    re[YY] = TRK_ONE
    return re, np.zeros(ENTRIES, dtype=np.int64)


def trk_matrix(a_re, a_im):
    """Applied tracker matrix R = sat_14(rnd_6(A)), (re, im) of shape (4,)."""
    return fixed.rsat(a_re, 6, 14), fixed.rsat(a_im, 6, 14)


def trk_apply(r_re, r_im, tx_re, tx_im, ty_re, ty_im):
    """Tracker output (zx_re, zx_im, zy_re, zy_im), 12-bit, from matrix R and inputs t."""
    def row(first, second):
        out_re = (r_re[first] * tx_re - r_im[first] * tx_im
                  + r_re[second] * ty_re - r_im[second] * ty_im)
        out_im = (r_re[first] * tx_im + r_im[first] * tx_re
                  + r_re[second] * ty_im + r_im[second] * ty_re)
        return fixed.rsat(out_re, 12, 12), fixed.rsat(out_im, 12, 12)

    zx_re, zx_im = row(XX, XY)
    zy_re, zy_im = row(YX, YY)
    return zx_re, zx_im, zy_re, zy_im


def blind_error(z_re, z_im, qam16):
    """Constant-modulus error of tracker outputs: returns (d, e_re, e_im), 14-bit each."""
    z_re = fixed.as_int(z_re)
    z_im = fixed.as_int(z_im)
    radius = RADIUS_16QAM if qam16 else RADIUS_QPSK
    d = fixed.rsat(z_re * z_re + z_im * z_im - radius, 8, 14)
    return d, fixed.rsat(z_re * d, 10, 14), fixed.rsat(z_im * d, 10, 14)


def trk_gradient(ex_re, ex_im, ey_re, ey_im, tx_re, tx_im, ty_re, ty_im):
    """Exact gradient sums (re, im) of shape (4,) over the symbols of a block."""
    errors = {0: (ex_re, ex_im), 1: (ey_re, ey_im)}
    inputs = {0: (tx_re, tx_im), 1: (ty_re, ty_im)}
    g_re = np.zeros(ENTRIES, dtype=np.int64)
    g_im = np.zeros(ENTRIES, dtype=np.int64)
    for entry, (row, col) in enumerate(((0, 0), (0, 1), (1, 0), (1, 1))):
        e_re, e_im = (fixed.as_int(v) for v in errors[row])
        t_re, t_im = (fixed.as_int(v) for v in inputs[col])
        g_re[entry] = np.sum(e_re * t_re + e_im * t_im)
        g_im[entry] = np.sum(e_im * t_re - e_re * t_im)
    return g_re, g_im


def lock_error(z_re, z_im, qam16):
    """Error d of the lock window, 14-bit: the blind error in QPSK, the distance to the nearest ring in 16QAM."""
    z_re = fixed.as_int(z_re)
    z_im = fixed.as_int(z_im)
    power = z_re * z_re + z_im * z_im
    if not qam16:
        return fixed.rsat(power - RADIUS_QPSK, 8, 14)
    ring = np.where(power < RING_EDGES[0], RING_16QAM[0],
                    np.where(power < RING_EDGES[1], RING_16QAM[1], RING_16QAM[2]))
    return fixed.rsat(power - ring, 8, 14)


def skew_sums(ex_re, ex_im, ey_re, ey_im, zx_re, zx_im, zy_re, zy_im):
    """Exact sums (p, q, a, b) of the skew-Hermitian part of C = sum(e z^H) over a block.

    C - C^H = [[2jp, a + jb], [-a + jb, 2jq]].
    """
    ex_re, ex_im, ey_re, ey_im, zx_re, zx_im, zy_re, zy_im = (
        fixed.as_int(v) for v in (ex_re, ex_im, ey_re, ey_im, zx_re, zx_im, zy_re, zy_im))
    p = int(np.sum(ex_im * zx_re - ex_re * zx_im))
    q = int(np.sum(ey_im * zy_re - ey_re * zy_im))
    a = int(np.sum(ex_re * zy_re + ex_im * zy_im - ey_re * zx_re - ey_im * zx_im))
    b = int(np.sum(ex_im * zy_re - ex_re * zy_im + ey_im * zx_re - ey_re * zx_im))
    return p, q, a, b


def skew_step(p, q, a, b, trk_shift):
    """Rounded skew values (P, Q, Ar, Br) of the 16QAM step, by s and s + 1 with s = trk_shift + 10."""
    shift = int(trk_shift) + 10
    return (int(fixed.rnd(p, shift)), int(fixed.rnd(q, shift)),
            int(fixed.rnd(a, shift + 1)), int(fixed.rnd(b, shift + 1)))


def turn_step(sp, sq, sa, sb, r_re, r_im):
    """Product rnd_12(S R) (re, im) of shape (4,) with S = [[j sp, sa + j sb], [-sa + j sb, j sq]]."""
    r_re = [int(v) for v in fixed.as_int(r_re)]
    r_im = [int(v) for v in fixed.as_int(r_im)]
    full_re = np.zeros(ENTRIES, dtype=np.int64)
    full_im = np.zeros(ENTRIES, dtype=np.int64)
    for column in range(2):
        top, bottom = column, 2 + column
        # Row x: j*sp*R[x][c] + (sa + j*sb)*R[y][c]
        full_re[column] = -sp * r_im[top] + sa * r_re[bottom] - sb * r_im[bottom]
        full_im[column] = sp * r_re[top] + sa * r_im[bottom] + sb * r_re[bottom]
        # Row y: (-sa + j*sb)*R[x][c] + j*sq*R[y][c]
        full_re[2 + column] = -sa * r_re[top] - sb * r_im[top] - sq * r_im[bottom]
        full_im[2 + column] = -sa * r_im[top] + sb * r_re[top] + sq * r_re[bottom]
    return fixed.rnd(full_re, 12), fixed.rnd(full_im, 12)


def rotation_step(p, q, a, b, r_re, r_im, trk_shift):
    """16QAM step rnd_12(S R) (re, im) of shape (4,), S from the sums rounded by s and s + 1."""
    return turn_step(*skew_step(p, q, a, b, trk_shift), r_re, r_im)


def gram_error(r_re, r_im):
    """Hermitian error E = sat_14(rnd_10(R R^H - I)) as (exx, eyy, exy_re, exy_im), 14 fraction bits."""
    xx_re, xy_re, yx_re, yy_re = (int(v) for v in fixed.as_int(r_re))
    xx_im, xy_im, yx_im, yy_im = (int(v) for v in fixed.as_int(r_im))
    hxx = xx_re * xx_re + xx_im * xx_im + xy_re * xy_re + xy_im * xy_im
    hyy = yx_re * yx_re + yx_im * yx_im + yy_re * yy_re + yy_im * yy_im
    hxy_re = xx_re * yx_re + xx_im * yx_im + xy_re * yy_re + xy_im * yy_im
    hxy_im = xx_im * yx_re - xx_re * yx_im + xy_im * yy_re - xy_re * yy_im
    return tuple(int(fixed.rsat(v, GRAM_SHIFT, GRAM_W)) for v in (hxx - GRAM_ONE, hyy - GRAM_ONE, hxy_re, hxy_im))


def unitary_leak(r_re, r_im):
    """Leak toward the nearest unitary matrix, L = rnd_17(E R), (re, im) of shape (4,) in units of A."""
    exx, eyy, c_re, c_im = gram_error(r_re, r_im)
    r_re = [int(v) for v in fixed.as_int(r_re)]
    r_im = [int(v) for v in fixed.as_int(r_im)]
    full_re = np.zeros(ENTRIES, dtype=np.int64)
    full_im = np.zeros(ENTRIES, dtype=np.int64)
    for column in range(2):
        top, bottom = column, 2 + column
        # Row x: exx*R[x][c] + (c_re + j*c_im)*R[y][c]
        full_re[column] = exx * r_re[top] + c_re * r_re[bottom] - c_im * r_im[bottom]
        full_im[column] = exx * r_im[top] + c_re * r_im[bottom] + c_im * r_re[bottom]
        # Row y: (c_re - j*c_im)*R[x][c] + eyy*R[y][c]
        full_re[2 + column] = c_re * r_re[top] + c_im * r_im[top] + eyy * r_re[bottom]
        full_im[2 + column] = c_re * r_im[top] - c_im * r_re[top] + eyy * r_im[bottom]
    return fixed.rnd(full_re, LEAK_SHIFT), fixed.rnd(full_im, LEAK_SHIFT)


def rate_zero():
    """Rate W at rest: (re, im) of shape (4,), 26 fraction bits."""
    return np.zeros(ENTRIES, dtype=np.int64), np.zeros(ENTRIES, dtype=np.int64)


def qpsk_second_order(g_re, g_im, r_re, r_im, w_re, w_im, freeze, trk_shift):
    """QPSK update of the second-order loop from the gradient sums: returns (u_re, u_im, w_re, w_im).

    D = rnd_s(G) + L, U = sat_20(-(D + rnd_8(W'))) with the rate W' of the blocks before, and the
    new rate sat_24(W' + D), or W' while frozen.
    """
    shift = int(trk_shift) + 10
    w_re = fixed.as_int(w_re)
    w_im = fixed.as_int(w_im)
    leak_re, leak_im = unitary_leak(r_re, r_im)
    step_re = fixed.rnd(g_re, shift) + leak_re
    step_im = fixed.rnd(g_im, shift) + leak_im
    u_re = fixed.sat(-(step_re + fixed.rnd(w_re, RATE_SHIFT)), TRK_W)
    u_im = fixed.sat(-(step_im + fixed.rnd(w_im, RATE_SHIFT)), TRK_W)
    if not freeze:
        w_re = fixed.sat(w_re + step_re, RATE_W)
        w_im = fixed.sat(w_im + step_im, RATE_W)
    return u_re, u_im, w_re, w_im


def qam16_second_order(sums, r_re, r_im, w_re, w_im, freeze, trk_shift):
    """16QAM update of the second-order loop from the skew sums: returns (u_re, u_im, w_re, w_im).

    The rate of p, a, b and q sits in xx im, xy re, xy im and yy im of W, and the other four
    components hold. Each rounded skew value v enters S as v + rnd_8(w) with the rate w of the
    blocks before, U = sat_20(-(rnd_12(S R) + L)), and the new rate is sat_24(w + v), or w while frozen.
    """
    w_re = fixed.as_int(w_re).copy()
    w_im = fixed.as_int(w_im).copy()
    values = skew_step(*sums, trk_shift)
    places = ((w_im, XX), (w_im, YY), (w_re, XY), (w_im, XY))
    turned = []
    for value, (word, entry) in zip(values, places):
        turned.append(value + int(fixed.rnd(word[entry], RATE_SHIFT)))
        if not freeze:
            word[entry] = fixed.sat(word[entry] + value, RATE_W)
    step_re, step_im = turn_step(*turned, r_re, r_im)
    leak_re, leak_im = unitary_leak(r_re, r_im)
    u_re = fixed.sat(-(step_re + leak_re), TRK_W)
    u_im = fixed.sat(-(step_im + leak_im), TRK_W)
    return u_re, u_im, w_re, w_im


def matrix_product(a_re, a_im, b_re, b_im, by_re=None, by_im=None):
    """Exact 2x2 complex product A B, (re, im) of shape (4,) in the order xx xy yx yy.

    With ``by_re``/``by_im`` row y of A takes that matrix in place of B.
    """
    a_re = [int(v) for v in fixed.as_int(a_re)]
    a_im = [int(v) for v in fixed.as_int(a_im)]
    rights = [(b_re, b_im), (b_re, b_im) if by_re is None else (by_re, by_im)]
    out_re = np.zeros(ENTRIES, dtype=np.int64)
    out_im = np.zeros(ENTRIES, dtype=np.int64)
    for row in range(2):
        r_re = [int(v) for v in fixed.as_int(rights[row][0])]
        r_im = [int(v) for v in fixed.as_int(rights[row][1])]
        for column in range(2):
            entry = 2 * row + column
            for k in range(2):
                left, right = 2 * row + k, 2 * k + column
                out_re[entry] += a_re[left] * r_re[right] - a_im[left] * r_im[right]
                out_im[entry] += a_re[left] * r_im[right] + a_im[left] * r_re[right]
    return out_re, out_im


def preset_inverse(m_re, m_im):
    """Inverse N = M^H / (P/2) of a captured tracker matrix, 14-bit with 12 fraction bits, or None.

    P is the sum of squares of the eight components. Outside 2^24 <= P < 2^26 the capture fails.
    """
    m_re = [int(v) for v in fixed.as_int(m_re)]
    m_im = [int(v) for v in fixed.as_int(m_im)]
    power = sum(v * v for v in m_re + m_im)
    if power < PRESET_POWER_LOW or power >= PRESET_POWER_HIGH:
        return None
    high = power >= PRESET_POWER_LOW << 1
    operand = power >> 12 if high else power >> 11
    y = int(cdiv.recip(np.array([operand]))[0])
    shift = 14 if high else 13
    source = (XX, YX, XY, YY)
    n_re = np.array([fixed.rsat(m_re[source[e]] * y, shift, 14) for e in range(ENTRIES)], dtype=np.int64)
    n_im = np.array([fixed.rsat(-m_im[source[e]] * y, shift, 14) for e in range(ENTRIES)], dtype=np.int64)
    return n_re, n_im


def preset_matrix(r_re, r_im, n_re, n_im, ny_re=None, ny_im=None):
    """Preset accumulator sat_20(rnd_6(R N)) from an applied matrix R and the inverse N (row y by N_y if given)."""
    full_re, full_im = matrix_product(r_re, r_im, n_re, n_im, ny_re, ny_im)
    return fixed.rsat(full_re, PRESET_SHIFT, TRK_W), fixed.rsat(full_im, PRESET_SHIFT, TRK_W)


def preset_rate(w_re, w_im, n_re, n_im, ny_re=None, ny_im=None):
    """Turned rate sat_24(rnd_12(W N)), row y by N_y if given."""
    full_re, full_im = matrix_product(w_re, w_im, n_re, n_im, ny_re, ny_im)
    return fixed.rsat(full_re, PRESET_RATE_SHIFT, RATE_W), fixed.rsat(full_im, PRESET_RATE_SHIFT, RATE_W)


# The preset is taken in the frame of the blind response G that rk_sync measures at the training
PRESET_FRAME = True
FRAME_C = np.floor(4096 * np.cos(2 * np.pi * np.arange(256) / 1024) + 0.5).astype(np.int64)
FRAME_S = np.floor(4096 * np.sin(2 * np.pi * np.arange(256) / 1024) + 0.5).astype(np.int64)


def frame_unit(angle):
    """exp(j 2 pi angle / 1024) as (c, s) with 12 fraction bits, from the rotation table and quarter turns of rk_cpr."""
    a = int(angle) & 1023
    c, s = int(FRAME_C[a & 255]), int(FRAME_S[a & 255])
    for _ in range(a >> 8):
        c, s = -s, c
    return c, s


def frame_turn(v_re, v_im, unit, width):
    """``v`` times the unit vector ``unit``, rounded by 12 bits and saturated to ``width`` bits."""
    c, s = unit
    v_re, v_im = int(v_re), int(v_im)
    return int(fixed.rsat(v_re * c - v_im * s, 12, width)), int(fixed.rsat(v_re * s + v_im * c, 12, width))


def frame_inverse(n_re, n_im, crossed, angle):
    """Inverses (N_x, N_y) of rows x and y of the preset products, so that R N_row gives G_s^-1 (R N) G.

    Four components of N are turned, N_xx and N_yx forward by the angle and N_xy and N_yy back by it.
    Returns (nx_re, nx_im, ny_re, ny_im).
    """
    plus = frame_unit(angle)
    minus = (plus[0], -plus[1])
    n = [(int(n_re[e]), int(n_im[e])) for e in range(ENTRIES)]
    t_xx = frame_turn(*n[XX], plus, 14)
    t_yx = frame_turn(*n[YX], plus, 14)
    t_xy = frame_turn(*n[XY], minus, 14)
    t_yy = frame_turn(*n[YY], minus, 14)
    if crossed:
        rows = ([n[XY], t_xx, n[YY], t_yx], [t_xy, n[XX], t_yy, n[YX]])
    else:
        rows = ([n[XX], t_xy, n[YX], t_yy], [t_xx, n[XY], t_yx, n[YY]])
    out = []
    for row in rows:
        out += [np.array([v[0] for v in row], dtype=np.int64), np.array([v[1] for v in row], dtype=np.int64)]
    return tuple(out)


def frame_skew(w_re, w_im, crossed, angle):
    """16QAM skew rate moved to G_s^-1 W G_s: the off-diagonal component turns back by the angle, or
    forward when crossed, and the diagonal holds."""
    unit = frame_unit(angle)
    if not crossed:
        unit = (unit[0], -unit[1])
    w_re = fixed.as_int(w_re).copy()
    w_im = fixed.as_int(w_im).copy()
    w_re[XY], w_im[XY] = frame_turn(w_re[XY], w_im[XY], unit, RATE_W)
    return w_re, w_im


def trk_update(g_re, g_im, a_re, a_im, trk_shift):
    """QPSK update U = sat_20(-(rnd_s(G) + rnd_12(A - I))) with s = trk_shift + 10."""
    shift = int(trk_shift) + 10
    return trk_leak_update(fixed.rnd(g_re, shift), fixed.rnd(g_im, shift), a_re, a_im)


def trk_leak_update(step_re, step_im, a_re, a_im):
    """U = sat_20(-(step + rnd_12(A - I)))."""
    id_re, _ = trk_identity()
    u_re = fixed.sat(-(fixed.as_int(step_re) + fixed.rnd(fixed.as_int(a_re) - id_re, 12)), TRK_W)
    u_im = fixed.sat(-(fixed.as_int(step_im) + fixed.rnd(a_im, 12)), TRK_W)
    return u_re, u_im


def block_power(d_x, d_y):
    """Lock window block power P = floor(sum((d >> 4)^2) / 256) over both polarizations."""
    d = np.concatenate([fixed.as_int(d_x).ravel(), fixed.as_int(d_y).ravel()])
    w = (d >> 4) ** 2
    return int(np.sum(w) >> 8)


class Mimo:
    """Block-level rk_mimo.

    Weight access: :meth:`write_shadow` (wide or single writes),
    :meth:`wide_write` (one port beat), :meth:`read_active`, :meth:`swap`
    (pending swap tag). Tagged configuration with :meth:`commit`.
    :meth:`process` takes one CD spectrum block (256 bins per polarization,
    natural order) with its tag and returns a dict with the tracker input
    ``tx_re tx_im ty_re ty_im`` and output ``x_re x_im y_re y_im`` (120
    symbols each), ``trk_re``/``trk_im`` (R of the block, xx xy yx yy),
    ``eq_lock``, ``swap_done``, ``qam16`` and ``scale`` (applied values).
    ``loop`` is "second" for the second-order tracker loop with its rate
    ``rate_re``/``rate_im``, as built, or "first" for the first-order loop of the studies.
    :meth:`capture` takes the tag of each first detection, and a training-derived swap then
    presets the tracker. ``preset`` False sets the tracker to identity at every such swap instead.
    """

    def __init__(self, qam16=False, scale=fft.DEFAULT_SCALE, trk_shift=8, eq_lock_thresh=0x800, loop="second",
                 preset=True):
        if loop not in LOOPS:
            raise ValueError(f"tracker loop {loop!r} is not one of {LOOPS}")
        self.loop = loop
        self.preset = bool(preset)
        self.shadow_re = np.zeros((ENTRIES, BINS), dtype=np.int64)
        self.shadow_im = np.zeros((ENTRIES, BINS), dtype=np.int64)
        self.active_re = np.zeros((ENTRIES, BINS), dtype=np.int64)
        self.active_im = np.zeros((ENTRIES, BINS), dtype=np.int64)
        self.trk_shift = trk_shift
        self.eq_lock_thresh = eq_lock_thresh
        self.reset(qam16, scale)

    def reset(self, qam16=False, scale=fft.DEFAULT_SCALE):
        """Datapath reset: identity override, applied copies follow the inputs, tracker at identity."""
        self.override = True
        self.qam16 = bool(qam16)
        self.scale = scale
        self.swaps = fixed.TagQueue()
        self.commits = fixed.TagQueue()
        self.exchanges = fixed.TagQueue()
        self.acc_re, self.acc_im = trk_identity()
        self.slots_re = np.zeros((EP_TRK, ENTRIES), dtype=np.int64)
        self.slots_im = np.zeros((EP_TRK, ENTRIES), dtype=np.int64)
        self.rate_re, self.rate_im = rate_zero()
        self.store = [None] * PRESET_STORE
        self.captured = None
        self.preset_acc = None
        self.preset_rate = None
        self.preset_skew = None
        self.powers = []
        self.blocks = 0
        self.eq_lock = False

    # Weight access

    def write_shadow(self, entry, bins, re, im):
        """Write entry ``entry`` of bins ``bins`` (array of indices) in the shadow bank."""
        self.shadow_re[entry, bins] = fixed.as_int(re)
        self.shadow_im[entry, bins] = fixed.as_int(im)

    def wide_write(self, entry, beat, re, im, block_beats):
        """One w_wr_* beat: element i goes to bin i*B + beat."""
        bins = np.arange(BINS // block_beats) * block_beats + beat
        self.write_shadow(entry, bins, re, im)

    def load_shadow(self, w_re, w_im):
        """Write the whole shadow bank from (4, 256) arrays."""
        self.shadow_re[...] = fixed.as_int(w_re)
        self.shadow_im[...] = fixed.as_int(w_im)

    def read_active(self, entry=None):
        """Active weights as the read ports see them (identity while overridden)."""
        if self.override:
            re, im = identity_weights()
        else:
            re, im = self.active_re, self.active_im
        if entry is None:
            return re.copy(), im.copy()
        return re[entry].copy(), im[entry].copy()

    def swap(self, tag, train=False):
        """Request a swap at ``tag``; ``train`` marks training-derived weights, which reset the tracker."""
        self.swaps.add(tag, "train" if train else True)

    def exchange(self, tag):
        """Exchange the tracker rows at ``tag``, so that the outputs trade polarizations."""
        self.exchanges.add(tag)

    def capture(self, tag, frame=None):
        """Take a first detection of training block ``tag``: keep the inverse of its applied matrix.

        ``frame`` is the blind response that rk_sync measured, (crossed, angle), or None.
        """
        tag = int(tag) & 0xFF
        entry = self.store[tag % PRESET_STORE]
        inverse = None
        if entry is not None and entry[0] == tag:
            inverse = preset_inverse(entry[1], entry[2])
        self.captured = None
        if inverse is not None and not PRESET_FRAME:
            self.captured = (tag, inverse + inverse, None)
        elif inverse is not None and frame is not None:
            self.captured = (tag, frame_inverse(*inverse, *frame), frame)
        self.preset_acc = None
        self.preset_rate = None
        self.preset_skew = None

    def commit(self, tag, qam16, scale):
        self.commits.add(tag, (bool(qam16), scale))

    # Block processing

    def process(self, tag, x_re, x_im, y_re, y_im, freeze=False, trk_shift=None,
                eq_lock_thresh=None):
        tag = int(tag) & 0xFF
        if trk_shift is not None:
            self.trk_shift = trk_shift
        if eq_lock_thresh is not None:
            self.eq_lock_thresh = eq_lock_thresh

        # Apply commit and swap at beat 0
        values = self.commits.take(tag)
        if values is not None:
            self.qam16, self.scale = values
        swap_value = self.swaps.take(tag)
        swap_done = swap_value is not None
        if swap_done:
            self.active_re[...] = self.shadow_re
            self.active_im[...] = self.shadow_im
            self.override = False

        # Restart the tracker under training-derived weights, which also cancels an exchange
        exchange = self.exchanges.take(tag) is not None
        preset = False
        turned_rate = None
        if swap_value == "train":
            captured = self.captured
            if (self.preset and captured is not None and (tag - captured[0]) % 256 == PRESET_AHEAD
                    and self.preset_acc is not None):
                self.acc_re, self.acc_im = self.preset_acc
                turned_rate = self.preset_rate
                preset = True

                # Move the 16QAM skew rate into the frame of the new weights
                if self.qam16 and self.preset_skew is not None:
                    skew_re, skew_im = self.preset_skew
                    self.rate_re[XY] = skew_re[XY]
                    self.rate_im[[XX, XY, YY]] = skew_im[[XX, XY, YY]]
            else:
                self.acc_re, self.acc_im = trk_identity()
            self.slots_re[...] = 0
            self.slots_im[...] = 0
            self.captured = None
            self.preset_acc = None
            self.preset_rate = None
            self.preset_skew = None
            exchange = False

        # Exchange the tracker rows with their pending updates
        if exchange:
            rows = [YX, YY, XX, XY]
            self.acc_re, self.acc_im = self.acc_re[rows], self.acc_im[rows]
            self.slots_re, self.slots_im = self.slots_re[:, rows], self.slots_im[:, rows]
            if not self.qam16:
                self.rate_re, self.rate_im = self.rate_re[rows], self.rate_im[rows]
            else:
                # Trade p with q and negate a, which exchanges the rows of the skew rate
                self.rate_im[[XX, YY]] = self.rate_im[[YY, XX]]
                self.rate_re[XY] = fixed.sat(-self.rate_re[XY], RATE_W)

        # Equalize up to the tracker input
        w_re, w_im = self.read_active()
        tx_re, tx_im, ty_re, ty_im = equalize(x_re, x_im, y_re, y_im, w_re, w_im, self.scale)

        # Add the update due at this block
        slot = tag % EP_TRK
        if not freeze and not preset:
            self.acc_re = fixed.sat(self.acc_re + self.slots_re[slot], TRK_W)
            self.acc_im = fixed.sat(self.acc_im + self.slots_im[slot], TRK_W)
        r_re, r_im = trk_matrix(self.acc_re, self.acc_im)

        # Store the applied matrix and form the preset of a held capture
        self.store[tag % PRESET_STORE] = (tag, r_re.copy(), r_im.copy())
        if self.captured is not None and (self.captured[0] + PRESET_AHEAD - PRESET_BACK - tag) % 256 == 0:
            self.preset_acc = preset_matrix(r_re, r_im, *self.captured[1])
        if turned_rate is not None and not self.qam16:
            self.rate_re, self.rate_im = turned_rate
        zx_re, zx_im, zy_re, zy_im = trk_apply(r_re, r_im, tx_re, tx_im, ty_re, ty_im)

        # Store the update for block + 16
        dx, ex_re, ex_im = blind_error(zx_re, zx_im, self.qam16)
        dy, ey_re, ey_im = blind_error(zy_re, zy_im, self.qam16)
        if self.qam16:
            sums = skew_sums(ex_re, ex_im, ey_re, ey_im, zx_re, zx_im, zy_re, zy_im)
            if self.loop == "second":
                u_re, u_im, self.rate_re, self.rate_im = qam16_second_order(
                    sums, r_re, r_im, self.rate_re, self.rate_im, freeze, self.trk_shift)
            else:
                step_re, step_im = rotation_step(*sums, r_re, r_im, self.trk_shift)
                u_re, u_im = trk_leak_update(step_re, step_im, self.acc_re, self.acc_im)
        else:
            g_re, g_im = trk_gradient(ex_re, ex_im, ey_re, ey_im, tx_re, tx_im, ty_re, ty_im)
            if self.loop == "second":
                u_re, u_im, self.rate_re, self.rate_im = qpsk_second_order(
                    g_re, g_im, r_re, r_im, self.rate_re, self.rate_im, freeze, self.trk_shift)
            else:
                u_re, u_im = trk_update(g_re, g_im, self.acc_re, self.acc_im, self.trk_shift)
        self.slots_re[slot] = u_re
        self.slots_im[slot] = u_im
        if self.captured is not None and (self.captured[0] + PRESET_AHEAD - PRESET_RATE_BACK - tag) % 256 == 0:
            self.preset_rate = preset_rate(self.rate_re, self.rate_im, *self.captured[1])
            if self.captured[2] is not None:
                self.preset_skew = frame_skew(self.rate_re, self.rate_im, *self.captured[2])

        # Evaluate the lock window
        lock_x = lock_error(zx_re, zx_im, self.qam16)
        lock_y = lock_error(zy_re, zy_im, self.qam16)
        self.powers = (self.powers + [block_power(lock_x, lock_y)])[-LOCK_BLOCKS:]
        self.blocks += 1
        total = sum(self.powers)
        if self.blocks < LOCK_BLOCKS:
            self.eq_lock = False
        elif total < LOCK_BLOCKS * self.eq_lock_thresh:
            self.eq_lock = True
        elif total >= 2 * LOCK_BLOCKS * self.eq_lock_thresh:
            self.eq_lock = False

        return {
            "tag": tag, "swap_done": swap_done, "qam16": self.qam16, "scale": self.scale,
            "tx_re": tx_re, "tx_im": tx_im, "ty_re": ty_re, "ty_im": ty_im,
            "x_re": zx_re, "x_im": zx_im, "y_re": zy_re, "y_im": zy_im,
            "trk_re": r_re, "trk_im": r_im, "eq_lock": self.eq_lock,
            "rate_re": self.rate_re.copy(), "rate_im": self.rate_im.copy(),
            "d_x": dx, "d_y": dy,
        }
