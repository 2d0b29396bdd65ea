#!/usr/bin/env python3
"""Training fit study"""
import argparse
import copy
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "unit" / "hest"))

import hest_ref  # noqa: E402
import rk_float  # noqa: E402
from rk_model import chain, frame, mimo, upd  # noqa: E402

LEVEL = frame.LEVEL
SYMBOLS = 120
INTERPOLANTS = 160
WINDOW_FIRST = 48
MARGIN = 6
STREAM = 3 * INTERPOLANTS + 2 * MARGIN
TRAIN = frame.TRAIN_SYMBOLS
FRAME_BLOCKS = frame.FRAME_BLOCKS
REFERENCE_ESN0 = {"qpsk": 7.33, "16qam": 13.90}

# Es/N0 high enough that the fit error shows alone
QUIET_ESN0 = 40.0

# Channels: the near-identity channel of the top-level H path cases, and the impaired channel of the unit
# test, whose blind adaptation needs about three times as long to settle
CHANNELS = {
    "acq": dict(theta=0.0, dgd=0.0, dispersion=0.0, beta=0.1, offset_hz=2e9),
    "impaired": dict(theta=0.5, dgd=0.5, dispersion=0.8, beta=0.3, offset_hz=2e9),
}

# First training block, and the blocks after it on which the error power is measured
FIRST_TRAINING = {"acq": 520, "impaired": 1800}
MEASURE = (144, 208)
FRAME_SYM = 48

FITS = ("correlation", "ls13", "ls9", "ls7", "ls5", "ls9_two", "ls7_two")


def symbols(rng, modulation, count):
    if modulation == "qpsk":
        levels = np.array([-1.0, 1.0])
    else:
        levels = np.array([-3.0, -1.0, 1.0, 3.0]) / np.sqrt(5.0)
    return rng.choice(levels, (2, count)) + 1j * rng.choice(levels, (2, count))


def make_stream(channel, modulation, esn0_db, blocks, training_blocks, seed, delay=0.0, rotation_rate=0.0,
                ramp_end=None):
    """Sent symbols (2, N) and CD spectra (blocks, 2, 256) after ideal CD removal, with white noise.

    ``delay`` (interpolants) shifts the sampling of every block up to the end of the first training, as a
    timing loop that is still pulling in at the training would. With ``ramp_end`` the shift falls linearly
    to zero from there to that block instead of at once. ``rotation_rate`` (rad/s) turns the polarizations
    at the transmitter.
    """
    rng = np.random.default_rng(seed)
    count = (blocks + 3) * SYMBOLS
    data = symbols(rng, modulation, count)
    for block in training_blocks:
        start = SYMBOLS + block * SYMBOLS + FRAME_SYM
        for pol, name in enumerate("xy"):
            data[pol, start:start + TRAIN] = hest_ref.training(name)
    data *= LEVEL

    # Turn the polarizations at a constant speed ahead of the channel, where a flat tracker can follow them
    sent = data
    if rotation_rate:
        angle = rotation_rate * np.arange(count) / hest_ref.SYMBOL_RATE
        c, s = np.cos(angle), np.sin(angle)
        sent = np.stack([c * data[0] - s * data[1], s * data[0] + c * data[1]])

    # Interpolate to 4/3 samples per symbol through the channel in the frequency domain
    points = count * 4 // 3
    freq = np.fft.fftfreq(points) * 4 / 3
    spectrum = np.fft.fft(sent, axis=1)
    index = np.round(freq * count).astype(int) % count
    stream = np.fft.ifft(np.einsum("fpq,qf->pf", channel.response(freq), spectrum[:, index]), axis=1)
    stream *= points / count
    stream *= np.exp(2j * np.pi * channel.offset * 0.75 * np.arange(points))

    # Add noise at Es/N0 per polarization, Es being the power of one sent symbol
    sigma2 = 4.0 / 3.0 * 2 * LEVEL ** 2 / 10 ** (esn0_db / 10)
    stream += np.sqrt(sigma2 / 2) * (rng.standard_normal(stream.shape) + 1j * rng.standard_normal(stream.shape))

    # Resample the stream by the delay for the blocks up to the end of the first training
    early = np.fft.ifft(np.fft.fft(stream, axis=1) * np.exp(2j * np.pi * np.fft.fftfreq(points) * delay), axis=1)

    spectra = np.zeros((blocks, 2, 256), complex)
    ramp_start = training_blocks[0] + 3
    for block in range(blocks):
        first = INTERPOLANTS + INTERPOLANTS * block - WINDOW_FIRST
        if ramp_end is not None and ramp_start <= block < ramp_end and delay:
            window = delayed_window(stream, first, delay * (ramp_end - block) / (ramp_end - ramp_start + 1))
        else:
            source = early if block < ramp_start else stream
            window = source[:, first:first + 256]
        spectra[block] = np.fft.fft(window, axis=1) / 16
    return data, spectra


def delayed_window(stream, first, delay):
    """The 256 samples from ``first`` of the stream sampled ``delay`` interpolants later."""
    pad = 1024
    segment = stream[:, first - pad:first + 256 + pad]
    freq = np.fft.fftfreq(segment.shape[1])
    moved = np.fft.ifft(np.fft.fft(segment, axis=1) * np.exp(2j * np.pi * freq * delay), axis=1)
    return moved[:, pad:pad + 256]


class Fit:
    """Training fit in floating point: correlation on the 4/3 grid and least squares over a lag set."""

    def __init__(self, frame_sym, lags):
        self.lags = np.asarray(lags)
        sigma = frame_sym + np.arange(TRAIN)
        self.phase = sigma % 3
        self.base = 4 * (sigma // 3) + self.phase
        self.train = [hest_ref.training("x"), hest_ref.training("y")]
        columns = [(q, phi, lag) for q in range(2) for phi in range(3) for lag in self.lags]
        self.columns = columns

        # Build the training matrix A, whose column (q, phi, l) holds T_q(n) at sample j_n + l
        matrix = np.zeros((STREAM, len(columns)), complex)
        for column, (q, phi, lag) in enumerate(columns):
            pick = self.phase == phi
            matrix[self.base[pick] + lag + MARGIN, column] = self.train[q][pick]
        self.gram = matrix.conj().T @ matrix

    def correlate(self, d):
        """A^H d for one receive stream d(j), j from -6 to 485."""
        out = np.zeros(len(self.columns), complex)
        for column, (q, phi, lag) in enumerate(self.columns):
            pick = self.phase == phi
            out[column] = np.sum(d[self.base[pick] + lag + MARGIN] * np.conj(self.train[q][pick]))
        return out

    def taps(self, correlations, least_squares):
        """Taps h_q,phi(l) of one receive polarization from the sum of ``correlations``."""
        total = np.sum(correlations, axis=0)
        if least_squares:
            return np.linalg.solve(len(correlations) * self.gram, total)
        return total / (len(correlations) * np.real(self.gram[0, 0]))

    def response(self, taps, offset):
        """H_pq(k) of one receive polarization, rotated forward by the offset over every lag."""
        nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
        out = np.zeros((2, 256), complex)
        for column, (q, phi, lag) in enumerate(self.columns):
            delay = lag - phi / 3.0
            out[q] += taps[column] * np.exp(2j * np.pi * offset * 0.75 * delay) \
                * np.exp(-2j * np.pi * nu * delay / 256)
        return out


def stream_of(spectra, first_block, pol, offset):
    """Derotated sample stream d(j) of one polarization from the spectra of three blocks."""
    windows = [np.fft.ifft(spectra[first_block + q, pol]) * 256 / 16 for q in range(3)]
    j = np.arange(-MARGIN, STREAM - MARGIN)
    block = np.where(j < 160, 0, np.where(j < 320, 1, 2))
    v = np.array([windows[b][WINDOW_FIRST + s - 160 * b] for b, s in zip(block, j)]) / LEVEL
    return v * np.exp(-2j * np.pi * offset * 0.75 * j)


def estimate(spectra, trainings, offset, lags, least_squares):
    """H(k) as (256, 2, 2) from the training blocks in ``trainings``, phase-aligned to the first."""
    fit = Fit(FRAME_SYM, lags)
    h = np.zeros((256, 2, 2), complex)
    per_training = []
    for block in trainings:
        per_training.append([fit.correlate(stream_of(spectra, block, p, offset)) for p in range(2)])

    # Turn later trainings onto the carrier phase of the first before they are summed
    for index in range(1, len(per_training)):
        inner = sum(np.vdot(per_training[0][p], per_training[index][p]) for p in range(2))
        per_training[index] = [c * np.exp(-1j * np.angle(inner)) for c in per_training[index]]

    for p in range(2):
        taps = fit.taps([item[p] for item in per_training], least_squares)
        h[:, p, :] = fit.response(taps, offset).T
    return h


def weights_of(h):
    """Weights (4, 256) in LSBs of 4096 from H by the inversion and fold rule of the H path."""
    det = h[:, 0, 0] * h[:, 1, 1] - h[:, 0, 1] * h[:, 1, 0]
    safe = np.where(np.abs(det) > 0, det, 1.0)
    inverse = np.stack([h[:, 1, 1], -h[:, 0, 1], -h[:, 1, 0], h[:, 0, 0]], axis=1).reshape(256, 2, 2)
    inverse = inverse / safe[:, None, None]
    flag = (np.maximum(np.abs(det.real), np.abs(det.imag)) < 2.0 ** -6) | (np.abs(inverse).max(axis=(1, 2)) >= 2)
    w = np.zeros((256, 2, 2), complex)
    unfolded = np.r_[0:64, 192:256]
    eye = np.eye(2)
    w[unfolded] = np.where(flag[unfolded, None, None], eye, inverse[unfolded])
    power = np.sum(np.abs(h) ** 2, axis=(1, 2))
    for k in range(64, 128):
        pair = k + 64
        if flag[k] and flag[pair]:
            w[k], w[pair] = eye, 0
            continue
        share = 0.0 if flag[k] else (1.0 if flag[pair] else power[k] / (power[k] + power[pair]))
        w[k] = share * inverse[k] if share > 0 else 0
        w[pair] = (1 - share) * inverse[pair] if share < 1 else 0
    return w.reshape(256, 4).T * 4096.0, int(np.sum(flag))


def true_weights(channel):
    nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
    return weights_of(channel.response(nu * 4 / (3 * 256) - channel.offset))[0]


def error_power(outputs, data, first_block, offset):
    """Error against the sent symbols per output, after the carrier and the best symbol, delay and gain."""
    result = []
    count = len(outputs)
    for p in range(2):
        z = np.concatenate([block[p] for block in outputs])
        m = SYMBOLS + SYMBOLS * (first_block + np.arange(count))[:, None] + np.arange(SYMBOLS)[None, :]
        m = m.ravel()
        z = z * np.exp(-2j * np.pi * offset * m)
        best = None
        for q in range(2):
            for delay in range(-4, 5):
                s = data[q, m + delay]
                gain = np.vdot(s, z) / np.vdot(s, s)
                residual = np.mean(np.abs(z - gain * s) ** 2) / np.mean(np.abs(gain * s) ** 2)
                if best is None or residual < best:
                    best = residual
        result.append(best)
    return float(np.mean(result))


def run_case(channel_name, modulation, esn0_db, seed, fits, delay=0.0):
    cfg = chain.DEFAULT_CFG
    qam16 = modulation == "16qam"
    channel = hest_ref.Channel(**CHANNELS[channel_name])
    first = FIRST_TRAINING[channel_name]
    measure = (first + MEASURE[0], first + MEASURE[1])
    blocks = measure[1] + 1
    trainings = (first, first + FRAME_BLOCKS)
    data, spectra = make_stream(channel, modulation, esn0_db, blocks, trainings, seed, delay)

    # Adapt blindly from the identity, as the receiver does before the swap
    eq = rk_float.Mimo(qam16, cfg["fft_scale_mimo_inv"])
    update = rk_float.Upd("blind")
    before = []
    for block in range(blocks):
        tag = block & 0xFF
        x, y = spectra[block]
        out = eq.process(tag, x, y, False, cfg["upd_cfg_trk_shift"], cfg["upd_cfg_eq_lock_thresh"])
        adapt = update.process(tag, x, y, *out["z"], out["r"], False, qam16, cfg["upd_cfg_mu_shift"],
                               eq.read_active)
        if adapt["write"] is not None:
            eq.shadow[...] = adapt["write"]
        if adapt["swap_req"] and not eq.swaps.pending():
            eq.swap((tag + 1) & 0xFF)
        if measure[0] <= block < measure[1]:
            before.append(out["z"])
    rows = {"before": error_power(before, data, measure[0], channel.offset), "lock": eq.eq_lock}

    # Apply each fit on the same blocks, with the tracker at identity as after the swap
    candidates = {"true": (true_weights(channel), 0)}
    for name in fits:
        lags = {"correlation": 13, "ls13": 13, "ls9": 9, "ls7": 7, "ls5": 5}[name.split("_")[0]]
        half = lags // 2
        used = trainings if name.endswith("_two") else trainings[:1]
        h = estimate(spectra, used, channel.offset, np.arange(-half, half + 1), name != "correlation")
        candidates[name] = weights_of(h)
    for name, (weights, flagged) in candidates.items():
        outputs = [rk_float.equalize(spectra[b, 0], spectra[b, 1], weights, cfg["fft_scale_mimo_inv"])
                   for b in range(*measure)]
        rows[name] = error_power(outputs, data, measure[0], channel.offset)
        rows[name + "_flagged"] = flagged
    return rows


# Swap study: rotation of the targets, tracker shift of the targets, and the windows of 64 blocks before the
# swap, after it and one window later
ROTATION_RATE = 1e6
TRK_SHIFT = {"qpsk": 5, "16qam": 3}
SWAP_WINDOWS = {"before": (-64, 0), "after": (0, 64), "later": (64, 128)}
REPORT_AFTER = 50

# Swap variants: tracker preset at the swap (PRESET_DEFAULT of rk_float unless named), blind writes held from
# the training to the swap, and the timing term on the new weights
SWAP_VARIANTS = {
    "identity": dict(preset=None, hold=False, timing=None),
    "preset_kept": dict(preset={"rate": "kept"}, hold=True, timing=None),
    "preset_held": dict(preset={}, hold=True, timing=None),
    "preset": dict(preset={}, hold=False, timing=None),
    "preset_exact": dict(preset={"inverse": "exact"}, hold=False, timing=None),
    "preset_scaled": dict(preset={"inverse": "scaled"}, hold=False, timing=None),
    "preset_herm": dict(preset={"inverse": "hermitian"}, hold=False, timing=None),
    "preset_slots": dict(preset={"slots": "turned"}, hold=False, timing=None),
    "preset_back4": dict(preset={"back": 4}, hold=False, timing=None),
    "preset_back16": dict(preset={"back": 16}, hold=False, timing=None),
    "preset_built": dict(preset={"back": 4, "rate_back": 20}, hold=False, timing=None),
    "identity_timing": dict(preset=None, hold=False, timing="folded"),
    "preset_timing": dict(preset={}, hold=False, timing="folded"),
    "preset_timing_sign": dict(preset={}, hold=False, timing="opposite"),
    "preset_timing_natural": dict(preset={}, hold=False, timing="natural"),
    "built": dict(preset=rk_float.PRESET_BUILT, hold=False, timing=None),
    "built_frame": dict(preset=rk_float.PRESET_BUILT, hold=False, timing=None, frame=True),
    "built_timing": dict(preset=rk_float.PRESET_BUILT, hold=False, timing="measured"),
    "built_both": dict(preset=rk_float.PRESET_BUILT, hold=False, timing="measured", frame=True),
}

# Tracker at the start of blind adaptation: outputs in order, crossed, or with a phase between them
STARTS = {"identity": [[1, 0], [0, 1]], "crossed": [[0, 1], [1, 0]], "phased": [[1, 0], [0, np.exp(2.0j)]]}

# Godard phase report: filter shift, the point before the swap whose phase the weights take, and the lag of
# the filter, so the reports of the training and of that point are taken that many blocks after them
REPORT_SHIFT = 5
REPORT_BACK = 96
REPORT_LAG = 32


def timing_term(weights, advance, kind="folded"):
    """Weights moved by a sampling advance of ``advance`` interpolants, exp(-j 2 pi nu d / 256) on bin nu.

    ``kind`` "opposite" turns the other way, and "natural" counts the bins from 0 to 255 without the fold.
    """
    nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
    if kind == "natural":
        nu = np.arange(256)
    sign = 1 if kind == "opposite" else -1
    return weights * np.exp(sign * 2j * np.pi * nu * advance / 256)[None, :]


def godard_phase(spectra):
    """Filtered, unwrapped Godard timing phase of every block, as an advance in interpolants.

    The Godard sum turns by -1.5 pi per interpolant that the sampling moves later on the signal.
    """
    band = np.arange(128, 192)
    total = np.sum(spectra[:, :, band] * np.conj(spectra[:, :, band - 64]), axis=(1, 2))
    filtered = np.zeros_like(total)
    state = total[0]
    for block, value in enumerate(total):
        state = state + (value - state) / 2 ** REPORT_SHIFT
        filtered[block] = state
    return -np.unwrap(np.angle(filtered)) / (1.5 * np.pi)


def blind_response(outputs, data, first, offset):
    """G of the blind outputs over the training of block ``first``, a unit phase on each pairing.

    The pairing (matched or crossed) and the phase of each output come from the correlation of each output
    with each training sequence at the best symbol delay, as rk_sync measures them at the detection.
    """
    blocks = range(first, first + 4)
    z = np.stack([np.concatenate([outputs[b][p] for b in blocks]) for p in range(2)])
    m = SYMBOLS + SYMBOLS * first + np.arange(z.shape[1])
    z = z * np.exp(-2j * np.pi * offset * m)
    train = np.stack([hest_ref.training("x"), hest_ref.training("y")])
    start = SYMBOLS + first * SYMBOLS + FRAME_SYM - m[0]
    best = None
    for delay in range(-4, 5):
        window = z[:, start - delay:start - delay + TRAIN]
        c = window @ train.conj().T
        if best is None or np.sum(np.abs(c) ** 2) > np.sum(np.abs(best) ** 2):
            best = c
    crossed = abs(best[0, 1]) + abs(best[1, 0]) > abs(best[0, 0]) + abs(best[1, 1])
    g = np.zeros((2, 2), complex)
    for o in range(2):
        k = 1 - o if crossed else o
        g[o, k] = best[o, k] / abs(best[o, k])
    return g, crossed


def run_swap_case(channel_name, modulation, esn0_db, seed, ep, delay, variants, offset_hz=None, start_name="identity"):
    """Error power around a training-derived swap at block r + ep on a rotating channel, per variant."""
    cfg = chain.DEFAULT_CFG
    qam16 = modulation == "16qam"
    settings = dict(CHANNELS[channel_name])
    if offset_hz is not None:
        settings["offset_hz"] = offset_hz
    channel = hest_ref.Channel(**settings)
    first = FIRST_TRAINING[channel_name]
    swap = first + ep
    blocks = swap + SWAP_WINDOWS["later"][1]
    trainings = (first, first + FRAME_BLOCKS)
    data, spectra = make_stream(channel, modulation, esn0_db, blocks, trainings, seed, delay, ROTATION_RATE,
                                ramp_end=swap)

    # Fit the first training with the lags of the design
    h = estimate(spectra, trainings[:1], channel.offset, np.arange(-4, 5), True)
    fitted, _ = weights_of(h)

    def step(eq, update, block, snapshot=True, hold=False):
        tag = block & 0xFF
        x, y = spectra[block]
        out = eq.process(tag, x, y, False, TRK_SHIFT[modulation], cfg["upd_cfg_eq_lock_thresh"])
        adapt = update.process(tag, x, y, *out["z"], out["r"], False, qam16, cfg["upd_cfg_mu_shift"],
                               eq.read_active, snapshot=snapshot, hold=hold)
        if adapt["write"] is not None:
            eq.shadow[...] = adapt["write"]
        if adapt["swap_req"] and not eq.swaps.pending():
            eq.swap((tag + 1) & 0xFF)
        return out["z"]

    # Adapt blindly from the identity up to the training, once for every variant
    eq = rk_float.Mimo(qam16, cfg["fft_scale_mimo_inv"])
    eq.acc = np.ravel(STARTS[start_name]).astype(complex) * rk_float.TRK_ONE
    update = rk_float.Upd("blind")
    report = godard_phase(spectra)
    for block in range(first):
        step(eq, update, block)
    start = (eq, update)

    rows = {}
    for name in variants:
        variant = SWAP_VARIANTS[name]
        eq, update = copy.deepcopy(start)
        eq.preset = None if variant["preset"] is None else dict(rk_float.PRESET_DEFAULT, **variant["preset"])
        outputs = {}
        for block in range(first, blocks):
            if block == first + REPORT_AFTER:
                response, crossed = blind_response(outputs, data, first, channel.offset)
                eq.capture(first & 0xFF, response if variant.get("frame") else None)
                rows[(name, "crossed")] = crossed

            # Take the timing reports one filter lag after the training and after the point before the swap
            if block == first + REPORT_LAG:
                rows[(name, "advance")] = report[swap - REPORT_BACK + REPORT_LAG] - report[first + REPORT_LAG]

            # Trade the tracker rows after a crossed training, as rk_sync requests
            if block == first + 2 and start_name == "crossed":
                eq.exchange((first + 2 + 32) & 0xFF)
            snapshot = not swap - 127 <= block < swap
            hold = variant["hold"] and first <= block < swap
            outputs[block] = step(eq, update, block, snapshot, hold)

            # Write the fitted weights and request the training-derived swap
            if block == swap - 1:
                if variant["timing"] == "measured":
                    eq.shadow[...] = timing_term(fitted, rows[(name, "advance")])
                elif variant["timing"]:
                    eq.shadow[...] = timing_term(fitted, -delay, variant["timing"])
                else:
                    eq.shadow[...] = fitted
                eq.swap(swap & 0xFF, train=True)
        for window, (low, high) in SWAP_WINDOWS.items():
            span = range(swap + low, swap + high)
            rows[(name, window)] = error_power([outputs[b] for b in span], data, span[0], channel.offset)
    return rows


def swap_main(args):
    points = {"qpsk": [12.0, REFERENCE_ESN0["qpsk"]], "16qam": [REFERENCE_ESN0["16qam"]]}
    print("hest-study: swap at r + %d on a channel turning at %.0f rad/s, sampling %.2f interpolants later at the"
          " training, error power against the sent symbols in dB over 64 blocks before the swap, after it and"
          " one window later, blind tracker started %s" % (args.ep, ROTATION_RATE, args.delay, args.start), flush=True)
    print("%-9s %-6s %6s %4s %-16s %8s %8s %8s %8s %8s %s" % ("channel", "mode", "Es/N0", "seed", "variant", "before",
                                                            "after", "later", "ratio", "advance", "pairing"),
          flush=True)
    for channel_name in args.channels:
        for modulation in args.modes:
            for esn0_db in points[modulation]:
                for seed in args.seeds:
                    rows = run_swap_case(channel_name, modulation, esn0_db, seed, args.ep, args.delay, args.variants,
                                         args.offset, args.start)
                    for name in args.variants:
                        values = [rows[(name, window)] for window in SWAP_WINDOWS]
                        print("%-9s %-6s %6.2f %4d %-16s " % (channel_name, modulation, esn0_db, seed, name)
                              + " ".join("%8.2f" % (10 * np.log10(v)) for v in values)
                              + " %8.2f" % (values[1] / values[0])
                              + " %8.3f %s" % (rows[(name, "advance")], "crossed" if rows[(name, "crossed")]
                                               else "matched"), flush=True)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--channels", nargs="+", default=list(CHANNELS), choices=list(CHANNELS))
    parser.add_argument("--seeds", type=int, nargs="+", default=[1])
    parser.add_argument("--fits", nargs="+", default=list(FITS), choices=FITS)
    parser.add_argument("--delay", type=float, default=0.0,
                        help="sampling delay in interpolants of the blocks up to the end of the first training")
    parser.add_argument("--swap", action="store_true",
                        help="study the tracker around the training-derived swap on a rotating channel")
    parser.add_argument("--ep", type=int, default=576, help="blocks from the training to the swap")
    parser.add_argument("--modes", nargs="+", default=["qpsk", "16qam"], choices=["qpsk", "16qam"])
    parser.add_argument("--variants", nargs="+", default=["identity", "preset"], choices=list(SWAP_VARIANTS))
    parser.add_argument("--offset", type=float, default=None, help="carrier offset in Hz of the swap study")
    parser.add_argument("--start", default="identity", choices=list(STARTS),
                        help="tracker matrix at the start of blind adaptation in the swap study")
    args = parser.parse_args()
    if args.swap:
        swap_main(args)
        return

    points = [("qpsk", QUIET_ESN0), ("qpsk", 12.0), ("qpsk", REFERENCE_ESN0["qpsk"]), ("16qam", 12.0),
              ("16qam", REFERENCE_ESN0["16qam"])]
    names = ["before", "true"] + args.fits
    print("hest-study: error power against the sent symbols in dB, blocks r + %d to r + %d, training at r and r + %d,"
          " sampling delay %.2f interpolants up to block r + 2" % (MEASURE[0], MEASURE[1] - 1, FRAME_BLOCKS, args.delay))
    print("%-9s %-6s %6s %4s %4s " % ("channel", "mode", "Es/N0", "seed", "lock")
          + " ".join("%11s" % name for name in names))
    for channel_name in args.channels:
        for modulation, esn0_db in points:
            for seed in args.seeds:
                rows = run_case(channel_name, modulation, esn0_db, seed, args.fits, args.delay)
                line = " ".join("%11.2f" % (10 * np.log10(rows[name])) for name in names)
                print("%-9s %-6s %6.2f %4d %4d " % (channel_name, modulation, esn0_db, seed, rows["lock"]) + line,
                      flush=True)
                flags = " ".join("%s %d" % (name, rows[name + "_flagged"]) for name in ["true"] + args.fits)
                print("hest-study: flagged bins " + flags, flush=True)


if __name__ == "__main__":
    main()
