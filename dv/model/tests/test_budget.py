"""Genie and variant options of the floating-point model"""
import sys
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_float  # noqa: E402
from rk_model import cpr  # noqa: E402

LEVELS = np.array([-768, -256, 256, 768])


def test_centre_fine_matches_design_on_a_steady_phase():
    rng = np.random.default_rng(3)
    count = 120 + 2 * cpr.REACH
    symbols = rng.choice(LEVELS, count) + 1j * rng.choice(LEVELS, count)
    turned = symbols * np.exp(2j * np.pi * 0.011)
    pad = np.zeros(count, dtype=bool)

    # Turn every symbol alike, so every coarse winner is the same
    design = rk_float.bps_estimate(turned, True, pad)
    centre = rk_float.bps_estimate(turned, True, pad, centre_fine=True)
    assert np.array_equal(design, centre)
    assert np.all(np.abs(design - 0.011 * 512) <= 1)


def test_centre_fine_differs_where_coarse_winners_change():
    rng = np.random.default_rng(4)
    count = 120 + 2 * cpr.REACH
    symbols = rng.choice(LEVELS, count) + 1j * rng.choice(LEVELS, count)

    # Step the phase by one coarse phase in the middle
    phase = np.where(np.arange(count) < count // 2, 0.0, 1.0 / 64)
    turned = symbols * np.exp(2j * np.pi * phase)
    pad = np.zeros(count, dtype=bool)
    design = rk_float.bps_estimate(turned, True, pad)
    centre = rk_float.bps_estimate(turned, True, pad, centre_fine=True)
    assert not np.array_equal(design, centre)


def test_ideal_timing_on_whole_samples_returns_the_samples():
    rng = np.random.default_rng(5)
    samples = rng.standard_normal(2000) + 1j * rng.standard_normal(2000)
    timing = rk_float.Tr({}, ideal=(100.0, 1.0))
    timing.push(samples, samples)
    block = timing.next_block()
    assert block is not None
    assert np.allclose(block["x"], samples[100:100 + 160], atol=1e-9)
    block = timing.next_block()
    assert np.allclose(block["y"], samples[260:260 + 160], atol=1e-9)
