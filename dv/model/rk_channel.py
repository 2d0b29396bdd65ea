"""Rockford-DSP channel generator"""
from dataclasses import dataclass, field

import numpy as np

from rk_model import frame

ADC_RATE = 85.35e9
BAUD = 64e9
FRAME_BLOCKS = 128
BLOCK_SYMBOLS = 120
FRAME_SYMBOLS = FRAME_BLOCKS * BLOCK_SYMBOLS
TRAIN_SYMBOLS = 240
FWD_POINTS = 256
COEF_FRAC = 12
COEF_W = 14
ADC_MIN = -128
ADC_MAX = 127

# Per-dimension 16QAM levels, index = (sign bit, outer bit)
QAM16_LEVELS = np.array([[1.0, 3.0], [-1.0, -3.0]])
QAM16_NORM = 1.0 / np.sqrt(10.0)
QPSK_NORM = 1.0 / np.sqrt(2.0)


@dataclass
class ChannelConfig:
    modulation: str = "16qam"
    symbols: int = 2 * FRAME_SYMBOLS
    frame_offset: int = 0
    pulse: str = "rc"
    rolloff: float = 0.1
    pulse_span: int = 64
    adc_rate: float = ADC_RATE
    baud: float = BAUD
    ppm: float = 0.0
    timing_phase: float = 0.0
    cd_memory: float = 0.0
    rotation: float = 0.0
    retardance: float = 0.0
    rotation_rate: float = 0.0
    linewidth: float = 0.0
    freq_offset: float = 0.0
    skew: tuple = (0.0, 0.0, 0.0, 0.0)
    pdl_db: float = 0.0
    esn0_db: float = None
    switch_symbol: int = None
    clip_bursts: tuple = ()
    los: tuple = ()
    false_training: int = None
    false_crossed: bool = False
    blank_trainings: tuple = ()
    rms: float = 35.75
    quantize: bool = True
    seed: int = 1


@dataclass
class ChannelOutput:
    config: ChannelConfig
    adc: np.ndarray
    field: np.ndarray
    symbols: np.ndarray
    bits: np.ndarray
    payload: np.ndarray
    frame_index: np.ndarray
    scale: float
    clipped: int
    extra: dict = field(default_factory=dict)


def frame_reference(pol):
    """Training (240) and pilot (126) symbols of one polarization, unit power."""
    name = "xy"[pol]
    train_re, train_im = frame.training(name, level=1)
    pilot_re, pilot_im = frame.pilots(name, level=1)
    return ((train_re + 1j * train_im) * QPSK_NORM, (pilot_re + 1j * pilot_im) * QPSK_NORM)


def frame_layout():
    """Per frame symbol: 0 payload, 1 training, 2 pilot, and the reference index."""
    kind = np.zeros(FRAME_SYMBOLS, dtype=np.int64)
    index = np.zeros(FRAME_SYMBOLS, dtype=np.int64)
    kind[:TRAIN_SYMBOLS] = 1
    index[:TRAIN_SYMBOLS] = np.arange(TRAIN_SYMBOLS)
    pilots = np.arange(2, FRAME_BLOCKS) * BLOCK_SYMBOLS
    kind[pilots] = 2
    index[pilots] = np.arange(FRAME_BLOCKS - 2)
    return kind, index


def bits_per_symbol(modulation):
    return 4 if modulation == "16qam" else 2


def map_symbols(bits, modulation):
    """Map bits b0 to b3 (I sign, Q sign, I outer, Q outer), or b0 and b1 for QPSK."""
    if modulation == "16qam":
        i = QAM16_LEVELS[bits[..., 0], bits[..., 2]]
        q = QAM16_LEVELS[bits[..., 1], bits[..., 3]]
        return (i + 1j * q) * QAM16_NORM
    i = 1.0 - 2.0 * bits[..., 0]
    q = 1.0 - 2.0 * bits[..., 1]
    return (i + 1j * q) * QPSK_NORM


def transmit(config, rng):
    """Frame the payload of both polarizations from config.frame_offset on.

    With false_training set, one copy of the training of each polarization
    replaces the payload and pilots from that symbol on, on the other
    polarization with false_crossed. It must not overlap a real training.
    """
    count = config.symbols
    width = 4 if config.switch_symbol is not None else bits_per_symbol(config.modulation)
    bits = rng.integers(0, 2, size=(2, count, width))
    symbols = map_symbols(bits[..., :bits_per_symbol(config.modulation)], config.modulation)
    if config.switch_symbol is not None:
        # Payload from switch_symbol on is 16QAM whatever the starting mode
        late = slice(config.switch_symbol, None)
        symbols[:, late] = map_symbols(bits[:, late], "16qam")

    kind, index = frame_layout()
    frame_index = (config.frame_offset + np.arange(count)) % FRAME_SYMBOLS
    payload = kind[frame_index] == 0
    # Leave the payload in place of the trainings numbered in blank_trainings, counted from the first whole one
    blank = np.zeros(count, dtype=bool)
    starts = np.flatnonzero(frame_index == 0)
    for number in config.blank_trainings:
        blank[starts[number]:starts[number] + TRAIN_SYMBOLS] = True
    for pol in range(2):
        training, pilots = frame_reference(pol)
        train = (kind[frame_index] == 1) & ~blank
        pilot = kind[frame_index] == 2
        symbols[pol, train] = training[index[frame_index[train]]]
        symbols[pol, pilot] = pilots[index[frame_index[pilot]]]

    # Insert the decoy training
    if config.false_training is not None:
        start = config.false_training
        span = slice(start, start + TRAIN_SYMBOLS)
        if start < 0 or start + TRAIN_SYMBOLS > count or (kind[frame_index[span]] == 1).any():
            raise ValueError(f"false training at symbol {start} overlaps a training or the end")
        for pol in range(2):
            symbols[pol, span] = frame_reference(1 - pol if config.false_crossed else pol)[0]
        payload[span] = False
    return symbols, bits, payload, frame_index


def pulse_response(t, pulse, rolloff):
    """Raised-cosine or root-raised-cosine pulse at t in symbol periods."""
    t = np.asarray(t, dtype=float)
    beta = rolloff
    if pulse == "rc":
        out = np.sinc(t) * np.cos(np.pi * beta * t)
        denom = 1.0 - (2.0 * beta * t) ** 2
        edge = np.abs(denom) < 1e-10
        out = np.where(edge, np.pi / 4 * np.sinc(1.0 / (2 * beta)),
                       out / np.where(edge, 1.0, denom))
        return out
    if pulse == "rrc":
        num = np.sin(np.pi * t * (1 - beta)) + 4 * beta * t * np.cos(np.pi * t * (1 + beta))
        denom = np.pi * t * (1 - (4 * beta * t) ** 2)
        zero = np.abs(t) < 1e-12
        edge = np.abs(np.abs(t) - 1.0 / (4 * beta)) < 1e-10
        safe = np.where(zero | edge, 1.0, denom)
        out = num / safe
        out = np.where(zero, 1.0 - beta + 4 * beta / np.pi, out)
        edge_value = beta / np.sqrt(2) * ((1 + 2 / np.pi) * np.sin(np.pi / (4 * beta))
                                          + (1 - 2 / np.pi) * np.cos(np.pi / (4 * beta)))
        return np.where(edge, edge_value, out)
    raise ValueError(f"unknown pulse {pulse}")


def shape(symbols, times, config):
    """Pulse-shaped field at times given in line symbol periods."""
    span = config.pulse_span
    out = np.zeros(symbols.shape[:-1] + times.shape, dtype=complex)
    count = symbols.shape[-1]
    chunk = 1 << 15
    for start in range(0, times.size, chunk):
        t = times[start:start + chunk]
        centre = np.floor(t).astype(np.int64)
        taps = centre[:, None] + np.arange(-span, span + 1)[None, :]
        weight = pulse_response(t[:, None] - taps, config.pulse, config.rolloff)
        valid = (taps >= 0) & (taps < count)
        weight = np.where(valid, weight, 0.0)
        gathered = symbols[..., np.clip(taps, 0, count - 1)]
        out[..., start:start + chunk] = np.sum(gathered * weight, axis=-1)
    return out


def cd_constant(memory, adc_rate, baud):
    """Quadratic phase constant K (s/Hz) with a group-delay spread of memory samples over baud."""
    return memory / adc_rate / baud


def apply_cd(field_samples, config):
    if config.cd_memory == 0:
        return field_samples
    n = field_samples.shape[-1]
    freq = np.fft.fftfreq(n, 1.0 / config.adc_rate)
    k = cd_constant(config.cd_memory, config.adc_rate, config.baud)
    response = np.exp(1j * np.pi * k * freq ** 2)
    return np.fft.ifft(np.fft.fft(field_samples, axis=-1) * response, axis=-1)


def jones(angle, retardance):
    c, s = np.cos(angle), np.sin(angle)
    phase = np.exp(1j * retardance)
    return np.array([[c, -s * np.conj(phase)], [s * phase, c]])


def apply_rotation(field_samples, config):
    if config.rotation == 0 and config.retardance == 0 and config.rotation_rate == 0:
        return field_samples
    time = np.arange(field_samples.shape[-1]) / config.adc_rate
    angle = config.rotation + config.rotation_rate * time
    c, s = np.cos(angle), np.sin(angle)
    phase = np.exp(1j * config.retardance)
    x, y = field_samples
    return np.stack([c * x - s * np.conj(phase) * y, s * phase * x + c * y])


def apply_pdl(field_samples, config):
    if config.pdl_db == 0:
        return field_samples
    out = field_samples.copy()
    out[1] *= 10.0 ** (-config.pdl_db / 20.0)
    return out


def carrier_phase(count, config, rng):
    time = np.arange(count) / config.adc_rate
    phase = 2 * np.pi * config.freq_offset * time
    if config.linewidth > 0:
        steps = rng.normal(0.0, np.sqrt(2 * np.pi * config.linewidth / config.adc_rate), count)
        phase = phase + np.cumsum(steps)
    return phase


def delay_real(lane, delay):
    """Delay a real lane by a fractional number of samples (circular)."""
    if delay == 0:
        return lane
    freq = np.fft.rfftfreq(lane.size)
    return np.fft.irfft(np.fft.rfft(lane) * np.exp(-2j * np.pi * freq * delay), n=lane.size)


def add_noise(field_samples, config, rng, power):
    if config.esn0_db is None:
        return field_samples
    esn0 = 10.0 ** (config.esn0_db / 10.0)
    sigma2 = power * config.adc_rate / config.baud / esn0
    noise = rng.normal(0.0, 1.0, field_samples.shape) + 1j * rng.normal(0.0, 1.0, field_samples.shape)
    return field_samples + noise * np.sqrt(sigma2[:, None] / 2.0)


def stretch_mask(count, stretches):
    """Samples covered by (first sample, length, ...) stretches."""
    mask = np.zeros(count, dtype=bool)
    for stretch in stretches:
        mask[int(stretch[0]):int(stretch[0]) + int(stretch[1])] = True
    return mask


def apply_los(lanes, config):
    """Scale the input by the level of each (first sample, length, level) stretch."""
    out = lanes.copy()
    for first, length, level in config.los:
        out[:, int(first):int(first) + int(length)] *= level
    return out


def apply_clip_bursts(lanes, config):
    """Raise the gain by the factor of each (first sample, length, gain) burst, ahead of the converter."""
    out = lanes.copy()
    for first, length, gain in config.clip_bursts:
        out[:, int(first):int(first) + int(length)] *= gain
    return out


def quantize(lanes, config, reference=None):
    # Set the level from the samples outside loss of signal and clip bursts
    level = lanes if reference is None else lanes[:, reference]
    scale = config.rms / np.sqrt(np.mean(level ** 2))
    scaled = np.round(lanes * scale)
    clipped = int(np.count_nonzero((scaled < ADC_MIN) | (scaled > ADC_MAX)))
    return np.clip(scaled, ADC_MIN, ADC_MAX).astype(np.int64), scale, clipped


def sample_count(config):
    return int(np.floor(config.symbols * config.adc_rate / (config.baud * (1 + config.ppm * 1e-6))))


def generate(config):
    """Run the transmitter and the channel, return ADC codes (XI, XQ, YI, YQ) and references."""
    rng = np.random.default_rng(config.seed)
    symbols, bits, payload, frame_index = transmit(config, rng)

    count = sample_count(config)
    line_baud = config.baud * (1 + config.ppm * 1e-6)
    times = np.arange(count) * line_baud / config.adc_rate - config.timing_phase
    samples = shape(symbols, times, config)

    samples = apply_cd(samples, config)
    samples = apply_rotation(samples, config)
    samples = apply_pdl(samples, config)
    samples = samples * np.exp(1j * carrier_phase(count, config, rng))

    power = np.mean(np.abs(samples) ** 2, axis=-1)
    samples = add_noise(samples, config, rng, power)

    lanes = np.stack([samples[0].real, samples[0].imag, samples[1].real, samples[1].imag])
    lanes = np.stack([delay_real(lane, d) for lane, d in zip(lanes, config.skew)])

    # Loss of signal and clipping bursts act on the converter input
    normal = ~stretch_mask(count, tuple(config.los) + tuple(config.clip_bursts))
    lanes = apply_clip_bursts(apply_los(lanes, config), config)

    if config.quantize:
        adc, scale, clipped = quantize(lanes, config, normal)
    else:
        adc, scale, clipped = lanes, 1.0, 0
    return ChannelOutput(config=config, adc=adc, field=samples, symbols=symbols, bits=bits,
                         payload=payload, frame_index=frame_index, scale=scale, clipped=clipped)


def true_response(config, bins=None, time=0.0):
    """Channel response (len(bins), 2, 2) at the 256 bins of the receiver, at ``time`` seconds.

    It holds the transmit pulse, the dispersion, the polarization rotation and
    PDL, seen by a receiver whose bins sit at the carrier offset. Entry [k, i, j]
    takes transmitted polarization j to received polarization i.
    """
    if bins is None:
        bins = np.fft.fftfreq(FWD_POINTS, 1.0 / FWD_POINTS)
    bins = np.asarray(bins, dtype=float)
    line_baud = config.baud * (1 + config.ppm * 1e-6)
    freq = bins * (4.0 / 3.0) * line_baud / FWD_POINTS - config.freq_offset
    if config.pulse == "rrc":
        pulse = rrc_spectrum(freq / line_baud, config.rolloff)
    else:
        pulse = rrc_spectrum(freq / line_baud, config.rolloff) ** 2
    k = cd_constant(config.cd_memory, config.adc_rate, config.baud)
    scalar = pulse * np.exp(1j * np.pi * k * freq ** 2)
    angle = config.rotation + config.rotation_rate * time
    matrix = jones(angle, config.retardance)
    matrix = np.diag([1.0, 10.0 ** (-config.pdl_db / 20.0)]) @ matrix
    return scalar[:, None, None] * matrix[None, :, :]


def excess_taper(bins, start, stop=FWD_POINTS // 2):
    """Raised-cosine taper: 1 up to |bin| = start, 0 from |bin| = stop."""
    magnitude = np.abs(np.asarray(bins, dtype=float))
    x = np.clip((magnitude - start) / (stop - start), 0.0, 1.0)
    return 0.5 * (1.0 + np.cos(np.pi * x))


def rrc_spectrum(normalized_freq, rolloff):
    """Root-raised-cosine amplitude at frequency times the symbol period."""
    f = np.abs(np.asarray(normalized_freq, dtype=float))
    low = (1 - rolloff) / 2
    high = (1 + rolloff) / 2
    edge = 0.5 * (1 + np.cos(np.pi / rolloff * (f - low)))
    return np.where(f <= low, 1.0, np.where(f >= high, 0.0, np.sqrt(np.clip(edge, 0.0, 1.0))))


def cd_response(memory, rolloff=0.1, ppm=0.0, adc_rate=ADC_RATE, baud=BAUD, taper_start=None,
                pulse="rc", bins=None):
    """Float CD compensation with the excess-band taper, on the 256 bins in natural order.

    With pulse "rrc" the matched filter is included, so the table also sets the noise bandwidth.
    """
    if bins is None:
        bins = np.fft.fftfreq(FWD_POINTS, 1.0 / FWD_POINTS)
    bins = np.asarray(bins, dtype=float)
    line_baud = baud * (1 + ppm * 1e-6)
    freq = bins * (4.0 / 3.0) * line_baud / FWD_POINTS
    k = cd_constant(memory, adc_rate, baud)
    if taper_start is None:
        taper_start = np.ceil((1 + rolloff) * FWD_POINTS * 3 / 8)
    response = excess_taper(bins, taper_start) * np.exp(-1j * np.pi * k * freq ** 2)
    if pulse == "rrc":
        response = response * rrc_spectrum(bins * 4.0 / 3.0 / FWD_POINTS, rolloff)
    return response


def cd_table(memory, **kwargs):
    """rk_cdc coefficients as signed 14-bit integers (re, im) with 12 fraction bits."""
    response = cd_response(memory, **kwargs) * (1 << COEF_FRAC)
    limit = (1 << (COEF_W - 1)) - 1
    re = np.clip(np.floor(response.real + 0.5), -limit - 1, limit).astype(np.int64)
    im = np.clip(np.floor(response.imag + 0.5), -limit - 1, limit).astype(np.int64)
    return re, im
