"""Equalizer model tests"""

import numpy as np

from rk_model import mimo


def spectrum_of(symbols):
    """256-bin CD spectrum whose identity-weight output is ``symbols`` (192 time points)."""
    f = np.fft.fft(symbols, axis=-1) * 16 / 192
    u = np.zeros(symbols.shape[:-1] + (256,), dtype=complex)
    u[..., 0:128] = f[..., 0:128]
    u[..., 192:256] = f[..., 128:192]
    return np.round(u.real).astype(np.int64), np.round(u.imag).astype(np.int64)


def test_butterfly_against_float():
    rng = np.random.default_rng(11)
    x = rng.integers(-3000, 3001, (4, 256))
    w_re = rng.integers(-4096, 4097, (4, 256))
    w_im = rng.integers(-4096, 4097, (4, 256))
    ux_re, ux_im, uy_re, uy_im = mimo.butterfly(x[0], x[1], x[2], x[3], w_re, w_im)
    xc, yc = x[0] + 1j * x[1], x[2] + 1j * x[3]
    w = (w_re + 1j * w_im) / 4096
    ref_x = w[0] * xc + w[1] * yc
    ref_y = w[2] * xc + w[3] * yc
    clip = lambda v: np.clip(np.floor(v + 0.5), -8192, 8191)
    assert np.array_equal(ux_re, clip(ref_x.real)) and np.array_equal(ux_im, clip(ref_x.imag))
    assert np.array_equal(uy_re, clip(ref_y.real)) and np.array_equal(uy_im, clip(ref_y.imag))


def test_identity_passes_bins():
    rng = np.random.default_rng(12)
    x = rng.integers(-8192, 8192, (4, 256))
    w_re, w_im = mimo.identity_weights()
    out = mimo.butterfly(x[0], x[1], x[2], x[3], w_re, w_im)
    for got, want in zip(out, x):
        assert np.array_equal(got, want)


def test_fold_tone():
    u_re = np.zeros(256, dtype=np.int64)
    u_im = np.zeros(256, dtype=np.int64)
    u_re[100] = 10
    u_re[164] = 5
    u_re[130] = 7
    u_re[200] = 3
    f_re, _ = mimo.fold(u_re, u_im)
    assert f_re[100] == 15
    assert f_re[66] == 7
    assert f_re[136] == 3
    assert f_re.sum() == 25


def test_discard_and_level():
    rng = np.random.default_rng(13)
    symbols = 572 * ((rng.integers(0, 2, (2, 3, 192)) * 2 - 1) + 1j * (rng.integers(0, 2, (2, 3, 192)) * 2 - 1))
    x_re, x_im = spectrum_of(symbols[0])
    y_re, y_im = spectrum_of(symbols[1])
    w_re, w_im = mimo.identity_weights()
    tx_re, tx_im, ty_re, ty_im = mimo.equalize(x_re, x_im, y_re, y_im, w_re, w_im)
    error = np.abs(tx_re + 1j * tx_im - symbols[0][..., 36:156])
    print(f"mimo discard: worst error {error.max():.1f} LSB")
    assert error.max() < 60


def test_swap_and_override():
    unit = mimo.Mimo()
    zeros = np.zeros(256, dtype=np.int64)
    assert np.array_equal(unit.read_active(mimo.XX)[0], np.full(256, 4096))
    w_re, w_im = mimo.identity_weights()
    unit.load_shadow(2 * w_re, w_im)
    unit.swap(2)
    done = []
    for tag in range(4):
        out = unit.process(tag, zeros, zeros, zeros, zeros)
        done.append(out["swap_done"])
    assert done == [False, False, True, False]
    assert np.all(unit.read_active(mimo.YY)[0] == 8192)


def rotated_blocks(rng, count, angle):
    qpsk = 572 * ((rng.integers(0, 2, (count, 2, 192)) * 2 - 1)
                  + 1j * (rng.integers(0, 2, (count, 2, 192)) * 2 - 1))
    rotation = np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
    return np.einsum("rc,bct->brt", rotation, qpsk)


def test_tracker_converges_on_rotation():
    rng = np.random.default_rng(14)
    blocks = rotated_blocks(rng, 400, 0.35)
    x_re, x_im = spectrum_of(blocks[:, 0])
    y_re, y_im = spectrum_of(blocks[:, 1])
    unit = mimo.Mimo(trk_shift=6)
    locks = []
    for block in range(len(blocks)):
        out = unit.process(block, x_re[block], x_im[block], y_re[block], y_im[block])
        locks.append(out["eq_lock"])
    z = out["x_re"] + 1j * out["x_im"]
    spread = np.std(np.abs(z)) / np.mean(np.abs(z))
    print(f"tracker: lock after {locks.index(True) if True in locks else None} blocks, "
          f"modulus spread {spread:.3f}")
    assert locks[-1]
    assert not any(locks[:15])
    assert spread < 0.1


def test_freeze_holds_matrix():
    rng = np.random.default_rng(15)
    blocks = rotated_blocks(rng, 40, 0.35)
    x_re, x_im = spectrum_of(blocks[:, 0])
    y_re, y_im = spectrum_of(blocks[:, 1])
    unit = mimo.Mimo(trk_shift=6)
    matrices = []
    for block in range(len(blocks)):
        out = unit.process(block, x_re[block], x_im[block], y_re[block], y_im[block], freeze=block >= 20)
        matrices.append(out["trk_re"].copy())
    assert all(np.array_equal(matrices[20], m) for m in matrices[20:])
    assert np.array_equal(matrices[0], [4096, 0, 0, 4096])
    assert all(np.array_equal(matrices[0], m) for m in matrices[:16])
    assert not np.array_equal(matrices[16], matrices[0])


def run_exchange(exchange_at, freeze_at=None, train_at=None, count=60):
    rng = np.random.default_rng(21)
    blocks = rotated_blocks(rng, count, 0.35)
    x_re, x_im = spectrum_of(blocks[:, 0])
    y_re, y_im = spectrum_of(blocks[:, 1])
    unit = mimo.Mimo(trk_shift=6)
    w_re, w_im = mimo.identity_weights()
    unit.load_shadow(w_re, w_im)
    if exchange_at is not None:
        unit.exchange(exchange_at)
    if train_at is not None:
        unit.swap(train_at, train=True)
    outputs = []
    for block in range(count):
        outputs.append(unit.process(block, x_re[block], x_im[block], y_re[block], y_im[block],
                                    freeze=block == freeze_at))
    return outputs


def test_exchange_trades_rows_with_pending_updates():
    plain = run_exchange(None)
    swapped = run_exchange(40)

    # Check that blocks ahead of the exchange are untouched
    for block in range(40):
        assert np.array_equal(swapped[block]["x_re"], plain[block]["x_re"])

    # Check that the next 16 blocks trade outputs exactly, updates of earlier blocks included
    for block in range(40, 56):
        for mine, other in (("x", "y"), ("y", "x")):
            assert np.array_equal(swapped[block][mine + "_re"], plain[block][other + "_re"])
            assert np.array_equal(swapped[block][mine + "_im"], plain[block][other + "_im"])
        rows = [mimo.YX, mimo.YY, mimo.XX, mimo.XY]
        assert np.array_equal(swapped[block]["trk_re"], plain[block]["trk_re"][rows])
        assert np.array_equal(swapped[block]["trk_im"], plain[block]["trk_im"][rows])
    print("mimo exchange: outputs traded exactly over blocks 40 to 55")


def test_exchange_under_freeze_and_training_swap():
    plain = run_exchange(None, freeze_at=30)
    frozen = run_exchange(30, freeze_at=30)
    rows = [mimo.YX, mimo.YY, mimo.XX, mimo.XY]
    assert np.array_equal(frozen[30]["trk_re"], plain[30]["trk_re"][rows])

    # Check that a training swap on the same block wins and cancels the exchange
    restarted = run_exchange(30, train_at=30)
    trained = run_exchange(None, train_at=30)
    assert np.array_equal(restarted[30]["trk_re"], [4096, 0, 0, 4096])
    assert all(np.array_equal(a["x_re"], b["x_re"]) for a, b in zip(restarted, trained))


def rotated_16qam_blocks(rng, count, angle):
    levels = np.array([-768, -256, 256, 768])
    symbols = rng.choice(levels, (count, 2, 192)) + 1j * rng.choice(levels, (count, 2, 192))
    rotation = np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
    return np.einsum("rc,bct->brt", rotation, symbols)


def test_constant_modulus_error_of_16qam():
    rng = np.random.default_rng(31)
    z_re = rng.integers(-2048, 2048, 1000)
    z_im = rng.integers(-2048, 2048, 1000)
    d, e_re, e_im = mimo.blind_error(z_re, z_im, True)
    ref_d = np.clip(np.floor((z_re ** 2 + z_im ** 2 - mimo.RADIUS_16QAM) / 256 + 0.5), -8192, 8191)
    assert np.array_equal(d, ref_d)
    assert np.array_equal(e_re, np.clip(np.floor(z_re * ref_d / 1024 + 0.5), -8192, 8191))
    assert np.array_equal(e_im, np.clip(np.floor(z_im * ref_d / 1024 + 0.5), -8192, 8191))


def test_rotation_step_against_float():
    rng = np.random.default_rng(32)
    for trial in range(20):
        e = rng.integers(-3000, 3001, (4, 120))
        z = rng.integers(-2000, 2001, (4, 120))
        r_re = rng.integers(-4096, 4097, 4)
        r_im = rng.integers(-4096, 4097, 4)
        shift = int(rng.integers(0, 7))
        sums = mimo.skew_sums(e[0], e[1], e[2], e[3], z[0], z[1], z[2], z[3])
        step_re, step_im = mimo.rotation_step(*sums, r_re, r_im, shift)

        # Skew-Hermitian part of sum(e z^H), times R, in float
        ex, ey = e[0] + 1j * e[1], e[2] + 1j * e[3]
        zx, zy = z[0] + 1j * z[1], z[2] + 1j * z[3]
        c = np.array([[np.sum(ex * np.conj(zx)), np.sum(ex * np.conj(zy))],
                      [np.sum(ey * np.conj(zx)), np.sum(ey * np.conj(zy))]])
        r = (r_re + 1j * r_im).reshape(2, 2)
        ref = ((c - c.conj().T) / 2 @ r / 4096 / 2.0 ** (shift + 10)).ravel()

        # The product rounds once, and each rounded sum carries its half LSB through two entries of R
        bound = 0.5 + 2 * 0.5 * np.max(np.abs(r)) / 4096 * 2
        assert np.max(np.abs(step_re - ref.real)) <= bound
        assert np.max(np.abs(step_im - ref.imag)) <= bound


def test_16qam_tracker_separates_rotation():
    rng = np.random.default_rng(33)
    blocks = rotated_16qam_blocks(rng, 300, 0.35)
    x_re, x_im = spectrum_of(blocks[:, 0])
    y_re, y_im = spectrum_of(blocks[:, 1])
    unit = mimo.Mimo(qam16=True, trk_shift=5, eq_lock_thresh=0x1800)
    locks = []
    for block in range(len(blocks)):
        out = unit.process(block, x_re[block], x_im[block], y_re[block], y_im[block])
        locks.append(out["eq_lock"])
    r = (out["trk_re"] + 1j * out["trk_im"]).reshape(2, 2) / 4096
    mixing = np.arctan2(abs(r[0, 1]) + abs(r[1, 0]), abs(r[0, 0]) + abs(r[1, 1]))
    gain = np.sqrt(np.sum(np.abs(r) ** 2) / 2)
    print(f"16QAM tracker: matrix mixing {mixing:.3f} rad, gain {gain:.3f}, "
          f"lock after {locks.index(True) if True in locks else None} blocks")
    assert abs(mixing - 0.35) < 0.05
    assert abs(gain - 1) < 0.05
    assert locks[-1]


def test_16qam_lock_error_takes_nearest_ring():
    power = np.array([0, 393215, 393216, 917503, 917504, 2000000])
    z_re = np.round(np.sqrt(power)).astype(np.int64)
    z_im = np.zeros_like(z_re)
    p = z_re ** 2
    ring = np.where(p < 393216, 131072, np.where(p < 917504, 655360, 1179648))
    assert np.array_equal(mimo.lock_error(z_re, z_im, True), np.clip(np.floor((p - ring) / 256 + 0.5), -8192, 8191))
    assert np.array_equal(mimo.lock_error(z_re, z_im, False), mimo.blind_error(z_re, z_im, False)[0])


def test_unitary_leak_against_float():
    rng = np.random.default_rng(41)
    for trial in range(50):
        # Scale a random unitary matrix by gains that keep E within its word
        q, _ = np.linalg.qr(rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2)))
        shape = np.diag(1 + rng.uniform(-0.15, 0.15, 2))
        r = np.round(4096 * (q @ shape)).ravel()
        r_re, r_im = r.real.astype(np.int64), r.imag.astype(np.int64)
        leak_re, leak_im = mimo.unitary_leak(r_re, r_im)
        assert max(abs(v) for v in mimo.gram_error(r_re, r_im)) < 1 << (mimo.GRAM_W - 1)

        # 2^-9 (M M^H - I) M in units of 2^-18
        m = (r_re + 1j * r_im).reshape(2, 2) / 4096
        ref = ((m @ m.conj().T - np.eye(2)) @ m).ravel() * 2.0 ** 9

        # Each rounded entry of E carries half an LSB of 2^-14 through two entries of R
        bound = 0.5 + 2 * 2 ** -15 * 2 ** 9 * np.max(np.abs(m)) * 2
        assert np.max(np.abs(leak_re - ref.real)) <= bound
        assert np.max(np.abs(leak_im - ref.imag)) <= bound
    print(f"unitary leak: {trial + 1} matrices within {bound:.2f} LSB of A")


def test_unitary_leak_spares_a_turn():
    angle = 0.6
    r = np.round(4096 * np.array([np.cos(angle), -np.sin(angle), np.sin(angle), np.cos(angle)]) * np.exp(0.4j))
    leak_re, leak_im = mimo.unitary_leak(r.real.astype(np.int64), r.imag.astype(np.int64))
    assert np.max(np.abs(leak_re)) <= 1 and np.max(np.abs(leak_im)) <= 1
    w_re, w_im = mimo.trk_identity()
    assert not np.any(mimo.unitary_leak(*mimo.trk_matrix(w_re, w_im))[0])


def test_loop_option():
    assert mimo.Mimo().loop == "second"
    try:
        mimo.Mimo(loop="third")
    except ValueError:
        pass
    else:
        raise AssertionError("an unknown tracker loop was accepted")


def run_second_order(qam16, count=80, freeze=(), exchange_at=None, train_at=None):
    rng = np.random.default_rng(42)
    blocks = rotated_16qam_blocks(rng, count, 0.35) if qam16 else rotated_blocks(rng, count, 0.35)
    x_re, x_im = spectrum_of(blocks[:, 0])
    y_re, y_im = spectrum_of(blocks[:, 1])
    unit = mimo.Mimo(qam16=qam16, trk_shift=5 if qam16 else 6, loop="second")
    w_re, w_im = mimo.identity_weights()
    unit.load_shadow(w_re, w_im)
    if exchange_at is not None:
        unit.exchange(exchange_at)
    if train_at is not None:
        unit.swap(train_at, train=True)
    outputs = []
    for block in range(count):
        outputs.append(unit.process(block, x_re[block], x_im[block], y_re[block], y_im[block],
                                    freeze=block in freeze))
    return outputs


def test_second_order_rate_under_freeze_and_swap():
    for qam16 in (False, True):
        plain = run_second_order(qam16)
        frozen = run_second_order(qam16, freeze=range(40, 50))
        trained = run_second_order(qam16, freeze=(40,), train_at=40)
        assert np.any(plain[39]["rate_re"]) and np.any(plain[39]["rate_im"])

        # Check that a freeze holds the rate and a training swap keeps it
        for block in range(40, 50):
            assert np.array_equal(frozen[block]["rate_re"], plain[39]["rate_re"])
            assert np.array_equal(frozen[block]["rate_im"], plain[39]["rate_im"])
        assert np.array_equal(trained[40]["trk_re"], [4096, 0, 0, 4096])
        assert np.array_equal(trained[40]["rate_re"], plain[39]["rate_re"])
        assert np.array_equal(trained[40]["rate_im"], plain[39]["rate_im"])

        # 16QAM writes only the four components of its skew rate
        if qam16:
            assert not np.any(plain[-1]["rate_re"][[mimo.XX, mimo.YX, mimo.YY]])
            assert not np.any(plain[-1]["rate_im"][mimo.YX])


def test_second_order_exchange_trades_the_rate():
    for qam16 in (False, True):
        plain = run_second_order(qam16, count=60)
        swapped = run_second_order(qam16, count=60, exchange_at=40)
        rows = [mimo.YX, mimo.YY, mimo.XX, mimo.XY]

        # Check that the outputs trade exactly from the exchange block on
        for block in range(40, 60):
            assert np.array_equal(swapped[block]["x_re"], plain[block]["y_re"])
            assert np.array_equal(swapped[block]["y_im"], plain[block]["x_im"])
            assert np.array_equal(swapped[block]["trk_re"], plain[block]["trk_re"][rows])
        if qam16:
            assert np.array_equal(swapped[59]["rate_im"][[mimo.XX, mimo.YY]], plain[59]["rate_im"][[mimo.YY, mimo.XX]])
            assert swapped[59]["rate_re"][mimo.XY] == -plain[59]["rate_re"][mimo.XY]
            assert swapped[59]["rate_im"][mimo.XY] == plain[59]["rate_im"][mimo.XY]
        else:
            assert np.array_equal(swapped[59]["rate_re"], plain[59]["rate_re"][rows])
            assert np.array_equal(swapped[59]["rate_im"], plain[59]["rate_im"][rows])
    print("second-order exchange: outputs and rates traded exactly over blocks 40 to 59")


def test_preset_frame_turns_in_the_frame_of_the_new_weights():
    # G_s^-1 R N G for matched outputs at phases 0.7 and -1.9 rad, and for crossed outputs after the row exchange
    rng = np.random.default_rng(7)
    turn = np.exp(1j * 0.9)
    r = np.array([[np.cos(0.5), np.sin(0.5) * turn], [-np.sin(0.5) / turn, np.cos(0.5)]]) * 0.95
    r_re = np.round(4096 * r.real).astype(np.int64).ravel()
    r_im = np.round(4096 * r.imag).astype(np.int64).ravel()
    n = rng.normal(0, 0.5, (2, 2)) + 1j * rng.normal(0, 0.5, (2, 2))
    n_re = np.round(4096 * n.real).astype(np.int64).ravel()
    n_im = np.round(4096 * n.imag).astype(np.int64).ravel()
    product = (r_re + 1j * r_im).reshape(2, 2) @ (n_re + 1j * n_im).reshape(2, 2) / 64
    w = rng.normal(0, 2 ** 20, 4) + 1j * rng.normal(0, 2 ** 20, 4)
    w_re = np.round(w.real).astype(np.int64)
    w_im = np.round(w.imag).astype(np.int64)
    alpha, beta = 0.7, -1.9
    angle = int(round((alpha - beta) / (2 * np.pi) * 1024)) % 1024
    delta = 2 * np.pi * angle / 1024
    matched = np.diag([np.exp(1j * alpha), np.exp(1j * (alpha - delta))])
    crossed = np.array([[0, np.exp(1j * alpha)], [np.exp(1j * (alpha - delta)), 0]])
    for flag, g in ((False, matched), (True, crossed)):
        g_s = g[::-1] if flag else g
        expected = np.linalg.inv(g_s) @ product @ g
        rows = mimo.frame_inverse(n_re, n_im, flag, angle)
        out_re, out_im = mimo.preset_matrix(r_re, r_im, *rows)
        error = np.max(np.abs(out_re + 1j * out_im - expected.ravel()))
        print(f"mimo: preset frame {'crossed' if flag else 'matched'} within {error:.2f} LSB", flush=True)

        # Each turned component of N is rounded to 12 fraction bits, so allow 2^-11 of the unit at 18
        assert error < 128

        # The skew rate turns only its off-diagonal component
        skew = np.array([[1j * w[0], w[1]], [-np.conj(w[1]), 1j * w[3]]])
        moved = np.linalg.inv(g_s) @ skew @ g_s
        skew_re, skew_im = mimo.frame_skew(w_re, w_im, flag, angle)
        assert abs(skew_re[mimo.XY] + 1j * skew_im[mimo.XY] - moved[0, 1]) < 2 ** 9
        assert np.array_equal(skew_im[[mimo.XX, mimo.YY]], w_im[[mimo.XX, mimo.YY]])
