"""Inversion model tests"""

import re

import numpy as np

from conftest import REPO_ROOT
from rk_model import cdiv


def test_seed_table():
    assert cdiv.SEED_TABLE.tolist() == [14513, 11619, 9511, 7929, 6711, 5754, 4987, 4365]


def test_recip_all_operands():
    x = np.arange(8192, 16384)
    y = cdiv.recip(x)
    error = np.abs(y - 2.0 ** 27 / x)
    seed_error = np.abs(cdiv.seed(x) * x / 2.0 ** 27 - 1)
    print(f"recip: worst error {error.max():.3f} LSB, seed error 2^{np.log2(seed_error.max()):.2f}")
    assert error.max() <= 1.0
    assert seed_error.max() < 2.0 ** -8.1


def unitary(rng, count):
    z = rng.normal(size=(count, 2, 2)) + 1j * rng.normal(size=(count, 2, 2))
    q, r = np.linalg.qr(z)
    return q * (np.diagonal(r, axis1=1, axis2=2) / np.abs(np.diagonal(r, axis1=1, axis2=2)))[:, None, :]


def quantize(h):
    flat = h.reshape(-1, 4)
    return np.round(flat.real * 4096).astype(np.int64), np.round(flat.imag * 4096).astype(np.int64)


def identity_error(h_re, h_im, w_re, w_im):
    h = (h_re + 1j * h_im).reshape(-1, 2, 2) / 4096
    w = (w_re + 1j * w_im).reshape(-1, 2, 2) / 4096
    product = w @ h - np.eye(2)
    return np.maximum(np.abs(product.real), np.abs(product.imag)).max(axis=(1, 2))


def test_conditioned_set():
    rng = np.random.default_rng(9)
    count = 20000
    kappa = rng.uniform(1, 8, count)
    scale = np.exp(rng.uniform(np.log(0.1), np.log(2.0), count))
    u, v = unitary(rng, count), unitary(rng, count)
    diag = np.zeros((count, 2, 2), dtype=complex)
    diag[:, 0, 0] = 1
    diag[:, 1, 1] = 1 / kappa
    h = scale[:, None, None] * (u @ diag @ v)
    h_re, h_im = quantize(h)
    inverse = np.linalg.inv((h_re + 1j * h_im).reshape(-1, 2, 2) / 4096).reshape(-1, 4)
    keep = ((np.abs(h_re).max(1) < 1.75 * 4096) & (np.abs(h_im).max(1) < 1.75 * 4096)
            & (np.abs(inverse.real).max(1) < 1.75) & (np.abs(inverse.imag).max(1) < 1.75))
    h_re, h_im = h_re[keep], h_im[keep]
    w_re, w_im, flag = cdiv.invert(h_re, h_im)
    exact = np.linalg.inv((h_re + 1j * h_im).reshape(-1, 2, 2) / 4096)
    small = np.maximum(np.abs(exact.real), np.abs(exact.imag)).max(axis=(1, 2)) < 1.95
    error = identity_error(h_re, h_im, w_re, w_im)
    print(f"cdiv: {keep.sum()} matrices, {flag.sum()} flagged, worst error 2^{np.log2(error[~flag].max()):.2f}")
    assert not np.any(flag & small)
    assert error[~flag].max() <= 2.0 ** -9


def test_full_range_set():
    rng = np.random.default_rng(10)
    h_re = rng.integers(-8192, 8192, (20000, 4)) >> rng.integers(0, 4, (20000, 1))
    h_im = rng.integers(-8192, 8192, (20000, 4)) >> rng.integers(0, 4, (20000, 1))
    w_re, w_im, flag = cdiv.invert(h_re, h_im)
    error = identity_error(h_re, h_im, w_re, w_im)
    print(f"cdiv full range: {flag.sum()} flagged, worst error 2^{np.log2(error[~flag].max()):.2f}")
    assert error[~flag].max() <= 2.0 ** -9


def test_singular_set():
    zero = np.zeros((1, 4), dtype=np.int64)
    w_re, w_im, flag = cdiv.invert(zero, zero)
    assert flag.all() and np.all(w_re == 8191) and np.all(w_im == 8191)
    rank_one = np.array([[4096, 2048, 8192 - 1, 4095]])
    _, _, flag = cdiv.invert(rank_one, np.zeros_like(rank_one))
    assert flag.all()


def test_identity_and_diagonal():
    h_re = np.array([[4096, 0, 0, 4096], [8191, 0, 0, 3072]])
    h_im = np.zeros_like(h_re)
    w_re, w_im, flag = cdiv.invert(h_re, h_im)
    assert not flag.any()
    assert w_re[0].tolist() == [4096, 0, 0, 4096]
    assert abs(w_re[1, 0] - 2048) <= 1 and abs(w_re[1, 3] - 5461) <= 1
    assert np.all(w_im == 0)


def test_seed_table_matches_header():
    text = (REPO_ROOT / "rtl" / "rk_recip_seed.vh").read_text()
    entries = {int(i): int(v) for i, v in re.findall(r"`define RK_RECIP_SEED_(\d) 14'd(\d+)", text)}
    assert [entries[i] for i in range(8)] == cdiv.SEED_TABLE.tolist()
