"""Transform model tests"""

import re

import numpy as np
import pytest

from conftest import REPO_ROOT
from rk_model import fft, fixed


def header_table(name):
    text = (REPO_ROOT / "rtl" / "rk_twiddle_tab.vh").read_text()
    body = text.split(f"function [2*14-1:0] {name};")[1].split("endfunction")[0]
    rows = re.findall(r"(\d+): \w+ = \{14'd(\d+), 14'd(\d+)\};", body)
    values = np.array([(int(a), int(b)) for _, a, b in rows], dtype=np.int64)
    return fixed.wrap(values[:, 0], 14), fixed.wrap(values[:, 1], 14)


def test_twiddles_match_header():
    for name, ref_re, ref_im in (("rk_tw256", fft.T256_RE, fft.T256_IM),
                                 ("rk_tw192i", fft.T192I_RE, fft.T192I_IM)):
        print(f"comparing {name} with rtl/rk_twiddle_tab.vh")
        table_re, table_im = header_table(name)
        assert np.array_equal(table_re, ref_re)
        assert np.array_equal(table_im, ref_im)


def test_page_bounds():
    assert fft.error_bound("fwd", 0x55) == pytest.approx(46.5, abs=0.1)
    assert fft.error_bound("inv", 0x55) == pytest.approx(52.0, abs=0.1)
    assert fft.error_bound("fwd", 0xFF) == pytest.approx(3.6, abs=0.1)
    assert fft.error_bound("inv", 0xFF) == pytest.approx(3.6, abs=0.1)


def random_blocks(rng, count, points, amplitude):
    return (rng.integers(-amplitude, amplitude + 1, (count, points)),
            rng.integers(-amplitude, amplitude + 1, (count, points)))


@pytest.mark.parametrize("scale", [0x55, 0xFF, 0xAA, 0x00])
def test_fwd256_against_numpy(scale):
    rng = np.random.default_rng(10 + scale)
    amplitude = {0x55: 2000, 0xFF: 8191, 0xAA: 2000, 0x00: 40}[scale]
    x_re, x_im = random_blocks(rng, 200, 256, amplitude)
    out_re, out_im, ovf = fft.fwd256(x_re, x_im, scale)
    total = sum(int(s) for s in fft.stage_shifts(scale))
    ref = np.fft.fft(x_re + 1j * x_im, axis=-1) / 2 ** total
    error = np.abs(out_re + 1j * out_im - ref)
    bound = fft.error_bound("fwd", scale)
    print(f"fwd256 scale {scale:#04x}: worst error {error[~ovf].max():.2f} LSB, bound {bound:.1f}, "
          f"{ovf.sum()} blocks saturated")
    assert not ovf.all()
    assert error[~ovf].max() <= bound


@pytest.mark.parametrize("scale", [0x55, 0xFF, 0x00])
def test_inv192_against_numpy(scale):
    rng = np.random.default_rng(20 + scale)
    amplitude = {0x55: 2000, 0xFF: 8191, 0x00: 40}[scale]
    x_re, x_im = random_blocks(rng, 200, 192, amplitude)
    out_re, out_im, ovf = fft.inv192(x_re, x_im, scale)
    total = sum(int(s) for s in fft.stage_shifts(scale))
    ref = 192 * np.fft.ifft(x_re + 1j * x_im, axis=-1) / 2 ** total
    error = np.abs(out_re + 1j * out_im - ref)
    bound = fft.error_bound("inv", scale)
    print(f"inv192 scale {scale:#04x}: worst error {error[~ovf].max():.2f} LSB, bound {bound:.1f}, "
          f"{ovf.sum()} blocks saturated")
    assert not ovf.all()
    assert error[~ovf].max() <= bound


def test_impulse_and_tone():
    x_re = np.zeros(256, dtype=np.int64)
    x_im = np.zeros(256, dtype=np.int64)
    x_re[0] = 4096
    out_re, out_im, ovf = fft.fwd256(x_re, x_im, 0x55)
    assert not ovf
    assert np.all(out_re == 256) and np.all(out_im == 0)

    # A tone at bin 3 lands in bin 3 only
    n = np.arange(256)
    tone = 400 * np.exp(2j * np.pi * 3 * n / 256)
    out_re, out_im, _ = fft.fwd256(np.round(tone.real), np.round(tone.imag), 0x55)
    magnitude = np.abs(out_re + 1j * out_im)
    assert np.argmax(magnitude) == 3
    assert abs(magnitude[3] - 400 * 256 / 16) < 10


def test_saturation_flag():
    x_re = np.full((2, 256), 8191)
    x_im = np.zeros((2, 256), dtype=np.int64)
    x_re[1] = 0
    _, _, ovf = fft.fwd256(x_re, x_im, 0x00)
    assert ovf.tolist() == [True, False]


def test_per_block_scale():
    rng = np.random.default_rng(3)
    x_re, x_im = random_blocks(rng, 3, 256, 3000)
    scales = np.array([0x55, 0xFF, 0x56])
    out_re, out_im, _ = fft.fwd256(x_re, x_im, scales)
    for block, scale in enumerate(scales):
        one_re, one_im, _ = fft.fwd256(x_re[block], x_im[block], int(scale))
        assert np.array_equal(one_re, out_re[block]) and np.array_equal(one_im, out_im[block])


def test_conjugate_transforms():
    rng = np.random.default_rng(4)
    x_re, x_im = random_blocks(rng, 50, 192, 2000)
    out_re, out_im, ovf = fft.fwd192(x_re, x_im, 0x55)
    ref = np.fft.fft(x_re + 1j * x_im, axis=-1) / 16
    assert np.abs(out_re + 1j * out_im - ref)[~ovf].max() <= fft.error_bound("inv", 0x55)
    x_re, x_im = random_blocks(rng, 50, 256, 2000)
    out_re, out_im, ovf = fft.inv256(x_re, x_im, 0x55)
    ref = 256 * np.fft.ifft(x_re + 1j * x_im, axis=-1) / 16
    assert np.abs(out_re + 1j * out_im - ref)[~ovf].max() <= fft.error_bound("fwd", 0x55)
