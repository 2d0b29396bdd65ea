"""Channel generator tests"""
import re
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_channel as channel  # noqa: E402

CLEAN = channel.ChannelConfig(symbols=4000, quantize=False, seed=7)


def unit_rate(config):
    # Sample exactly once per line symbol so that the field equals the symbols
    return replace(config, adc_rate=config.baud * (1 + config.ppm * 1e-6))


def table_bits(name):
    text = (ROOT / "rtl" / "rk_frame_tab.vh").read_text()
    match = re.search(rf"`define {name} (\d+)'h([0-9a-fA-F]+)", text)
    width, value = int(match.group(1)), int(match.group(2), 16)
    return [(value >> n) & 1 for n in range(width)]


@pytest.mark.parametrize("pol, name", [(0, "X"), (1, "Y")])
def test_frame_matches_table(pol, name):
    training, pilots = channel.frame_reference(pol)
    for symbols, table in ((training, f"RK_TRAIN_{name}"), (pilots, f"RK_PILOT_{name}")):
        bits = table_bits(table)
        i_bits = (symbols.real < 0).astype(int)
        q_bits = (symbols.imag < 0).astype(int)
        assert list(i_bits) == bits[0::2]
        assert list(q_bits) == bits[1::2]


def test_frame_layout_and_power():
    config = replace(CLEAN, symbols=channel.FRAME_SYMBOLS, frame_offset=100)
    out = channel.generate(unit_rate(config))
    assert out.frame_index[0] == 100
    start = channel.FRAME_SYMBOLS - 100
    training, pilots = channel.frame_reference(0)
    assert np.allclose(out.symbols[0, start:], training[:100])
    pilot_symbol = 2 * channel.BLOCK_SYMBOLS - 100
    assert np.isclose(out.symbols[0, pilot_symbol], pilots[0])
    payload_power = np.mean(np.abs(out.symbols[:, out.payload]) ** 2)
    assert abs(payload_power - 1.0) < 0.05
    assert np.allclose(np.abs(training) ** 2, 1.0)


@pytest.mark.parametrize("modulation", ["16qam", "qpsk"])
def test_mapping_gray(modulation):
    width = channel.bits_per_symbol(modulation)
    bits = np.array([[(n >> b) & 1 for b in range(width)] for n in range(1 << width)])
    points = channel.map_symbols(bits, modulation)
    assert len(set(np.round(points, 6))) == 1 << width
    distance = np.abs(points[:, None] - points[None, :])
    nearest = np.isclose(distance, distance[distance > 0].min())
    flips = np.sum(bits[:, None, :] != bits[None, :, :], axis=-1)
    assert np.all(flips[nearest] == 1)


@pytest.mark.parametrize("pulse", ["rc", "rrc"])
def test_pulse(pulse):
    out = channel.generate(unit_rate(replace(CLEAN, pulse=pulse)))
    middle = slice(200, -200)
    error = np.abs(out.field[:, middle] - out.symbols[:, middle])
    if pulse == "rc":
        assert error.max() < 1e-3
    else:
        # RRC alone is not Nyquist, so match it before sampling
        taps = channel.pulse_response(np.arange(-64, 65) / 4.0, "rrc", 0.1)
        four = channel.generate(replace(CLEAN, pulse="rrc", adc_rate=4 * CLEAN.baud))
        matched = np.convolve(four.field[0], taps[::-1], mode="same")[::4] / 4.0
        error = np.abs(matched[200:-200] - four.symbols[0, 200:matched.size - 200])
        assert error.max() < 0.03


def test_clock_offset():
    config = replace(CLEAN, ppm=200.0)
    out = channel.generate(unit_rate(config))
    assert np.abs(out.field[:, 200:-200] - out.symbols[:, 200:out.field.shape[-1] - 200]).max() < 1e-3
    wrong = channel.generate(replace(config, adc_rate=config.baud))
    drift = np.abs(wrong.field[:, 3000:3500] - wrong.symbols[:, 3000:3500]).max()
    assert drift > 0.05
    assert channel.sample_count(replace(CLEAN, symbols=10 ** 6, ppm=-200)) > channel.sample_count(
        replace(CLEAN, symbols=10 ** 6))


def test_timing_phase():
    config = unit_rate(replace(CLEAN, timing_phase=3.0))
    out = channel.generate(config)
    assert np.abs(out.field[:, 203:1000] - out.symbols[:, 200:997]).max() < 1e-3


def test_cd_group_delay():
    memory = 80.0
    config = replace(CLEAN, cd_memory=memory)
    n = 4096
    impulse = np.zeros((2, n), dtype=complex)
    impulse[:, 0] = 1.0
    response = np.fft.fft(channel.apply_cd(impulse, config)[0])
    freq = np.fft.fftfreq(n, 1.0 / config.adc_rate)
    phase = np.unwrap(np.angle(np.fft.fftshift(response)))
    delay = -np.gradient(phase, np.fft.fftshift(freq)) / (2 * np.pi) * config.adc_rate
    edge = np.argmin(np.abs(np.fft.fftshift(freq) - config.baud / 2))
    other = np.argmin(np.abs(np.fft.fftshift(freq) + config.baud / 2))
    assert abs(abs(delay[edge] - delay[other]) - memory) < 0.5


def test_cd_table():
    memory = 80.0
    re, im = channel.cd_table(memory, pulse="rc")
    assert re.max() <= 8191 and re.min() >= -8192 and im.max() <= 8191 and im.min() >= -8192
    table = re + 1j * im
    assert np.allclose(np.abs(table[:100]), 4096, atol=2)
    assert table[128] == 0
    magnitude = np.abs(table[106:129])
    assert np.all(np.diff(magnitude) <= 1)
    config = replace(CLEAN, cd_memory=memory)
    bins = np.fft.fftfreq(256, 1.0 / 256)
    k = channel.cd_constant(memory, config.adc_rate, config.baud)
    forward = np.exp(1j * np.pi * k * (bins * config.baud / 192) ** 2)
    product = forward * table / 4096
    assert np.allclose(product[np.abs(bins) < 100], 1.0, atol=1e-3)


def test_rrc_table_is_matched():
    re, im = channel.cd_table(0.0, pulse="rrc")
    power = (re ** 2 + im ** 2) / 4096.0 ** 2
    by_bin = dict(zip(np.fft.fftfreq(256, 1.0 / 256).astype(int), power))
    for offset in range(10):
        assert abs(by_bin[96 + offset] + by_bin[96 - offset] - 1.0) < 2e-3
    assert by_bin[87] > 0.99 and by_bin[-105] < 0.01


def test_rotation_static_and_rate():
    field_samples = np.stack([np.ones(1000, dtype=complex), np.zeros(1000, dtype=complex)])
    config = replace(CLEAN, rotation=np.pi / 6)
    out = channel.apply_rotation(field_samples, config)
    assert np.allclose(np.abs(out[1]) ** 2, np.sin(np.pi / 6) ** 2)
    assert np.allclose(np.sum(np.abs(out) ** 2, axis=0), 1.0)
    rate = 1e6
    config = replace(CLEAN, rotation_rate=rate)
    out = channel.apply_rotation(field_samples, config)
    time = np.arange(1000) / config.adc_rate
    assert np.allclose(np.arctan2(np.abs(out[1]), np.abs(out[0])), rate * time, atol=1e-9)
    config = replace(CLEAN, rotation=0.3, retardance=0.7)
    out = channel.apply_rotation(field_samples, config)
    assert np.allclose(out, channel.jones(0.3, 0.7) @ field_samples)


def test_pdl():
    field_samples = np.ones((2, 100), dtype=complex)
    out = channel.apply_pdl(field_samples, replace(CLEAN, pdl_db=3.0))
    assert np.isclose(10 * np.log10(np.mean(np.abs(out[0]) ** 2) / np.mean(np.abs(out[1]) ** 2)), 3.0)


def test_phase_noise():
    rng = np.random.default_rng(3)
    config = replace(CLEAN, linewidth=200e3)
    phase = channel.carrier_phase(200000, config, rng)
    expected = 2 * np.pi * config.linewidth / config.adc_rate
    assert abs(np.var(np.diff(phase)) / expected - 1.0) < 0.02


def test_frequency_offset():
    rng = np.random.default_rng(3)
    config = replace(CLEAN, freq_offset=2e9)
    phase = channel.carrier_phase(1000, config, rng)
    step = np.diff(phase).mean() / (2 * np.pi) * config.adc_rate
    assert np.isclose(step, 2e9)


def test_skew():
    rng = np.random.default_rng(4)
    lane = np.convolve(rng.normal(size=4096), np.hanning(9), mode="same")
    assert np.allclose(channel.delay_real(lane, 3.0)[10:-10], np.roll(lane, 3)[10:-10], atol=1e-9)
    half = channel.delay_real(lane, 0.5)
    again = channel.delay_real(half, 0.5)
    assert np.allclose(again, np.roll(lane, 1), atol=1e-3)
    config = replace(CLEAN, skew=(0.0, 2.0, 0.0, 0.0))
    out = channel.generate(config)
    straight = channel.generate(replace(config, skew=(0.0, 0.0, 0.0, 0.0)))
    assert np.allclose(out.adc[1][10:-10], np.roll(straight.adc[1], 2)[10:-10], atol=1e-9)


def test_awgn_level():
    esn0_db = 12.0
    config = replace(CLEAN, symbols=20000, esn0_db=esn0_db)
    noisy = channel.generate(config)
    clean = channel.generate(replace(config, esn0_db=None))
    noise = noisy.field - clean.field
    power = np.mean(np.abs(clean.field) ** 2, axis=-1)
    measured = power * config.adc_rate / config.baud / np.mean(np.abs(noise) ** 2, axis=-1)
    assert np.allclose(10 * np.log10(measured), esn0_db, atol=0.1)


def test_quantization():
    config = replace(CLEAN, quantize=True, rms=35.75, esn0_db=20.0)
    out = channel.generate(config)
    assert out.adc.dtype == np.int64
    assert out.adc.min() >= -128 and out.adc.max() <= 127
    assert abs(np.sqrt(np.mean(out.adc.astype(float) ** 2)) - 35.75) < 0.5
    loud = channel.generate(replace(config, rms=90.0))
    assert loud.clipped > 0
    assert np.count_nonzero(np.abs(loud.adc) >= 127) >= loud.clipped


def test_mode_switch():
    config = unit_rate(replace(CLEAN, modulation="qpsk", switch_symbol=2000))
    out = channel.generate(config)
    early = np.abs(out.symbols[:, 300:2000][:, out.payload[300:2000]])
    late = np.abs(out.symbols[:, 2000:][:, out.payload[2000:]])
    assert np.allclose(early, 1.0)
    assert len(np.unique(np.round(late, 6))) == 3
    assert out.bits.shape[-1] == 4


@pytest.mark.parametrize("offset", [4e9, -4e9])
def test_frequency_offset_range_edge(offset):
    config = replace(CLEAN, freq_offset=offset, symbols=2000)
    out = channel.generate(config)
    clean = channel.generate(replace(config, freq_offset=0.0))
    ratio = out.field[0] / np.where(np.abs(clean.field[0]) > 1e-3, clean.field[0], 1.0)
    step = np.angle(ratio[1:] * np.conj(ratio[:-1]))
    usable = (np.abs(clean.field[0][1:]) > 0.1) & (np.abs(clean.field[0][:-1]) > 0.1)
    measured = np.median(step[usable]) / (2 * np.pi) * config.adc_rate
    assert abs(measured - offset) < 1e3


def test_rotation_start_angle_with_rate():
    field_samples = np.stack([np.ones(2000, dtype=complex), np.zeros(2000, dtype=complex)])
    start = np.deg2rad(40.0)
    config = replace(CLEAN, rotation=start, rotation_rate=1e6)
    out = channel.apply_rotation(field_samples, config)
    angle = np.arctan2(np.abs(out[1]), np.abs(out[0]))
    time = np.arange(2000) / config.adc_rate
    assert np.isclose(angle[0], start)
    assert np.allclose(angle, start + 1e6 * time, atol=1e-9)


def test_loss_of_signal_stretch():
    config = replace(CLEAN, quantize=True, esn0_db=20.0, symbols=6000,
                     los=((2000, 1500, 0.0), (5000, 500, 0.02)))
    out = channel.generate(config)
    normal = channel.generate(replace(config, los=()))
    assert np.all(out.adc[:, 2000:3500] == 0)
    assert np.abs(out.adc[:, 5000:5500]).max() <= 6
    # The level is set outside the stretches, so the rest moves by at most one code
    assert np.abs(out.adc[:, :2000] - normal.adc[:, :2000]).max() <= 1
    assert abs(np.sqrt(np.mean(out.adc[:, :2000].astype(float) ** 2)) - config.rms) < 1.5


def test_clip_bursts():
    config = replace(CLEAN, quantize=True, esn0_db=20.0, symbols=6000, clip_bursts=((1000, 300, 4.0),))
    out = channel.generate(config)
    normal = channel.generate(replace(config, clip_bursts=()))
    burst = out.adc[:, 1000:1300]
    assert np.count_nonzero((burst == 127) | (burst == -128)) > 0.3 * burst.size
    assert np.abs(out.adc[:, 1300:] - normal.adc[:, 1300:]).max() <= 1
    assert out.clipped > 0.3 * burst.size


def test_false_training():
    config = unit_rate(replace(CLEAN, symbols=channel.FRAME_SYMBOLS, frame_offset=channel.FRAME_SYMBOLS - 9000,
                               false_training=3000))
    out = channel.generate(config)
    for pol in range(2):
        training, _ = channel.frame_reference(pol)
        assert np.allclose(out.symbols[pol, 3000:3240], training)
        assert np.allclose(out.symbols[pol, 9000:9240], training)
    assert not out.payload[3000:3240].any()
    assert out.payload[2999] and out.payload[3241]
    with pytest.raises(ValueError):
        channel.generate(replace(config, false_training=8900))


def test_true_response():
    bins = np.fft.fftfreq(256, 1.0 / 256)
    plain = channel.true_response(replace(CLEAN, pulse="rc"), bins)
    assert np.allclose(plain[:, 0, 1], 0.0) and np.allclose(plain[:, 0, 0], plain[:, 1, 1])
    assert np.isclose(abs(plain[0, 0, 0]), 1.0) and abs(plain[128, 0, 0]) < 1e-12

    # Dispersion against the compensation table, rotation and PDL as Jones matrices
    config = replace(CLEAN, pulse="rc", cd_memory=80.0, rotation=0.4, retardance=0.2, pdl_db=3.0)
    response = channel.true_response(config, bins)
    compensated = response * channel.cd_response(80.0, pulse="rc")[:, None, None]
    matrix = np.diag([1.0, 10 ** (-0.15)]) @ channel.jones(0.4, 0.2)
    band = np.abs(bins) < 80
    assert np.allclose(compensated[band], matrix[None] * plain[band, 0, 0][:, None, None], atol=1e-3)

    # A carrier offset moves the response by whole bins
    step = 4.0 / 3.0 * CLEAN.baud / 256
    moved = channel.true_response(replace(CLEAN, pulse="rc", freq_offset=6 * step), bins)
    assert np.allclose(np.roll(plain[:, 0, 0], 6), moved[:, 0, 0])
