"""Rockford-DSP idealized receiver"""
from dataclasses import dataclass

import numpy as np

import rk_channel as channel

FWD_POINTS = 256
INV_POINTS = 192
OVERLAP = 96
NEW_SAMPLES = 160
BLOCK_SYMBOLS = 120
DISCARD_FRONT = 36
DISCARD_BACK = 36
BPS_PHASES = 64
BPS_WINDOW = 33
MIMO_TAPS = 7
MIMO_STEP = 1e-3
MIMO_CMA_SYMBOLS = 20000


@dataclass
class FloatResult:
    symbols: np.ndarray
    index: np.ndarray
    frame_start: int
    phase: np.ndarray
    llr: np.ndarray
    bits: np.ndarray


def lanes_to_field(adc):
    adc = np.asarray(adc, dtype=float)
    return np.stack([adc[0] + 1j * adc[1], adc[2] + 1j * adc[3]])


def resample(samples, offset, ratio, count, taps=32, beta=8.0):
    """Windowed-sinc interpolation of samples at offset + i * ratio, i < count."""
    out = np.zeros(samples.shape[:-1] + (count,), dtype=complex)
    length = samples.shape[-1]
    chunk = 1 << 14
    for start in range(0, count, chunk):
        position = offset + ratio * np.arange(start, min(count, start + chunk))
        base = np.floor(position).astype(np.int64)
        index = base[:, None] + np.arange(-taps + 1, taps + 1)[None, :]
        distance = position[:, None] - index
        window = np.kaiser(2 * taps + 1, beta)
        window_value = np.interp(distance, np.linspace(-taps, taps, 2 * taps + 1), window)
        weight = np.sinc(distance) * window_value
        weight = np.where((index >= 0) & (index < length), weight, 0.0)
        gathered = samples[..., np.clip(index, 0, length - 1)]
        out[..., start:start + position.size] = np.sum(gathered * weight, axis=-1)
    return out


def interpolants(field_samples, adc_rate, line_baud, timing_phase, count=None):
    """Genie timing: interpolant i sits at 3i/4 line symbols after the first symbol."""
    ratio = 0.75 * adc_rate / line_baud
    offset = timing_phase * adc_rate / line_baud
    if count is None:
        count = int(np.floor((field_samples.shape[-1] - offset) / ratio))
    return resample(field_samples, offset, ratio, count)


def fold(spectrum):
    """Fold 256 bins (natural order) onto 192 bins."""
    return fold_to(spectrum, INV_POINTS)


def fold_to(spectrum, points):
    """Add every bin onto its alias in a shorter spectrum (both in natural order)."""
    length = spectrum.shape[-1]
    bins = np.fft.fftfreq(length, 1.0 / length).astype(np.int64) % points
    out = np.zeros(spectrum.shape[:-1] + (points,), dtype=complex)
    for target in range(points):
        out[..., target] = spectrum[..., bins == target].sum(axis=-1)
    return out


def equalize_blocks(stream, response, weights=None, keep=(DISCARD_FRONT, INV_POINTS - DISCARD_BACK)):
    """Overlap-save CD filter, 2x2 butterfly, fold, inverse and discard, block by block."""
    blocks = stream.shape[-1] // NEW_SAMPLES
    padded = np.concatenate([np.zeros((2, OVERLAP), dtype=complex), stream], axis=-1)
    if weights is None:
        weights = np.zeros((2, 2, FWD_POINTS), dtype=complex)
        weights[0, 0] = 1.0
        weights[1, 1] = 1.0
    kept = keep[1] - keep[0]
    out = np.zeros((2, blocks * kept), dtype=complex)
    for b in range(blocks):
        window = padded[:, b * NEW_SAMPLES:b * NEW_SAMPLES + FWD_POINTS]
        spectrum = np.fft.fft(window, axis=-1) * response
        mixed = np.einsum("ijk,jk->ik", weights, spectrum)
        symbols = np.fft.ifft(fold(mixed), axis=-1) * (INV_POINTS / FWD_POINTS)
        out[:, b * kept:(b + 1) * kept] = symbols[:, keep[0]:keep[1]]
    return out


def direct_reference(stream, memory, rolloff=0.1, pulse="rc", pad=1024):
    """Linear convolution with the combined response and band-limited resampling to 1 sps."""
    padded = np.concatenate([np.zeros((2, pad)), stream, np.zeros((2, pad))], axis=-1)
    length = padded.shape[-1] - padded.shape[-1] % 4
    padded = padded[:, :length]
    bins = np.fft.fftfreq(length) * FWD_POINTS
    response = channel.cd_response(memory, rolloff, pulse=pulse, bins=bins)
    spectrum = np.fft.fft(padded, axis=-1) * response
    out_length = length * 3 // 4
    bins_out = np.fft.fftfreq(length, 1.0 / length).astype(np.int64) % out_length
    folded = np.zeros((2, out_length), dtype=complex)
    for pol in range(2):
        np.add.at(folded[pol], bins_out, spectrum[pol])
    symbols = np.fft.ifft(folded, axis=-1) * 0.75
    start = pad * 3 // 4
    return symbols[:, start:start + stream.shape[-1] * 3 // 4]


def frame_search(symbols):
    """Symbol index of the first training start, searched on both outputs."""
    training, _ = channel.frame_reference(0)
    span = min(symbols.shape[-1] - channel.TRAIN_SYMBOLS, channel.FRAME_SYMBOLS)
    scores = np.zeros(max(span, 0))
    for pol in range(2):
        x = symbols[pol]
        scores += np.array([abs(np.vdot(training, x[s:s + channel.TRAIN_SYMBOLS])) ** 2 for s in range(span)])
    return int(np.argmax(scores))


def constellation(modulation):
    if modulation == "16qam":
        levels = np.array([-3.0, -1.0, 1.0, 3.0])
        grid = (levels[:, None] + 1j * levels[None, :]).ravel()
        return grid * channel.QAM16_NORM
    return np.array([1 + 1j, 1 - 1j, -1 + 1j, -1 - 1j]) * channel.QPSK_NORM


def blind_phase_search(x, modulation, reference=None):
    """BPS over one quadrant with a centred window, then quadrant unwrap.

    Symbols flagged in reference (training and pilots) are scored against QPSK.
    """
    points = constellation(modulation)
    qpsk = constellation("qpsk")
    if reference is None:
        reference = np.zeros(x.size, dtype=bool)
    tests = (np.arange(BPS_PHASES) / BPS_PHASES - 0.5) * (np.pi / 2)
    cost = np.empty((BPS_PHASES, x.size))
    for n, phi in enumerate(tests):
        rotated = x * np.exp(-1j * phi)
        payload = np.min(np.abs(rotated[:, None] - points[None, :]) ** 2, axis=1)
        known = np.min(np.abs(rotated[:, None] - qpsk[None, :]) ** 2, axis=1)
        cost[n] = np.where(reference, known, payload)
    kernel = np.ones(BPS_WINDOW)
    summed = np.stack([np.convolve(row, kernel, mode="same") for row in cost])
    phase = tests[np.argmin(summed, axis=0)]
    return np.unwrap(phase * 4) / 4


def resolve_quadrant(x, phase, frame_start, pol):
    """Fix the quadrant of the unwrapped phase at every training, from that training on."""
    training, _ = channel.frame_reference(pol)
    starts = list(range(frame_start, x.size - channel.TRAIN_SYMBOLS + 1, channel.FRAME_SYMBOLS))
    out = phase.copy()
    for number, start in enumerate(starts):
        span = slice(start, start + channel.TRAIN_SYMBOLS)
        angle = np.angle(np.vdot(training, x[span] * np.exp(-1j * phase[span])))
        begin = 0 if number == 0 else start
        end = starts[number + 1] if number + 1 < len(starts) else x.size
        out[begin:end] = phase[begin:end] + np.round(angle / (np.pi / 2)) * (np.pi / 2)
    return out


def demap(x, modulation, noise_var):
    """Max-log LLRs in bit order b0 to b3 (I sign, Q sign, I outer, Q outer)."""
    scale = 1.0 / noise_var
    if modulation == "16qam":
        a = channel.QAM16_NORM
        sign_llr = []
        outer_llr = []
        for part in (x.real, x.imag):
            sign_llr.append(np.where(np.abs(part) <= 2 * a, 4 * a * part,
                                     np.sign(part) * (8 * a * np.abs(part) - 8 * a * a)))
            outer_llr.append(4 * a * (2 * a - np.abs(part)))
        return np.stack(sign_llr + outer_llr, axis=-1) * scale
    a = channel.QPSK_NORM
    return np.stack([4 * a * x.real * scale, 4 * a * x.imag * scale], axis=-1)


def adaptive_mimo(symbols, modulation, taps=MIMO_TAPS, step=MIMO_STEP, cma_symbols=MIMO_CMA_SYMBOLS):
    """Symbol-spaced 2x2 FIR equalizer, CMA first and radius-directed after for 16QAM."""
    count = symbols.shape[-1]
    half = taps // 2
    padded = np.pad(symbols, ((0, 0), (half, half)))
    weights = np.zeros((2, 2, taps), dtype=complex)
    weights[0, 0, half] = 1.0
    weights[1, 1, half] = 1.0
    points = constellation(modulation)
    radii = np.unique(np.round(np.abs(points) ** 2, 9))
    modulus = np.mean(np.abs(points) ** 4) / np.mean(np.abs(points) ** 2)
    out = np.empty_like(symbols)
    for n in range(count):
        window = padded[:, n:n + taps]
        y = np.einsum("ijk,jk->i", weights, window)
        power = np.abs(y) ** 2
        if modulation == "16qam" and n >= cma_symbols:
            target = radii[np.argmin(np.abs(power[:, None] - radii[None, :]), axis=1)]
        else:
            target = np.full(2, modulus)
        error = y * (target - power)
        weights += step * error[:, None, None] * np.conj(window)[None, :, :]
        out[:, n] = y
    return out


def assign_polarizations(symbols, frame_start):
    """Put the output that carries the X training first, judged on the last whole training."""
    training_x, _ = channel.frame_reference(0)
    frames = (symbols.shape[-1] - channel.TRAIN_SYMBOLS - frame_start) // channel.FRAME_SYMBOLS
    last = frame_start + frames * channel.FRAME_SYMBOLS
    segment = symbols[:, last:last + channel.TRAIN_SYMBOLS]
    score = [abs(np.vdot(training_x, segment[pol])) for pol in range(2)]
    return symbols if score[0] >= score[1] else symbols[::-1]


def needs_mimo(config):
    return any((config.rotation, config.retardance, config.rotation_rate, config.pdl_db))


def receive(adc, config, weights=None, mimo=None):
    """Float receiver with genie timing and carrier frequency, from ADC codes to bits.

    The adaptive 2x2 equalizer runs when mimo is set, or by default when the
    channel rotates the polarization or has polarization-dependent loss.
    """
    line_baud = config.baud * (1 + config.ppm * 1e-6)
    samples = lanes_to_field(adc)
    if config.freq_offset:
        time = np.arange(samples.shape[-1]) / config.adc_rate
        samples = samples * np.exp(-2j * np.pi * config.freq_offset * time)
    stream = interpolants(samples, config.adc_rate, line_baud, config.timing_phase)
    response = channel.cd_response(config.cd_memory, config.rolloff, config.ppm, pulse=config.pulse)
    symbols = equalize_blocks(stream, response, weights)
    symbols /= np.sqrt(np.mean(np.abs(symbols) ** 2, axis=-1, keepdims=True))
    index = np.arange(symbols.shape[-1]) - DISCARD_FRONT

    valid = index >= 0
    symbols = symbols[:, valid]
    index = index[valid]
    if mimo if mimo is not None else needs_mimo(config):
        symbols = adaptive_mimo(symbols, config.modulation)
        symbols /= np.sqrt(np.mean(np.abs(symbols) ** 2, axis=-1, keepdims=True))
    frame_start = frame_search(symbols)
    symbols = assign_polarizations(symbols, frame_start)

    kind, _ = channel.frame_layout()
    reference = kind[(np.arange(symbols.shape[-1]) - frame_start) % channel.FRAME_SYMBOLS] != 0
    phase = np.zeros(symbols.shape)
    corrected = np.zeros(symbols.shape, dtype=complex)
    for pol in range(2):
        raw = blind_phase_search(symbols[pol], config.modulation, reference)
        phase[pol] = resolve_quadrant(symbols[pol], raw, frame_start, pol)
        corrected[pol] = symbols[pol] * np.exp(-1j * phase[pol])

    points = constellation(config.modulation)
    nearest = points[np.argmin(np.abs(corrected[..., None] - points) ** 2, axis=-1)]
    noise_var = np.mean(np.abs(corrected - nearest) ** 2) / 2
    llr = demap(corrected, config.modulation, max(noise_var, 1e-6))
    bits = (llr < 0).astype(np.int64)
    return FloatResult(symbols=corrected, index=index, frame_start=frame_start, phase=phase,
                       llr=llr, bits=bits)


def payload_ber(result, tx, skip=0):
    """Payload bit error rate of a float or hardware result against the transmitter."""
    index = result.index
    valid = (index >= skip) & (index < tx.bits.shape[1])
    valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
    sent = tx.bits[:, index[valid], :result.bits.shape[-1]]
    seen = result.bits[:, valid]
    errors = int(np.count_nonzero(sent != seen))
    return errors, sent.size
