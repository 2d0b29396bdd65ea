#!/usr/bin/env python3
"""Blind error and tracker loop study"""
import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))

import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
from rk_model import mimo  # noqa: E402

# Radius-directed error of the earlier design, on the rings of the lock rule
RING_16QAM = mimo.RING_16QAM
RING_EDGES = mimo.RING_EDGES
CMA_RADIUS_16QAM = mimo.RADIUS_16QAM

# The design runs the constant-modulus error and the rotation tracker. The other variants run the tracker on the
# correlation with its input for both modes, with the constant-modulus or the radius-directed error of 16QAM.
VARIANTS = ("design", "cma", "ring")
LEVELS = np.array([-768, -256, 256, 768])
SYMBOL_ENERGY = 655360

# Output fits start after two frames of blind adaptation and are taken every 16 blocks
SETTLED_BLOCK = 256
SPREAD_STEP = 16

DESIGN_ERROR = rk_float.blind_error


def ring_error(z, qam16):
    if not qam16:
        return DESIGN_ERROR(z, qam16)
    power = np.abs(z) ** 2
    d = (power - ring_target(power)) / 256.0
    return d, z * d / 1024.0


class InputMimo(rk_float.Mimo):
    """Tracker of the earlier design, whose gradient correlates the error with the tracker input in both modes."""

    def process(self, tag, x, y, freeze, trk_shift, eq_lock_thresh):
        swap_value = self.swaps.take(tag)
        if swap_value is not None:
            self.active[...] = self.shadow
            self.override = False
        if swap_value == "train":
            self.acc = np.array([rk_float.TRK_ONE, 0, 0, rk_float.TRK_ONE], dtype=complex)
            self.slots[...] = 0

        tx, ty = rk_float.equalize(x, y, self.read_active(), self.scale)

        # Apply the tracker
        slot = tag % mimo.EP_TRK
        if not freeze:
            self.acc = self.acc + self.slots[slot]
        r = self.acc / 64.0
        zx = (r[mimo.XX] * tx + r[mimo.XY] * ty) / 4096.0
        zy = (r[mimo.YX] * tx + r[mimo.YY] * ty) / 4096.0

        # Correlate the error with the tracker input
        dx, ex = rk_float.blind_error(zx, self.qam16)
        dy, ey = rk_float.blind_error(zy, self.qam16)
        gradient = np.array([np.sum(ex * np.conj(tx)), np.sum(ex * np.conj(ty)),
                             np.sum(ey * np.conj(tx)), np.sum(ey * np.conj(ty))])
        identity = np.array([rk_float.TRK_ONE, 0, 0, rk_float.TRK_ONE])
        self.slots[slot] = -(gradient / 2.0 ** (int(trk_shift) + 10) + (self.acc - identity) / 4096.0)

        # Judge the lock window as the design does
        d = np.concatenate([rk_float.lock_error(zx, self.qam16), rk_float.lock_error(zy, self.qam16)])
        self.powers = (self.powers + [np.sum((d / 16.0) ** 2) / 256.0])[-mimo.LOCK_BLOCKS:]
        self.blocks += 1
        total = sum(self.powers)
        if self.blocks < mimo.LOCK_BLOCKS:
            self.eq_lock = False
        elif total < mimo.LOCK_BLOCKS * eq_lock_thresh:
            self.eq_lock = True
        elif total >= 2 * mimo.LOCK_BLOCKS * eq_lock_thresh:
            self.eq_lock = False
        return {"t": (tx, ty), "z": (zx, zy), "r": r, "eq_lock": self.eq_lock}


def offset_table(config, plan, offset=None):
    """Table of the plan times the matched filter moved to the carrier offset, as 14-bit integers.

    The offset is in cycles per symbol, and the channel's own offset when none is given.
    """
    import gen

    if offset is None:
        offset = config.freq_offset / config.baud
    re, im = gen.cd_bank(config, plan)
    bins = np.fft.fftfreq(256, 1.0 / 256)
    frequency = bins * (4.0 / 3.0) / 256 - offset
    table = (np.asarray(re) + 1j * np.asarray(im)) * channel.rrc_spectrum(frequency, config.rolloff)
    limit = 2 ** 13 - 1
    return (np.clip(np.floor(table.real + 0.5), -limit - 1, limit).astype(np.int64),
            np.clip(np.floor(table.imag + 0.5), -limit - 1, limit).astype(np.int64))


def run_case(case, variant, trk_shift, loop=None, static=False, firmware_table=False, seed=None,
             moved_table=False):
    import check
    import gen

    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    if static:
        config = replace(config, rotation_rate=0.0)
    if seed is not None:
        config = replace(config, seed=seed)
    tx = channel.generate(config)

    # The study table holds the matched filter of the channel pulse, while the top-level cases load the
    # firmware table of the plan, which holds it only where the plan asks for it
    if moved_table:
        table = offset_table(config, plan)
    elif firmware_table:
        table = gen.cd_bank(config, plan)
    else:
        table = channel.cd_table(config.cd_memory, rolloff=config.rolloff, pulse=config.pulse)
    cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"]}
    cfg.update(gen.target_registers(plan))
    if trk_shift is not None:
        cfg["upd_cfg_trk_shift"] = trk_shift

    # Swap in the variant for this run only
    rk_float.blind_error = ring_error if variant == "ring" else DESIGN_ERROR
    try:
        chain = rk_float.Chain(table, cfg, loop)
        if variant != "design":
            chain.mimo = InputMimo(cfg["mode_qam16"], chain.cfg["fft_scale_mimo_inv"])
        records = chain.run(*tx.adc, record=("llr", "status", "mimo"))
    finally:
        rk_float.blind_error = DESIGN_ERROR

    blocks = records["llr"][:plan["blocks"]]
    result = check.hardware_ber(blocks, tx, config)
    counted = None
    if plan["blocks"] > gen.BER_COUNT_BLOCK:
        counted = check.hardware_ber(blocks, tx, config, gen.BER_COUNT_BLOCK)
    own = check.polarization_ber(blocks, tx, config)
    locked = sum(bool(entry["eq_lock"]) for entry in records["status"][:plan["blocks"]])
    outputs = np.array([[entry["x"], entry["y"]] for entry in records["mimo"][:plan["blocks"]]])
    matrices = np.array([entry["r"] for entry in records["mimo"][:plan["blocks"]]]) / 4096.0
    gain = loop_gain(records["mimo"][:plan["blocks"]], bool(cfg["mode_qam16"]), cfg["upd_cfg_trk_shift"])
    return (result, own, locked, plan["blocks"], chain.mimo.powers, output_mixing(outputs, tx, config),
            tracker_shape(matrices), gain, counted)


def block_fit(outputs, sent, block, delay):
    """Least-squares 2 x 2 matrix from the sent symbols to the outputs of one block, and its residual."""
    received = outputs[block].T
    symbols = sent[:, block * mimo.SYMBOLS + np.arange(mimo.SYMBOLS) - delay].T
    matrix = np.linalg.lstsq(symbols, received, rcond=None)[0]
    residual = np.mean(np.abs(received - symbols @ matrix) ** 2) / np.mean(np.abs(received) ** 2)
    return matrix, residual


def output_mixing(outputs, tx, config):
    """Gain and mixing angle of the equalizer outputs against the sent symbols at the sampled blocks.

    The carrier offset is removed first, so that one matrix fits a whole block. The symbol delay is the
    one with the best fit in the last block.
    """
    count = outputs.shape[0]
    symbol = np.arange(count * mimo.SYMBOLS).reshape(count, 1, mimo.SYMBOLS)
    outputs = outputs * np.exp(-2j * np.pi * config.freq_offset / config.baud * symbol)
    last = count - 2
    delay = min(range(0, 2 * mimo.SYMBOLS), key=lambda value: block_fit(outputs, tx.symbols, last, value)[1])
    rows = []
    for block in range(SETTLED_BLOCK, count, SPREAD_STEP):
        matrix, _ = block_fit(outputs, tx.symbols, block, delay)
        magnitude = np.abs(matrix) / np.sqrt(SYMBOL_ENERGY)
        gain = np.sqrt(np.sum(magnitude ** 2) / 2)
        angle = np.arctan2(magnitude[0, 1] + magnitude[1, 0], magnitude[0, 0] + magnitude[1, 1])
        rows.append((block, gain, angle))
    return rows


def tracker_shape(matrices):
    """Gain and angle away from identity of the tracker matrix at the sampled blocks."""
    rows = []
    for block in range(SETTLED_BLOCK, matrices.shape[0], SPREAD_STEP):
        matrix = matrices[block].reshape(2, 2)
        if not np.all(np.isfinite(matrix)):
            rows.append((block, np.inf, np.inf, np.inf, np.inf))
            continue
        gain = np.sqrt(np.sum(np.abs(matrix) ** 2) / 2)
        singular = np.linalg.svd(matrix, compute_uv=False)
        angle = np.arctan2(np.abs(matrix[0, 1]) + np.abs(matrix[1, 0]), np.abs(matrix[0, 0]) + np.abs(matrix[1, 1]))
        phase = np.angle(matrix[0, 0] * np.conj(matrix[1, 1])) / 2
        rows.append((block, gain, singular[0] / singular[1], angle, phase))
    return rows


def tracker_step(acc, tx, ty, qam16, trk_shift):
    """Gradient step of the float tracker for one block, without the leak."""
    r = acc / 64.0
    zx = (r[mimo.XX] * tx + r[mimo.XY] * ty) / 4096.0
    zy = (r[mimo.YX] * tx + r[mimo.YY] * ty) / 4096.0
    ex = rk_float.blind_error(zx, qam16)[1]
    ey = rk_float.blind_error(zy, qam16)[1]
    if qam16:
        gradient = rk_float.rotation_gradient(ex, ey, zx, zy, r)
    else:
        gradient = np.array([np.sum(ex * np.conj(tx)), np.sum(ex * np.conj(ty)),
                             np.sum(ey * np.conj(tx)), np.sum(ey * np.conj(ty))])
    return -gradient / 2.0 ** (int(trk_shift) + 10)


def loop_gain(entries, qam16, trk_shift, offset=0.02):
    """Median loop gain per block of the tracker on the rotation of the channel.

    The applied matrix of a settled block is turned by +-offset rad, and the step of each is projected onto the
    turn, so the gain is the fraction of an angle error that one update takes back.
    """
    turn = np.array([[0.0, -1.0], [1.0, 0.0]])
    gains = []
    for entry in entries[SETTLED_BLOCK::SPREAD_STEP]:
        acc = entry["r"] * 64.0
        direction = (turn @ acc.reshape(2, 2)).ravel()
        steps = []
        for sign in (1, -1):
            rotated = np.array([[np.cos(sign * offset), -np.sin(sign * offset)],
                                [np.sin(sign * offset), np.cos(sign * offset)]]) @ acc.reshape(2, 2)
            step = tracker_step(rotated.ravel(), *entry["t"], qam16, trk_shift)
            steps.append(np.real(np.vdot(direction, step)) / np.real(np.vdot(direction, direction)))
        gains.append(-(steps[0] - steps[1]) / (2 * offset))
    return float(np.median(gains))


def clean_gain(qam16, trk_shift, blocks=50, seed=1):
    """Loop gain on clean symbols at the nominal level, with the tracker at identity."""
    rng = np.random.default_rng(seed)
    levels = LEVELS if qam16 else np.array([-572, 572])
    entries = []
    for _ in range(blocks):
        tx, ty = (rng.choice(levels, mimo.SYMBOLS) + 1j * rng.choice(levels, mimo.SYMBOLS) for _ in range(2))
        entries.append({"r": np.array([4096, 0, 0, 4096], dtype=complex), "t": (tx, ty)})
    return loop_gain(entries * (SETTLED_BLOCK // blocks + 2), qam16, trk_shift)


def loop_margin(gain, rate_shift, delay=mimo.EP_TRK):
    """Crossover and phase margin of the tracker loop with the given gain, delay and rate shift."""
    omega = np.linspace(1e-5, np.pi, 400000)
    z = np.exp(1j * omega)
    integrator = 1.0 / (1.0 - 1.0 / z)
    rate = 0.0 if rate_shift is None else 2.0 ** -rate_shift
    open_loop = gain * z ** -delay * (1.0 + rate * integrator) * integrator
    index = int(np.argmax(np.abs(open_loop) < 1.0))
    margin = 180.0 + np.degrees(np.angle(open_loop[index]))
    return omega[index], (margin + 180.0) % 360.0 - 180.0


def parse_loop(items):
    if items is None:
        return None
    loop = {}
    for item in items:
        if item == "second":
            loop.update(rk_float.SECOND_ORDER_LOOP)
            continue
        if item == "first":
            continue
        key, value = item.split("=")
        loop[key] = value if key in ("rate_input", "leak_to") else int(value)
    return loop


def ring_target(power):
    return np.where(power < RING_EDGES[0], RING_16QAM[0], np.where(power < RING_EDGES[1], RING_16QAM[1], RING_16QAM[2]))


def gradient_table(esn0_db, count, seed):
    """Mean gradient of a mixed 16QAM output on the cross and direct entries, per gain and angle."""
    rng = np.random.default_rng(seed)

    def symbols():
        return rng.choice(LEVELS, count) + 1j * rng.choice(LEVELS, count)

    first, second = symbols(), symbols()
    sigma = np.sqrt(SYMBOL_ENERGY / 10 ** (esn0_db / 10) / 2)
    noise = sigma * (rng.standard_normal(count) + 1j * rng.standard_normal(count))
    rows = []
    for gain in (1.0, 0.95, 0.9, 0.85, 0.8):
        for angle in (0.05, 0.1, 0.2):
            z = gain * (np.cos(angle) * first + np.sin(angle) * second) + noise
            power = np.abs(z) ** 2
            for name, target in (("radius", ring_target(power)), ("cma", CMA_RADIUS_16QAM)):
                error = (power - target) * z
                cross = np.mean(error * np.conj(second)).real / SYMBOL_ENERGY ** 2
                direct = np.mean(error * np.conj(first)).real / SYMBOL_ENERGY ** 2
                rows.append((gain, angle, name, cross, direct))
    return rows


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", nargs="*", default=["ber_16qam_static_b", "ber_16qam_b"])
    parser.add_argument("--variants", nargs="*", default=list(VARIANTS), choices=VARIANTS)
    parser.add_argument("--trk-shift", type=int, default=None)
    parser.add_argument("--gradient", action="store_true")
    parser.add_argument("--esn0", type=float, default=13.9)
    parser.add_argument("--static", action="store_true", help="run the channels of the cases without rotation")
    parser.add_argument("--firmware-table", action="store_true",
                        help="load the CD table of the case plan, as the top level does, in place of the matched one")
    parser.add_argument("--seed", type=int, default=None, help="channel seed in place of the case's own")
    parser.add_argument("--offset-table", action="store_true",
                        help="load the table of the plan with the matched filter moved to the carrier offset")
    parser.add_argument("--loop", nargs="*", default=None,
                        help="tracker loop options of rk_float.Mimo as key=value, first for the first-order loop, "
                        "or second for the loop as built")
    args = parser.parse_args()

    # Print the restoring force of each error on a mixed output
    if args.gradient:
        print(f"gradient at Es/N0 {args.esn0} dB: cross > 0 separates the polarizations, "
              "direct < 0 raises the gain", flush=True)
        for gain, angle, name, cross, direct in gradient_table(args.esn0, 400000, 1):
            print(f"gain {gain:.2f} angle {angle:.2f} rad {name:6s} cross {cross:+.3f} direct {direct:+.3f}",
                  flush=True)

        # Print the loop gain on clean symbols and its margins at the shifts under the targets
        for qam16, trk_shift in ((False, 5), (True, 3)):
            gain = clean_gain(qam16, trk_shift)
            margins = ", ".join(f"{loop_margin(gain, shift)[1]:.1f}" for shift in (None, 8))
            print(f"{'16QAM' if qam16 else 'QPSK'} shift {trk_shift}: loop gain {gain:.4f} per block on clean "
                  f"symbols, phase margin {margins} degrees first and second order", flush=True)
        return

    # Run every case under every variant
    import gen

    for case in args.cases:
        for variant in args.variants:
            loop = parse_loop(args.loop)
            print(f"{case} {variant}: running, tracker loop {'as built' if loop is None else loop or 'first order'}"
                  + (", without rotation" if args.static else "")
                  + (", matched filter at the carrier offset" if args.offset_table
                     else ", firmware CD table" if args.firmware_table else ", matched CD table")
                  + ("" if args.seed is None else f", seed {args.seed}"), flush=True)
            result, own, locked, blocks, powers, mixing, shape, step_gain, counted = run_case(
                case, variant, args.trk_shift, loop, args.static, args.firmware_table, args.seed, args.offset_table)
            if result is None:
                print(f"{case} {variant}: no frame start in the LLR stream", flush=True)
                continue
            errors, total = result
            print(f"{case} {variant}: BER {errors / total:.3e} ({int(errors)} of {total}), own polarization "
                  f"{own[0]:.3e} {own[1]:.3e}, equalizer lock in {locked} of {blocks} blocks, "
                  f"last block error power {powers[-1]:.0f}", flush=True)
            if counted is not None:
                print(f"  BER from block {gen.BER_COUNT_BLOCK} as the top-level BER points count it: "
                      f"{counted[0] / counted[1]:.3e} ({int(counted[0])} of {counted[1]})", flush=True)
            for block, gain, angle in mixing:
                if block % channel.FRAME_BLOCKS == 0:
                    print(f"  block {block}: output gain {gain:.2f}, mixing {angle:.2f} rad", flush=True)
            gains = [gain for _, gain, _ in mixing]
            angles = [angle for _, _, angle in mixing]
            print(f"  every {SPREAD_STEP} blocks from block {SETTLED_BLOCK}: output gain {min(gains):.2f} to "
                  f"{max(gains):.2f}, mixing {min(angles):.2f} to {max(angles):.2f} rad, "
                  f"mean mixing {np.mean(angles):.3f} rad", flush=True)

            # Print the loop gain and its margin at the loop delay
            crossover, margin = loop_margin(step_gain, (rk_float.SECOND_ORDER_LOOP if loop is None else loop).get("rate_shift"))
            print(f"  loop gain {step_gain:.4f} per block, crossover {crossover:.4f} rad per block, "
                  f"phase margin {margin:.1f} degrees at the {mimo.EP_TRK}-block delay", flush=True)

            # Print how far the tracker matrix sits from identity
            for block, gain, ratio, angle, phase in shape:
                if block % (2 * channel.FRAME_BLOCKS) == 0:
                    print(f"  block {block}: tracker gain {gain:.3f}, singular ratio {ratio:.3f}, "
                          f"angle {angle:.3f} rad, phase {phase:+.3f} rad", flush=True)
            print(f"  tracker from block {SETTLED_BLOCK}: gain {min(r[1] for r in shape):.3f} to "
                  f"{max(r[1] for r in shape):.3f}, singular ratio at most {max(r[2] for r in shape):.3f}, "
                  f"angle at most {max(r[3] for r in shape):.3f} rad", flush=True)


if __name__ == "__main__":
    main()
