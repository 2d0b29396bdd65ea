#!/usr/bin/env python3
"""Loss budget of the floating-point model"""
import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))

import rk_ber  # noqa: E402
import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
from rk_model import mimo  # noqa: E402

import ber as ber_report  # noqa: E402
import check  # noqa: E402
import gen  # noqa: E402

# Errors are counted from block 1024 (eight frames), after the blind equalizer has formed the
# matched filter. Counting from the first frame start also takes in the slips of the first
# frames after lock.
SETTLE_BLOCKS = 8 * channel.FRAME_BLOCKS
ERRORS = 5000
SEED = 31
FRAME_OFFSET = gen.frame_offset_at(gen.ACQ_BLOCK, 60)
GENIE_WINDOW = 16
GAIN_BLOCKS = 32
MODULATIONS = ("qpsk", "16qam")

# Cumulative rows: each run takes the stages of the row from the design and the rest from a genie
STAGES = (
    ("ideal", "every stage by its genie, no dispersion in the channel"),
    ("timing", "+ timing recovery and Farrow interpolator"),
    ("cd", "+ CD filter, 80 samples of dispersion in the channel"),
    ("equalizer", "+ blind equalizer update"),
    ("tracker", "+ polarization tracker"),
    ("frequency", "+ frame search and frequency words"),
    ("phase", "+ phase search, quadrant by genie"),
    ("design", "+ slip correction (the design)"),
)
IMPAIRMENTS = (
    ("none", "AWGN only", dict(cd_memory=0.0, linewidth=0.0, freq_offset=0.0, rotation_rate=0.0)),
    ("dispersion", "80 samples of dispersion alone", dict(linewidth=0.0, freq_offset=0.0, rotation_rate=0.0)),
    ("linewidth", "200 kHz combined linewidth alone", dict(cd_memory=0.0, freq_offset=0.0, rotation_rate=0.0)),
    ("offset", "2 GHz carrier offset alone", dict(cd_memory=0.0, linewidth=0.0, rotation_rate=0.0)),
    ("rotation", "1 Mrad/s rotation alone", dict(cd_memory=0.0, linewidth=0.0, freq_offset=0.0)),
)
VARIANTS = (
    ("centre_phase", "phase search with fine phases around the centre winner, quadrant by genie"),
    ("centre", "phase search with fine phases around the centre winner"),
)


def point_blocks(modulation, esn0_db):
    """Blocks of one point: the settling blocks and enough for ERRORS bit errors at theory."""
    bits = channel.bits_per_symbol(modulation) * 2 * channel.BLOCK_SYMBOLS
    return SETTLE_BLOCKS + int(np.ceil(ERRORS / (float(rk_ber.theory(modulation, esn0_db)) * bits)))


def point_channel(modulation, esn0_db, blocks, **changes):
    conditions = dict(gen.TARGET)
    conditions.update(changes)
    symbols = (blocks + 256 + 2 * channel.FRAME_BLOCKS) * channel.BLOCK_SYMBOLS
    return replace(gen.BASE, modulation=modulation, esn0_db=esn0_db, seed=SEED, frame_offset=FRAME_OFFSET,
                   symbols=symbols, **conditions)


def registers(config):
    """Registers of the target conditions, as the BER cases of the top level write them."""
    modulation = config.modulation
    variance = gen.SYMBOL_ENERGY[modulation] / 2 / 10 ** (config.esn0_db / 10)
    plan = {"acq_log2": gen.TARGET_ACQ_LOG2, "trk_shift": gen.TARGET_TRK_SHIFT[modulation],
            "eq_lock_thresh": gen.TARGET_EQ_LOCK_THRESH[modulation]}
    fields = {"mode_qam16": int(modulation == "16qam"), "noise_scale_value": int(round(2 ** 24 / variance))}
    fields.update(gen.target_registers(plan))
    return fields


def line_baud(config):
    return config.baud * (1 + config.ppm * 1e-6)


def ideal_timing(config):
    """Interpolant n on the symbol time 3n/4 after the residual delay of the CD table.

    rk_ingest delays the stream by 8 samples. At a carrier offset the table, centred on zero
    frequency, leaves a delay of cd_memory * offset / baud samples.
    """
    ratio = 0.75 * config.adc_rate / line_baud(config)
    delay = config.cd_memory * config.freq_offset / config.baud
    return 8 + config.timing_phase * config.adc_rate / line_baud(config) + delay, ratio


class SpectrumGenie:
    """Known channel inverse ahead of the equalizer: matched filter, rotation and output level.

    The matched filter is divided by the excess-band taper of the table, so that the table and the
    genie together give the pulse at the carrier offset. The rotation is taken back at the time of
    the block centre. The level follows the output power to the symbol energy plus the noise.
    """

    def __init__(self, config, table, scale, matched=True):
        bins = np.fft.fftfreq(256, 1.0 / 256)
        frequency = bins * (4.0 / 3.0) / 256 - config.freq_offset / line_baud(config)
        taper = np.abs(np.asarray(table[0]) + 1j * np.asarray(table[1])) / 4096.0
        pulse = channel.rrc_spectrum(frequency, config.rolloff)
        self.filter = np.where(taper > 0.05, pulse / np.maximum(taper, 0.05), 0.0) if matched else None
        self.config = config
        self.scale = scale
        self.block = 0
        self.power = None
        self.target = gen.SYMBOL_ENERGY[config.modulation] * (1 + 10 ** (-config.esn0_db / 10))
        self.identity = np.zeros((4, 256), dtype=complex)
        self.identity[mimo.XX] = mimo.ONE
        self.identity[mimo.YY] = mimo.ONE

    def __call__(self, tag, x, y):
        # Take back the rotation at the block centre
        seconds = (rk_float.tr.BLOCK * self.block + 32) / (4.0 / 3.0 * line_baud(self.config))
        angle = self.config.rotation + self.config.rotation_rate * seconds
        c, s = np.cos(angle), np.sin(angle)
        x, y = c * x + s * y, c * y - s * x
        self.block += 1
        if self.filter is None:
            return x, y

        # Filter and level
        x, y = x * self.filter, y * self.filter
        out = rk_float.equalize(x, y, self.identity, self.scale)
        power = np.mean(np.abs(np.concatenate(out)) ** 2)
        if self.power is None:
            self.power = power
        else:
            self.power += (power - self.power) / GAIN_BLOCKS
        gain = np.sqrt(self.target / self.power)
        return gain * x, gain * y


def run_chain(config, stage, centre_fine=False):
    """Float chain with the stages after ``stage`` replaced by their genies."""
    order = [name for name, _ in STAGES]
    real = set(order[1:order.index(stage) + 1])
    cfg = registers(config)
    table = channel.cd_table(config.cd_memory, rolloff=config.rolloff, pulse="rc")
    options = {"centre_fine": centre_fine}
    if "timing" not in real:
        options["ideal_timing"] = ideal_timing(config)
    if "tracker" not in real:
        scale = rk_float.chain.DEFAULT_CFG["fft_scale_mimo_inv"]
        options["spectrum_genie"] = SpectrumGenie(config, table, scale, matched="equalizer" not in real)
        options["hold_tracker"] = True
        options["hold_update"] = "equalizer" not in real
    if "frequency" not in real:
        options["carrier_word"] = 2.0 ** 23 * config.freq_offset / line_baud(config)
    tx = channel.generate(config)
    records = rk_float.Chain(table, cfg, **options).run(*tx.adc, record=("llr", "status", "carrier", "cpr"))
    return tx, records


# Counting


def block_stream(records, name):
    return np.array([np.concatenate([entry["x"] for entry in records[name]]),
                     np.concatenate([entry["y"] for entry in records[name]])])


def align(stream, tx, first):
    """Sent symbol index of every stream symbol from ``first`` on, per block, by correlation."""
    sent = tx.symbols
    count = stream.shape[1]
    probe = slice(first, first + 4 * channel.BLOCK_SYMBOLS)
    scores = []
    for delay in range(0, 2 * channel.FRAME_SYMBOLS // 16):
        index = np.arange(probe.start, probe.stop) - delay
        if index[0] < 0:
            break
        scores.append(sum(abs(np.vdot(sent[pol, index], stream[pol, probe])) for pol in range(2)))
    delay = int(np.argmax(scores))

    # Follow moves of a symbol or two, block by block
    index = np.full(count, -1, dtype=np.int64)
    for start in range(first, count - channel.BLOCK_SYMBOLS + 1, channel.BLOCK_SYMBOLS):
        span = np.arange(start, start + channel.BLOCK_SYMBOLS)
        best = None
        for move in range(-2, 3):
            sent_index = span - delay - move
            if sent_index[0] < 0 or sent_index[-1] >= sent.shape[1]:
                continue
            score = sum(abs(np.vdot(sent[pol, sent_index], stream[pol, span])) for pol in range(2))
            if best is None or score > best[0]:
                best = (score, move)
        if best is not None:
            delay += best[1]
            index[span] = span - delay
    return index


def decide(symbols, modulation):
    """Bits (2, n, width) of the demapper's hard decisions in datapath units."""
    if modulation == "16qam":
        return np.stack([symbols.real < 0, symbols.imag < 0, np.abs(symbols.real) > 512,
                         np.abs(symbols.imag) > 512], axis=-1)
    return np.stack([symbols.real < 0, symbols.imag < 0], axis=-1)


def neighbour_sum(values):
    """Sum over the GENIE_WINDOW symbols either side, without the symbol itself."""
    kernel = np.ones(2 * GENIE_WINDOW + 1)
    kernel[GENIE_WINDOW] = 0
    return np.array([np.convolve(row, kernel, mode="same") for row in values])


def known_phase(stream, tx, index):
    """Turn every symbol by the phase of its neighbours against the sent symbols."""
    sent = tx.symbols[:, np.clip(index, 0, tx.symbols.shape[1] - 1)]
    product = np.where(index >= 0, stream * np.conj(sent), 0)
    return stream * np.exp(-1j * np.angle(neighbour_sum(product)))


def known_quadrant(stream, tx, index):
    """Put every symbol on the quadrant that its neighbours take against the sent symbols."""
    sent = tx.symbols[:, np.clip(index, 0, tx.symbols.shape[1] - 1)]
    product = np.where(index >= 0, stream * np.conj(sent), 0)
    turns = np.round(np.angle(neighbour_sum(product)) / (np.pi / 2))
    return stream * np.exp(-0.5j * np.pi * turns)


def count_bits(bits, tx, index, last):
    """Payload bit errors and bits from SETTLE_BLOCKS up to block ``last``."""
    width = channel.bits_per_symbol(tx.config.modulation)
    position = np.arange(index.size)
    valid = (position >= SETTLE_BLOCKS * channel.BLOCK_SYMBOLS) & (position < last * channel.BLOCK_SYMBOLS)
    valid &= (index >= 0) & (index < tx.bits.shape[1])
    valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
    sent = tx.bits[:, index[valid], :width].astype(bool)
    return int(np.count_nonzero(sent != bits[:, valid, :width])), int(sent.size)


def measure(config, stage, centre_fine=False):
    """Bit errors of the rows that one run gives, keyed by row name."""
    modulation = config.modulation
    blocks = point_blocks(modulation, config.esn0_db)
    tx, records = run_chain(config, stage, centre_fine)
    carrier = block_stream(records, "carrier")
    corrected = block_stream(records, "cpr")
    last = min(blocks, corrected.shape[1] // channel.BLOCK_SYMBOLS)
    results = {}
    if stage in ("design",):
        index = align(corrected, tx, SETTLE_BLOCKS * channel.BLOCK_SYMBOLS)
        llr = check.hardware_llrs(records["llr"], modulation == "16qam")
        name = "centre" if centre_fine else "design"
        results[name] = count_bits(llr < 0, tx, index, last)
        results[name + "_phase"] = count_bits(decide(known_quadrant(corrected, tx, index), modulation), tx,
                                              index, last)
        if not centre_fine:
            carrier_index = align(carrier, tx, SETTLE_BLOCKS * channel.BLOCK_SYMBOLS)
            results["frequency"] = count_bits(decide(known_phase(carrier, tx, carrier_index), modulation), tx,
                                              carrier_index, last)
            counted = check.hardware_ber(records["llr"][:blocks], tx, config)
            if counted is not None:
                results["first_frame"] = counted
    else:
        index = align(carrier, tx, SETTLE_BLOCKS * channel.BLOCK_SYMBOLS)
        results[stage] = count_bits(decide(known_phase(carrier, tx, index), modulation), tx, index, last)
    return results


def awgn_symbols(config):
    """Sent symbols with AWGN at Es/N0 and the same decisions, over the bits of one point."""
    modulation = config.modulation
    tx_symbols = (point_blocks(modulation, config.esn0_db) - SETTLE_BLOCKS) * channel.BLOCK_SYMBOLS
    rng = np.random.default_rng(SEED)
    width = channel.bits_per_symbol(modulation)
    bits = rng.integers(0, 2, size=(2, tx_symbols, width))
    level = np.sqrt(gen.SYMBOL_ENERGY[modulation])
    symbols = channel.map_symbols(bits, modulation) * level
    sigma = level * np.sqrt(10 ** (-config.esn0_db / 10) / 2)
    noisy = symbols + sigma * (rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape))
    return int(np.count_nonzero(decide(noisy, modulation) != bits.astype(bool))), int(bits.size)


# Jobs

def job(arguments):
    modulation, step, kind, name = arguments
    started = time.time()
    esn0 = round(gen.REFERENCE_ESN0[modulation] + gen.BER_STEPS_DB[step], 2)
    blocks = point_blocks(modulation, esn0)
    if kind == "awgn":
        results = {"awgn": awgn_symbols(point_channel(modulation, esn0, blocks))}
    elif kind == "stage":
        changes = {"cd_memory": 0.0} if name in ("ideal", "timing") else {}
        results = measure(point_channel(modulation, esn0, blocks, **changes), name)
    elif kind == "impairment":
        changes = next(entry[2] for entry in IMPAIRMENTS if entry[0] == name)
        measured = measure(point_channel(modulation, esn0, blocks, **changes), "design")
        results = {"only_" + name: measured["design"]}
    else:
        results = measure(point_channel(modulation, esn0, blocks), "design", centre_fine=True)
    summary = ", ".join(f"{row} {errors / total:.3e} ({errors:g} of {total})" for row, (errors, total)
                        in results.items() if total)
    print(f"{modulation} {step} Es/N0 {esn0} dB {kind} {name}: {summary} in {time.time() - started:.0f} s",
          flush=True)
    return modulation, esn0, results


def job_list(modulations):
    jobs = []
    for modulation in modulations:
        for step in gen.BER_STEPS_DB:
            jobs.append((modulation, step, "awgn", "awgn"))
            jobs += [(modulation, step, "stage", name) for name, _ in STAGES[:-3]]
            jobs.append((modulation, step, "stage", "design"))
            jobs += [(modulation, step, "impairment", name) for name, _, _ in IMPAIRMENTS]
            jobs.append((modulation, step, "variant", "centre"))
    return jobs


# Departures of the float model from the bit-exact model

def block_errors(blocks, tx, config):
    """Bit errors and payload bits per block and polarization, on the alignment of check.hardware_ber."""
    starts = [number * channel.BLOCK_SYMBOLS + block["sof_pos"] for number, block in enumerate(blocks) if block["sof"]]
    width = channel.bits_per_symbol(config.modulation)
    bits = check.hardware_llrs(blocks, config.modulation == "16qam") < 0
    stream = np.arange(bits.shape[1])
    candidates = []
    for frame_start in np.flatnonzero(tx.frame_index == 0):
        index = stream - starts[0] + frame_start
        valid = (stream >= starts[0]) & (index >= 0) & (index < tx.bits.shape[1])
        valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
        if not valid.any():
            continue
        sent = tx.bits[:, np.clip(index, 0, tx.bits.shape[1] - 1), :width].astype(bool)
        wrong = ((sent != bits) & valid[None, :, None]).sum(axis=-1)
        candidates.append((wrong, valid))

    # Take the alignment with the lowest rate over at least half of the longest, as hardware_ber does
    longest = max(valid.sum() for _, valid in candidates)
    wrong, valid = min((entry for entry in candidates if entry[1].sum() >= longest // 2),
                       key=lambda entry: entry[0].sum() / entry[1].sum())
    shape = (len(blocks), channel.BLOCK_SYMBOLS)
    return wrong.reshape((2,) + shape).sum(axis=-1), valid.reshape(shape).sum(axis=-1) * width


def departures(cases, stretch):
    """Float and bit-exact runs of top-level cases on the same codes, block by block."""
    for case in cases:
        plan = gen.case_plan(case)
        config = gen.case_channel(case)
        tx = channel.generate(config)
        table = gen.cd_bank(config, plan)
        cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"]}
        cfg.update(gen.target_registers(plan))
        print(f"{case}: running the float and the bit-exact model on {plan['blocks']} blocks", flush=True)
        floating = rk_float.Chain(table, cfg).run(*tx.adc)
        exact = gen.model_blocks(tx.adc, gen.bring_up_controls(plan, *table), [], record=("llr", "status"))
        runs = (("float", floating["llr"], floating["status"]), ("bit-exact", exact, gen.model_blocks.status))
        tables = []
        for name, blocks, status in runs:
            blocks = blocks[:plan["blocks"]]
            errors, total = check.hardware_ber(blocks, tx, config)
            wrong, bits = block_errors(blocks, tx, config)
            late = wrong[:, SETTLE_BLOCKS:].sum() / (2 * bits[SETTLE_BLOCKS:].sum())
            lock = next((number for number, entry in enumerate(status) if entry["frame_lock"]), None)
            slips = [number for number, entry in enumerate(status[:plan["blocks"]]) if entry.get("cycle_slip")]
            print(f"{case} {name}: BER {errors / total:.3e} from the first frame start, {late:.3e} from block "
                  f"{SETTLE_BLOCKS}, frame lock at block {lock}, {len(slips)} slip blocks "
                  f"{' '.join(str(number) for number in slips[:40])}", flush=True)
            tables.append((wrong, bits))
        print(f"{case}: BER X and Y per {stretch} blocks, float then bit-exact", flush=True)
        for first in range(0, plan["blocks"], stretch):
            span = slice(first, first + stretch)
            cells = []
            for wrong, bits in tables:
                count = max(int(bits[span].sum()), 1)
                cells.append(f"{wrong[0, span].sum() / count:.3f} {wrong[1, span].sum() / count:.3f}")
            print(f"  blocks {first:5d}: {cells[0]}   {cells[1]}", flush=True)


# Table

def rows():
    out = [("awgn", "AWGN, sent symbols and decisions (simulated check of the closed form)")]
    out += [(name, label) for name, label in STAGES[:-3]]
    out += [("frequency", STAGES[5][1]), ("design_phase", STAGES[6][1]), ("design", STAGES[7][1])]
    out += [("centre_phase", VARIANTS[0][1]), ("centre", VARIANTS[1][1])]
    out += [("only_" + name, label) for name, label, _ in IMPAIRMENTS]
    out.append(("first_frame", "the design, counted from the first frame start"))
    return out


def penalty(modulation, points):
    reference = gen.REFERENCE_ESN0[modulation]
    rate, value, inside = ber_report.penalty_at(modulation, points, reference)
    return rate, value, inside


def report(collected):
    print("\nPenalty against the closed form at the Es/N0 where it gives BER 1e-2, interpolated "
          "between three points", flush=True)
    table = []
    for name, label in rows():
        cells = []
        for modulation in MODULATIONS:
            points = [(esn0, *results[name]) for m, esn0, results in collected if m == modulation and name in results]
            if len(points) < 3:
                cells.append(None)
                continue
            rate, value, inside = penalty(modulation, points)
            fewest = min(errors for _, errors, _ in points)
            cells.append((rate, value, inside, fewest))
        table.append((name, label, cells))
        text = []
        for modulation, cell in zip(MODULATIONS, cells):
            if cell is None:
                text.append(f"{modulation} not run")
                continue
            rate, value, inside, fewest = cell
            note = "" if inside else " extrapolated"
            text.append(f"{modulation} BER {rate:.3e} {value:+.2f} dB (fewest errors {fewest:g}){note}")
        print(f"{label}: " + ", ".join(text), flush=True)
    return table


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--modulations", nargs="*", default=list(MODULATIONS), choices=MODULATIONS)
    parser.add_argument("--only", nargs="*", default=None, help="run only these job kinds or names")
    parser.add_argument("--departures", nargs="*", default=None, help="top-level cases to run in both models")
    parser.add_argument("--stretch", type=int, default=64)
    args = parser.parse_args()

    if args.departures:
        departures(args.departures, args.stretch)
        return 0

    jobs = job_list(args.modulations)
    if args.only:
        jobs = [entry for entry in jobs if entry[2] in args.only or entry[3] in args.only]
    print(f"{len(jobs)} runs on {args.jobs} processes, errors counted from block {SETTLE_BLOCKS}", flush=True)
    started = time.time()
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        collected = list(pool.map(job, jobs))
    table = report(collected)
    print(f"budget done in {time.time() - started:.0f} s", flush=True)

    # Fail when a full run leaves a row without its three points
    missing = [name for name, _, cells in table if any(cell is None for cell in cells)]
    if missing and not args.only and len(args.modulations) == len(MODULATIONS):
        print(f"budget FAILED: no three points for {', '.join(missing)}", flush=True)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
