"""CD filter model tests"""

import numpy as np

from rk_model import cdc, fft


def random_table(rng, count=256, magnitude=4096):
    phase = rng.uniform(0, 2 * np.pi, count)
    gain = rng.uniform(0.5, 1.0, count) * magnitude
    return np.round(gain * np.cos(phase)).astype(np.int64), np.round(gain * np.sin(phase)).astype(np.int64)


def test_window_rule():
    stream = np.arange(3 * 160).reshape(3, 160) - 200
    wins = cdc.windows(stream)
    assert np.all(wins[0, :96] == 0)
    assert np.array_equal(wins[0, 96:], stream[0])
    assert np.array_equal(wins[1, :96], stream[0, 64:])
    assert np.array_equal(wins[2, 96:], stream[2])


def test_against_float_reference():
    rng = np.random.default_rng(5)
    coef_re, coef_im = random_table(rng)
    stream_re = rng.integers(-1500, 1501, (20, 160))
    stream_im = rng.integers(-1500, 1501, (20, 160))
    win_re, win_im = cdc.windows(stream_re), cdc.windows(stream_im)
    out_re, out_im = cdc.filter_spectrum(win_re, win_im, coef_re, coef_im, 0x55)
    _, _, ovf = fft.fwd256(win_re, win_im, 0x55)
    ref = np.fft.fft(win_re + 1j * win_im, axis=-1) / 16 * (coef_re + 1j * coef_im) / 4096
    bound = fft.error_bound("fwd", 0x55) * np.abs(coef_re + 1j * coef_im) / 4096 + 0.71
    error = np.abs(out_re + 1j * out_im - ref)
    print(f"cdc: worst error {error[~ovf].max():.2f} LSB")
    assert np.all(error[~ovf] <= bound)


def test_swap_and_commit():
    rng = np.random.default_rng(6)
    unit = cdc.Cdc()
    ones = np.full(256, 4096)
    zeros = np.zeros(256, dtype=np.int64)
    unit.load_bank(0, ones, zeros)
    unit.load_bank(1, zeros, ones)
    unit.swap(3)
    unit.commit(4, 0xFF)
    banks, done, scales = [], [], []
    for tag in range(7):
        data = [rng.integers(-500, 500, 160) for _ in range(4)]
        out = unit.process(tag, *data)
        banks.append(out["bank"])
        done.append(out["swap_done"])
        scales.append(out["scale"])
    assert banks == [0, 0, 0, 1, 1, 1, 1]
    assert done == [False, False, False, True, False, False, False]
    assert scales == [0x55] * 4 + [0xFF] * 3


def test_bank_j_rotates_spectrum():
    rng = np.random.default_rng(7)
    unit = cdc.Cdc()
    ones = np.full(256, 4096)
    zeros = np.zeros(256, dtype=np.int64)
    unit.load_bank(0, ones, zeros)
    unit.load_bank(1, zeros, ones)
    unit.swap(1)
    data0 = [rng.integers(-500, 500, 160) for _ in range(4)]
    data1 = [rng.integers(-500, 500, 160) for _ in range(4)]
    unit.process(0, *data0)
    out = unit.process(1, *data1)
    win_re = cdc.window(data0[0], data1[0])
    win_im = cdc.window(data0[1], data1[1])
    spec_re, spec_im, _ = fft.fwd256(win_re, win_im, 0x55)
    assert np.array_equal(out["x_re"], -spec_im)
    assert np.array_equal(out["x_im"], spec_re)
