"""Demapper model tests"""

import numpy as np

from rk_model import demap


def test_page_example():
    out = demap.llr(np.array([300]), np.array([0]), 0x100, True)
    assert out[0, 0] == 2 and out[0, 2] == 2
    assert out[0, 1] == 0 and out[0, 3] == 4


def test_against_float_max_log():
    rng = np.random.default_rng(8)
    levels = np.array([-768, -256, 256, 768])
    bits_sign = np.array([1, 1, 0, 0])
    bits_mag = np.array([1, 0, 0, 1])
    values = rng.integers(-1100, 1101, 5000)
    sigma2 = 256.0 * 65536 / 0x40
    out = demap.llr(values, np.zeros_like(values), 0x40, True)
    distance = (values[:, None] - levels[None, :]) ** 2
    for column, bits in ((0, bits_sign), (2, bits_mag)):
        ref = (distance[:, bits == 1].min(1) - distance[:, bits == 0].min(1)) / (2 * sigma2)
        expected = np.clip(np.floor(ref + 0.5), -15, 15)
        assert np.array_equal(out[:, column], expected)


def test_qpsk_against_float():
    values = np.arange(-2048, 2048, 7)
    out = demap.llr(values, -values, 0x200, False)
    sigma2 = 256.0 * 65536 / 0x200
    ref = ((values + 572.0) ** 2 - (values - 572.0) ** 2) / (2 * sigma2)
    scale = (572 * 0x200 + 128) >> 8
    assert np.all(np.abs(out[:, 0] - np.clip(ref, -15, 15)) <= 0.5 + abs(scale - 572 * 2) * 2048 / 32768)
    assert np.all(out[:, 2:] == 0)
    assert out.min() >= -15 and out.max() <= 15


def test_sideband_and_commit():
    unit = demap.Demap(qam16=False)
    unit.commit(3, True)
    zeros = np.zeros(120, dtype=np.int64)
    modes, done = [], []
    for tag in range(6):
        out = unit.process(tag, zeros, zeros, zeros, zeros, True, 70, 2)
        modes.append(out["qam16"])
        done.append(out["commit_done"])
        if tag == 2:
            assert out["sof"] and out["sof_pos"] == 70
        else:
            assert not out["sof"]
    assert modes == [False] * 3 + [True] * 3
    assert done == [False, False, False, True, False, False]
    assert demap.beat_sideband(True, 70, 4) == ([False, False, True, False], [0, 0, 10, 0])
    assert demap.beat_sideband(True, 70, 1) == ([True], [70])
    assert demap.block_sof(2, True, 120, 2) == (False, 0)
    assert demap.pack_llrs([[1, -1, 0, 15]]) == 0x1 | (0x1F << 5) | (15 << 15)


def test_scale_select_and_estimates():
    unit = demap.Demap(qam16=True, noise_ovr=True, noise_scale=0x100)
    unit.commit(2, True, noise_ovr=False)
    unit.estimate(1, 0x200, 0x300)
    unit.estimate(4, 0x400, 0x500)
    values = np.full(120, 300, dtype=np.int64)
    scales = []
    for tag in range(6):
        out = unit.process(tag, values, values, values, values)
        scales.append((out["scale_x"], out["scale_y"]))
    # The second estimate replaced the first, and the select moved at the commit tag
    assert scales == [(0x100, 0x100)] * 2 + [(0x100, 0x100)] * 2 + [(0x400, 0x500)] * 2
    assert out["llr_x"][0, 0] == (300 * 0x400 + 16384) >> 15
