"""Idealized receiver tests"""
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_ber  # noqa: E402
import rk_channel as channel  # noqa: E402
import rk_ideal  # noqa: E402

MEMORY = 80.0

# Worst kept position and mean over the block, dB against the signal RMS
FOLD_BOUND_DB = {"rrc": (-24.0, -42.0), "rc": (-15.0, -35.0)}


def fold_error(pulse, keep=(36, 156)):
    config = channel.ChannelConfig(symbols=40 * 120, cd_memory=MEMORY, pulse=pulse,
                                   quantize=False, seed=5)
    out = channel.generate(config)
    stream = rk_ideal.interpolants(out.field, config.adc_rate, config.baud, 0.0)
    blocks = stream.shape[-1] // 160
    stream = stream[:, :blocks * 160]
    response = channel.cd_response(MEMORY, pulse=pulse)
    blockwise = rk_ideal.equalize_blocks(stream, response, keep=keep)
    reference = rk_ideal.direct_reference(stream, MEMORY, pulse=pulse)

    # Compare interior blocks only, away from the record edges
    kept = keep[1] - keep[0]
    block = np.arange(2, blocks - 2)[:, None]
    position = np.arange(kept)[None, :]
    seen = blockwise[:, block * kept + position]
    expected = reference[:, 120 * block - 72 + keep[0] + position]
    rms = np.sqrt(np.mean(np.abs(reference) ** 2))
    error = np.abs(seen - expected) / rms
    return error


@pytest.mark.parametrize("pulse", ["rrc", "rc"])
def test_fold_discard_against_direct(pulse):
    error = fold_error(pulse)
    worst_db = 20 * np.log10(error.max(axis=(0, 1)))
    mean_db = 10 * np.log10(np.mean(error ** 2))
    print(f"{pulse}: worst position {worst_db.max():.1f} dB at {worst_db.argmax()}, mean {mean_db:.1f} dB")
    assert worst_db.max() < FOLD_BOUND_DB[pulse][0]
    assert mean_db < FOLD_BOUND_DB[pulse][1]


def test_front_discard_breaks_the_back():
    # Keeping symbols 72 to 191 leaves the back of the window to the circular wrap
    error = fold_error("rrc", keep=(72, 192))
    assert 20 * np.log10(error.max()) > 0.0


def test_fold_matches_resampling():
    rng = np.random.default_rng(2)
    spectrum = np.zeros(256, dtype=complex)
    band = np.abs(np.fft.fftfreq(256, 1.0 / 256)) < 90
    spectrum[band] = rng.normal(size=band.sum()) + 1j * rng.normal(size=band.sum())
    signal = np.fft.ifft(spectrum)
    symbols = np.fft.ifft(rk_ideal.fold(spectrum)) * 0.75
    assert np.allclose(symbols[::3], signal[::4], atol=1e-12)


@pytest.mark.parametrize("modulation, esn0_db", [("16qam", 16.0), ("qpsk", 9.0)])
def test_awgn_ber_near_theory(modulation, esn0_db):
    config = channel.ChannelConfig(modulation=modulation, symbols=2 * channel.FRAME_SYMBOLS,
                                   esn0_db=esn0_db, cd_memory=MEMORY, pulse="rrc", seed=11)
    out = channel.generate(config)
    result = rk_ideal.receive(out.adc, config)
    errors, total = rk_ideal.payload_ber(result, out, skip=200)
    ber = errors / total
    penalty = rk_ber.penalty_db(modulation, ber, esn0_db)
    print(f"{modulation} at {esn0_db} dB: BER {ber:.3e}, theory {float(rk_ber.theory(modulation, esn0_db)):.3e}, "
          f"penalty {penalty:.2f} dB")
    assert result.frame_start == 0
    assert penalty < 0.5


def test_noiseless_symbols():
    config = channel.ChannelConfig(symbols=channel.FRAME_SYMBOLS, cd_memory=MEMORY, pulse="rrc",
                                   quantize=False, frame_offset=1000, seed=12)
    out = channel.generate(config)
    result = rk_ideal.receive(out.adc, config)
    assert result.frame_start == channel.FRAME_SYMBOLS - 1000
    sent = out.symbols[:, result.index[200:-200]]
    assert np.sqrt(np.mean(np.abs(result.symbols[:, 200:-200] - sent) ** 2)) < 0.03
    assert rk_ideal.payload_ber(result, out, skip=200)[0] == 0


def test_theory_values():
    assert np.isclose(rk_ber.theory_qpsk(12.6), 1e-5, rtol=0.05)
    assert np.isclose(rk_ber.theory_16qam(16.0), 1.79e-3, rtol=0.02)
    assert np.isclose(rk_ber.required_esn0("16qam", float(rk_ber.theory_16qam(14.0))), 14.0)


def test_max_log_llr_signs():
    points = rk_ideal.constellation("16qam")
    llr = rk_ideal.demap(points, "16qam", 0.01)
    bits = (llr < 0).astype(int)
    remapped = channel.map_symbols(bits, "16qam")
    assert np.allclose(remapped, points)


def test_adaptive_equalizer_rotation_and_pdl():
    config = channel.ChannelConfig(symbols=2 * channel.FRAME_SYMBOLS, esn0_db=16.0, cd_memory=MEMORY, pulse="rrc",
                                   rotation=0.6, retardance=0.4, pdl_db=1.0, seed=3)
    out = channel.generate(config)
    result = rk_ideal.receive(out.adc, config)
    errors, total = rk_ideal.payload_ber(result, out, skip=25000)
    penalty = rk_ber.penalty_db("16qam", errors / total, 16.0)
    print(f"rotation 0.6 rad and 1 dB PDL: BER {errors / total:.3e}, penalty {penalty:.2f} dB")
    assert penalty < 0.6
