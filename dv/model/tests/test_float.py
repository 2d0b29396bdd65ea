"""Floating-point model tests"""
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
import rk_ideal  # noqa: E402
from rk_model import chain, fft, mimo, tr  # noqa: E402

MEMORY = 80.0

# Error per kept symbol position against the direct reference, dB under the signal RMS:
# the worst position and the mean over all positions
FOLD_BOUND_DB = (-24.0, -42.0)

# Largest difference of a float interpolant from the bit-exact one, in output LSBs
KERNEL_TOLERANCE_LSB = 2.0

# Tracker outputs of the float and bit-exact chains, dB under the signal power
TRACKER_BOUND_DB = -30.0

# Largest difference of the bit-exact second-order tracker matrix from the float one, per component
# and in units of 1.0, and of their mean mixing behind the rotation in rad
SECOND_ORDER_MATRIX_BOUND = 2e-3
SECOND_ORDER_LAG_BOUND = 2e-3

# Largest mixing in rad of the float chain after a training-derived swap with the tracker preset
PRESET_MIXING_BOUND = 0.05


def float_equalizer_error(keep_first=36):
    """Float CD filter and equalizer (identity weights) against linear convolution and resampling."""
    config = channel.ChannelConfig(symbols=40 * 120, cd_memory=MEMORY, pulse="rrc", quantize=False, seed=5)
    out = channel.generate(config)
    stream = rk_ideal.interpolants(out.field, config.adc_rate, config.baud, 0.0)
    blocks = stream.shape[-1] // 160
    table = channel.cd_response(MEMORY, pulse="rrc")
    weights = np.zeros((4, 256), dtype=complex)
    weights[0] = weights[3] = 4096.0
    previous = np.zeros((2, 160), dtype=complex)
    seen = []
    for block in range(blocks):
        new = stream[:, block * 160:(block + 1) * 160]
        x, y = (rk_float.cd_spectrum(previous[pol], new[pol], table, fft.DEFAULT_SCALE) for pol in range(2))
        seen.append(rk_float.equalize(x, y, weights, fft.DEFAULT_SCALE))
        previous = new
    seen = np.array(seen).transpose(1, 0, 2)
    reference = rk_ideal.direct_reference(stream[:, :blocks * 160], MEMORY, pulse="rrc")

    # Compare interior blocks, after one complex gain for the transform scaling
    block = np.arange(2, blocks - 2)[:, None]
    position = np.arange(120)[None, :]
    seen = seen[:, 2:blocks - 2, :]
    expected = reference[:, 120 * block - 72 + keep_first + position]
    gain = np.vdot(seen.ravel(), expected.ravel()) / np.vdot(seen.ravel(), seen.ravel())
    rms = np.sqrt(np.mean(np.abs(expected) ** 2))
    return np.abs(gain * seen - expected) / rms


def test_equalizer_against_direct_reference():
    error = float_equalizer_error()
    worst_db = 20 * np.log10(error.max(axis=(0, 1)))
    mean_db = 10 * np.log10(np.mean(error ** 2))
    print(f"float equalizer: worst kept position {worst_db.max():.1f} dB at symbol {worst_db.argmax()}, "
          f"mean {mean_db:.1f} dB")
    assert worst_db.max() < FOLD_BOUND_DB[0]
    assert mean_db < FOLD_BOUND_DB[1]


def test_kernel_follows_the_bit_exact_interpolator():
    rng = np.random.default_rng(8)
    stream = rng.integers(-400, 400, 600)
    p = rng.integers(20, 560, 500)
    mu = rng.integers(0, 1024, 500)
    exact = tr.interpolate(stream, p, mu)
    floating = rk_float.interpolate(stream.astype(complex), p, mu / 1024.0).real
    print(f"kernel: {rk_float.KERNEL.shape[1]} taps from offset {rk_float.KERNEL_FIRST}, "
          f"largest difference {np.abs(exact - floating).max():.2f} LSB")
    assert np.abs(exact - floating).max() < KERNEL_TOLERANCE_LSB


@pytest.mark.parametrize("modulation, esn0_db", [("qpsk", 9.0), ("16qam", 16.0)])
def test_float_chain_follows_the_bit_exact_chain(modulation, esn0_db):
    config = channel.ChannelConfig(modulation=modulation, symbols=4 * channel.FRAME_SYMBOLS, esn0_db=esn0_db,
                                   cd_memory=MEMORY, pulse="rrc", frame_offset=5000, seed=21)
    out = channel.generate(config)
    table = channel.cd_table(MEMORY, pulse="rrc")
    qam16 = int(modulation == "16qam")
    cfg = {"mode_qam16": qam16, "noise_scale_value": 0x100}
    zeros = np.zeros(256, dtype=np.int64)
    exact = chain.Chain(cfg=cfg, cd_bank0=(zeros, zeros), cd_bank1=table, record=("mimo", "status")).run(
        *out.adc, events=[dict(at=0, kind="commit", tag=0, values={}), dict(at=0, kind="cd_swap", tag=0)])
    floating = rk_float.Chain(table, cfg).run(*out.adc, record=("mimo",))

    # Same locks and timing events
    for name in ("frame_lock", "eq_lock"):
        first = [next((i for i, s in enumerate(records["status"]) if s[name]), None) for records in (exact, floating)]
        print(f"{modulation}: first {name} exact {first[0]}, float {first[1]}")
        assert first[0] is not None and first[1] is not None and abs(first[0] - first[1]) <= 8
    stuffs = [sum(s["stuff_event"] for s in records["status"]) for records in (exact, floating)]
    assert abs(stuffs[0] - stuffs[1]) <= 2

    # Tracker outputs of the second half differ by the fixed-point noise only. The decisions are not
    # compared, because a cycle slip that one model takes and the other does not turns every later bit.
    half = len(floating["mimo"]) // 2
    for pol in ("x", "y"):
        bits = np.concatenate([block[pol + "_re"] + 1j * block[pol + "_im"] for block in exact["mimo"][half:]])
        values = np.concatenate([block[pol] for block in floating["mimo"][half:]])
        error_db = 10 * np.log10(np.mean(np.abs(bits - values) ** 2) / np.mean(np.abs(values) ** 2))
        print(f"{modulation}: tracker output {pol} differs by {error_db:.1f} dB")
        assert error_db < TRACKER_BOUND_DB


def tracker_spectrum(symbols, scale):
    """CD-domain bins whose identity equalizer output carries the given 120 symbols."""
    frame = np.zeros(192, dtype=complex)
    frame[36:156] = symbols
    folded = np.fft.fft(frame) / 192 * 2.0 ** rk_float.shift_sum(scale)
    return np.concatenate([folded[:128], np.zeros(64), folded[128:]])


# Turn per block of the 1 Mrad/s rotation of the targets
TARGET_TURN = 1e6 * 120 / 64e9


def tracker_lag(loop, qam16, trk_shift, rate=TARGET_TURN, blocks=1200, seed=7):
    """Mean mixing left by the float tracker behind a rotation of rate rad per block, over the last 200 blocks."""
    rng = np.random.default_rng(seed)
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-572, 572])
    scale = fft.DEFAULT_SCALE
    unit = rk_float.Mimo(qam16, scale, loop)
    lags = []
    for block in range(blocks):
        sent = rng.choice(levels, (2, 2, 120))
        sx, sy = sent[:, 0] + 1j * sent[:, 1]
        angle = rate * block
        tx = np.cos(angle) * sx - np.sin(angle) * sy
        ty = np.sin(angle) * sx + np.cos(angle) * sy
        out = unit.process(block & 0xFF, tracker_spectrum(tx, scale), tracker_spectrum(ty, scale), False, trk_shift, 0)
        if block >= blocks - 200:
            r = out["r"].reshape(2, 2) / 4096.0
            total = r @ np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
            magnitude = np.abs(total)
            lags.append(np.arctan2(magnitude[0, 1] + magnitude[1, 0], magnitude[0, 0] + magnitude[1, 1]))
    return float(np.mean(lags))


@pytest.mark.parametrize("qam16,trk_shift", [(False, 5), (True, 3)])
def test_second_order_tracker_removes_the_lag(qam16, trk_shift):
    first = tracker_lag(rk_float.FIRST_ORDER_LOOP, qam16, trk_shift)
    second = tracker_lag(rk_float.SECOND_ORDER_LOOP, qam16, trk_shift)
    print(f"qam16 {qam16} shift {trk_shift}: lag {first:+.4f} rad first order, {second:+.4f} rad second order")
    assert first > 0.03
    assert second < first / 2


def bit_exact_tracker(qam16, trk_shift, blocks=1200, seed=7):
    """Bit-exact and float second-order trackers on the same rotating symbols, with events.

    Two row exchanges (blocks 100 and 500) and a freeze of blocks 700 to 739 go to both models.
    Returns the largest matrix difference per block and the mean mixing of each model over the
    last 200 blocks.
    """
    rng = np.random.default_rng(seed)
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-572, 572])
    scale = fft.DEFAULT_SCALE
    floating = rk_float.Mimo(qam16, scale, rk_float.SECOND_ORDER_LOOP)
    exact = mimo.Mimo(qam16=qam16, scale=scale, trk_shift=trk_shift, loop="second")
    for tag in (100, 500):
        floating.exchange(tag)
        exact.exchange(tag)
    differences = []
    lags = {"float": [], "exact": []}
    for block in range(blocks):
        sent = rng.choice(levels, (2, 2, 120))
        sx, sy = sent[:, 0] + 1j * sent[:, 1]
        angle = TARGET_TURN * block
        tx = np.cos(angle) * sx - np.sin(angle) * sy
        ty = np.sin(angle) * sx + np.cos(angle) * sy
        x, y = tracker_spectrum(tx, scale), tracker_spectrum(ty, scale)
        freeze = 700 <= block < 740
        r_float = floating.process(block & 0xFF, x, y, freeze, trk_shift, 0)["r"] / 4096.0

        # Round the same spectrum to the bit-exact input
        bins = [np.round(part).astype(np.int64) for part in (x.real, x.imag, y.real, y.imag)]
        out = exact.process(block & 0xFF, *bins, freeze=freeze)
        r_exact = (out["trk_re"] + 1j * out["trk_im"]) / 4096.0
        differences.append(np.max(np.abs(np.concatenate([(r_exact - r_float).real, (r_exact - r_float).imag]))))

        if block >= blocks - 200:
            turn = np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
            for name, r in (("float", r_float), ("exact", r_exact)):
                magnitude = np.abs(r.reshape(2, 2) @ turn)
                lags[name].append(np.arctan2(magnitude[0, 1] + magnitude[1, 0], magnitude[0, 0] + magnitude[1, 1]))
    return np.array(differences), float(np.mean(lags["float"])), float(np.mean(lags["exact"]))


@pytest.mark.parametrize("qam16,trk_shift", [(False, 5), (True, 3)])
def test_bit_exact_second_order_tracker_follows_the_float_one(qam16, trk_shift):
    differences, lag_float, lag_exact = bit_exact_tracker(qam16, trk_shift)
    print(f"qam16 {qam16} shift {trk_shift}: matrix difference up to {differences.max():.5f}, "
          f"lag {lag_float:+.4f} rad float, {lag_exact:+.4f} rad bit-exact")
    assert differences.max() < SECOND_ORDER_MATRIX_BOUND
    assert abs(lag_exact - lag_float) < SECOND_ORDER_LAG_BOUND
    assert lag_exact < tracker_lag(rk_float.FIRST_ORDER_LOOP, qam16, trk_shift) / 2


def preset_mixing(preset, qam16, trk_shift, training=300, swap=700, after=64, seed=7):
    """Largest mixing of the float tracker chain over the blocks after a training-derived swap.

    The new weights are the tracker matrix of the training block on every bin, which is what a perfect fit
    gives when the weights before it are the identity.
    """
    rng = np.random.default_rng(seed)
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-572, 572])
    scale = fft.DEFAULT_SCALE
    unit = rk_float.Mimo(qam16, scale, preset=preset)
    mixing = []
    weights = np.eye(2)
    for block in range(swap + after):
        if block == training + 50:
            unit.capture(training & 0xFF)
        if block == swap - 1:
            weights = unit.captured / rk_float.TRK_ONE
            unit.shadow[...] = weights.reshape(4, 1) * 4096.0
            unit.swap(swap & 0xFF, train=True)
            weights = weights.reshape(2, 2)
        sent = rng.choice(levels, (2, 2, 120))
        sx, sy = sent[:, 0] + 1j * sent[:, 1]
        angle = TARGET_TURN * block
        tx = np.cos(angle) * sx - np.sin(angle) * sy
        ty = np.sin(angle) * sx + np.cos(angle) * sy
        out = unit.process(block & 0xFF, tracker_spectrum(tx, scale), tracker_spectrum(ty, scale), False, trk_shift, 0)
        if block >= swap:
            total = out["r"].reshape(2, 2) / 4096.0 @ weights
            total = total @ np.array([[np.cos(angle), -np.sin(angle)], [np.sin(angle), np.cos(angle)]])
            magnitude = np.abs(total)
            mixing.append(np.arctan2(magnitude[0, 1] + magnitude[1, 0], magnitude[0, 0] + magnitude[1, 1]))
    return float(np.max(mixing))


@pytest.mark.parametrize("qam16,trk_shift", [(False, 5), (True, 3)])
def test_tracker_preset_keeps_the_turn_across_a_training_swap(qam16, trk_shift):
    kept = preset_mixing({}, qam16, trk_shift)
    built = preset_mixing("built", qam16, trk_shift)
    restarted = preset_mixing(None, qam16, trk_shift)
    print(f"qam16 {qam16} shift {trk_shift}: largest mixing after the swap {kept:.4f} rad with the preset, "
          f"{built:.4f} rad with the built preset, {restarted:.4f} rad with the tracker restarted at identity")
    assert kept < PRESET_MIXING_BOUND
    assert built < PRESET_MIXING_BOUND
    assert restarted > 10 * PRESET_MIXING_BOUND


def test_register_word_rounds_and_saturates():
    assert rk_float.register_word(10.5) == 11
    assert rk_float.register_word(-10.5) == -10
    assert rk_float.register_word(2.0 ** 21) == 2 ** 20 - 1
    assert rk_float.register_word(-2.0 ** 21) == -2 ** 20


def test_cd_swap_takes_effect_at_its_tag():
    config = channel.ChannelConfig(symbols=40 * 120, cd_memory=MEMORY, pulse="rrc", seed=7)
    out = channel.generate(config)
    table = channel.cd_table(MEMORY, rolloff=config.rolloff, pulse=config.pulse)
    zeros = np.zeros(256, dtype=np.int64)
    swap_tag = 20

    # Load a table of zeros for tag 20 from the firmware call of block 5
    def firmware(chain, tag, status):
        if tag == 5:
            chain.swap_cd((zeros, zeros), swap_tag)

    records = rk_float.Chain(table, firmware=firmware).run(*out.adc, record=("mimo", "status"))
    swapped = [index for index, entry in enumerate(records["status"]) if entry.get("cd_swap")]
    assert [records["status"][index]["tag"] for index in swapped] == [swap_tag]
    levels = [np.max(np.abs(entry["t"][0])) for entry in records["mimo"]]
    assert min(levels[:swapped[0]]) > 0
    assert max(levels[swapped[0]:]) == 0
