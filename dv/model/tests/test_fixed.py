"""Fixed-point arithmetic tests"""

import numpy as np

from rk_model import fixed


def test_round_half_up():
    values = np.array([-6, -5, -4, -3, -2, -1, 0, 1, 2, 3, 4, 5, 6])
    # Halves go toward +inf, so -0.5 becomes 0 and +0.5 becomes 1
    expected = np.floor(values / 4 + 0.5).astype(np.int64)
    assert np.array_equal(fixed.rnd(values, 2), expected)
    assert fixed.rnd(-2, 2) == 0
    assert fixed.rnd(2, 2) == 1
    assert fixed.rnd(-6, 2) == -1


def test_rsat_matches_rk_rsat():
    rng = np.random.default_rng(1)
    values = rng.integers(-(1 << 27), 1 << 27, 20000)
    out, ovf = fixed.rsat_flag(values, 12, 14)
    ref = np.floor(values / 4096 + 0.5)
    assert np.array_equal(out, np.clip(ref, -8192, 8191).astype(np.int64))
    assert np.array_equal(ovf, (ref < -8192) | (ref > 8191))

    # Zero shift only saturates
    assert np.array_equal(fixed.rsat([-9000, 100, 9000], 0, 14), [-8192, 100, 8191])


def test_wrap_and_sat():
    assert np.array_equal(fixed.wrap([127, 128, -129, 256], 8), [127, -128, 127, 0])
    assert np.array_equal(fixed.sat([127, 128, -129], 8), [127, 127, -128])
    assert np.array_equal(fixed.usat([-1, 5, 300], 8), [0, 5, 255])
    assert np.array_equal(fixed.uwrap([-1, 256], 8), [255, 0])


def test_cmul_against_float():
    rng = np.random.default_rng(2)
    a = rng.integers(-8192, 8192, (4, 1000))
    out_re, out_im = fixed.cmul(a[0], a[1], a[2], a[3], 12, 14)
    ref = (a[0] + 1j * a[1]) * (a[2] + 1j * a[3]) / 4096
    ref_re = np.clip(np.floor(ref.real + 0.5), -8192, 8191)
    ref_im = np.clip(np.floor(ref.imag + 0.5), -8192, 8191)
    assert np.array_equal(out_re, ref_re)
    assert np.array_equal(out_im, ref_im)


def test_pack_unpack():
    values = np.array([-8192, 8191, 0, -1, 5])
    bus = fixed.pack(values, 14)
    assert np.array_equal(fixed.unpack(bus, 5, 14), values)
    assert fixed.pack([1, -1], 4) == 0xF1
    assert np.array_equal(fixed.from_hex(fixed.to_hex(values, 14), 14), values)


def test_leading_one():
    values = np.array([0, 1, 2, 3, 1 << 20, (1 << 20) + 7])
    assert np.array_equal(fixed.leading_one(values), [-1, 0, 1, 1, 20, 20])


def test_beat_order():
    block = np.arange(256)
    beats = fixed.bin_beats(block, 4)
    assert beats.shape == (4, 64)
    assert beats[1, 2] == 2 * 4 + 1
    assert np.array_equal(fixed.bin_block(beats), block)
    times = fixed.time_beats(np.arange(160), 4)
    assert times[2, 0] == 80
    assert np.array_equal(fixed.time_block(times), np.arange(160))
    assert np.array_equal(fixed.bin_beats(block, 1)[0], block)
