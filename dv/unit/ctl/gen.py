#!/usr/bin/env python3
"""Monitor stimulus for the rk_ctl unit test, with the registers the model expects"""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

from rk_model import cpr, ctl, frame  # noqa: E402

BLOCKS = 260
FRAME_REF = 5
FRAME_SYM = 37
UNLOCKED = (0, 1, 70)
QAM16_FROM = 128
NOISE = (90.0, 160.0)

# Equalizer lock windows: mode, band of D / E for X and Y, rk_mimo's lock on ev_eq_lock
EQ_WINDOWS = (
    (1, "low", "low", 1),
    (1, "high", "high", 1),
    (1, "mid", "mid", 1),
    (1, "high", "low", 1),
    (1, "mid", "mid", 1),
    (1, "high", "mid", 1),
    (1, "high", "high", 1),
    (0, "high", "high", 0),
    (0, "high", "high", 0),
    (1, "mid", "mid", 0),
    (1, "low", "low", 0),
    (1, "high", "high", 1),
)
EQ_SIGMA = {"low": 230.0, "mid": 172.0, "high": 130.0}
EQ_DRAWS = 50


def block_symbols(rng, tag, qam16, lock, sigma):
    """Symbols near the constellation, training and pilots at the QPSK level, a few wide values."""
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-572, 572])
    known = cpr.known_symbols(tag, lock, FRAME_SYM, FRAME_REF)
    out = []
    for pol in ("x", "y"):
        parts = []
        for part in range(2):
            ideal = rng.choice(levels, 120).astype(float)
            ideal[known] = rng.choice([-572, 572], int(known.sum()))
            frame_block = (tag - FRAME_REF) % 128
            if lock and frame_block >= 2:
                ref = frame.pilot(pol, frame_block)[part]
                ideal[FRAME_SYM] = 572 if ref > 0 else -572
            value = ideal + rng.normal(0, sigma, 120)
            wide = rng.random(120) < 0.02
            value[wide] = rng.integers(-2048, 2048, int(wide.sum()))
            parts.append(np.clip(np.round(value), -2048, 2047).astype(np.int64))
        dec = cpr.decide(parts[0], qam16) | (cpr.decide(parts[1], qam16) << 2)
        out.append((parts[0], parts[1], dec))
    return out


def band(energy, error):
    """Band of a window sum against the lock and release levels."""
    if energy >= ctl.EQ_LOCK_RATIO * error:
        return "high"
    return "low" if energy < ctl.EQ_RELEASE_RATIO * error else "mid"


def eq_window(rng, first_tag, qam16, bands):
    """16 blocks whose window sums fall in the wanted band for each polarization, redrawn until they do."""
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-572, 572])
    known = np.zeros(120, dtype=bool)
    for _ in range(EQ_DRAWS):
        blocks = []
        sums = [[0, 0], [0, 0]]
        for offset in range(ctl.EQ_WINDOW_BLOCKS):
            pols = []
            for index, name in enumerate(bands):
                parts = [np.clip(np.round(rng.choice(levels, 120) + rng.normal(0, EQ_SIGMA[name], 120)),
                                 -2048, 2047).astype(np.int64) for _ in range(2)]
                dec = cpr.decide(parts[0], qam16) | (cpr.decide(parts[1], qam16) << 2)
                sums[0][index] += ctl.decision_energy(dec, known, qam16)
                sums[1][index] += ctl.decision_error_power(parts[0], parts[1], dec, known, qam16)
                pols.append((parts[0], parts[1], dec))
            blocks.append((first_tag + offset, pols))
        if all(band(sums[0][i], sums[1][i]) == bands[i] for i in range(2)):
            return blocks
    raise SystemExit(f"gen: no draw of {EQ_DRAWS} puts the window at tag {first_tag} in bands {bands}")


def eq_lock_stimulus(out):
    """Windows for the equalizer lock, with the live lock expected after each and the losses counted."""
    rng = np.random.default_rng(17)
    monitor = ctl.Monitor()
    stim = [f"{len(EQ_WINDOWS) * ctl.EQ_WINDOW_BLOCKS}"]
    expect = []
    live = False
    sticky = False
    losses = 0
    for window, (qam16, band_x, band_y, mimo_lock) in enumerate(EQ_WINDOWS):
        for tag, ((x_re, x_im, dec_x), (y_re, y_im, dec_y)) in eq_window(rng, window * ctl.EQ_WINDOW_BLOCKS,
                                                                          qam16, (band_x, band_y)):
            result = monitor.block(tag, x_re, x_im, y_re, y_im, dec_x, dec_y, bool(qam16), False, 0, 0)
            now = ctl.select_eq_lock(qam16, result["eq_lock"], mimo_lock)
            losses += live and not now
            sticky |= now
            live = now
            words = [tag, 0, 0, 0, qam16, mimo_lock]
            for values in (x_re, x_im, y_re, y_im, dec_x, dec_y):
                words += [int(v) for v in values]
            stim.append(" ".join(str(w) for w in words))
        energy, error = result["eq_window"]
        ratios = ", ".join(f"{10 * np.log10(energy[i] / error[i]):.2f}" for i in range(2))
        print(f"gen: equalizer lock window {window}: D / E {ratios} dB, decision lock {int(monitor.eq_lock)}, "
              f"status {int(live)}", flush=True)
        expect.append(f"window {window} {int(live)}")
    expect.append(f"count CNT_EQ_LOSS {losses}")
    expect.append(f"sticky {int(sticky)}")
    (out / "eqlock_stim.txt").write_text("\n".join(stim) + "\n")
    (out / "eqlock_expect.txt").write_text("\n".join(expect) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(7)
    monitor = ctl.Monitor()
    stim = [f"{BLOCKS}"]
    expect = []
    errors = [0, 0]
    sticky = False
    for index in range(BLOCKS):
        tag = index & 0xFF
        qam16 = index >= QAM16_FROM
        lock = index not in UNLOCKED
        sigma = NOISE[0] if index < 64 else NOISE[1]
        (x_re, x_im, dec_x), (y_re, y_im, dec_y) = block_symbols(rng, tag, qam16, lock, sigma)
        result = monitor.block(tag, x_re, x_im, y_re, y_im, dec_x, dec_y, qam16, lock, FRAME_SYM, FRAME_REF)
        errors = [errors[0] + result["pilot_errors"][0], errors[1] + result["pilot_errors"][1]]
        sticky |= result["cpr_lock"]
        if result["estimate"] is not None:
            expect.append("scale {} {} {}".format(*result["estimate"]))
            print(f"gen: window ending at tag {tag}: scale {result['estimate'][1:]}, "
                  f"cpr lock {result['cpr_lock']}", flush=True)
        words = [tag, int(lock), FRAME_SYM, FRAME_REF, int(qam16)]
        for values in (x_re, x_im, y_re, y_im, dec_x, dec_y):
            words += [int(v) for v in values]
        stim.append(" ".join(str(w) for w in words))
    for name, value in monitor.registers().items():
        expect.append(f"reg {name} {value}")
    expect.append(f"count CNT_PILOT_ERR_X {errors[0]}")
    expect.append(f"count CNT_PILOT_ERR_Y {errors[1]}")
    expect.append(f"lock {int(monitor.cpr_lock)} {int(sticky)}")
    (out / "mon_stim.txt").write_text("\n".join(stim) + "\n")
    (out / "mon_expect.txt").write_text("\n".join(expect) + "\n")
    print(f"gen: {BLOCKS} monitor blocks, pilot errors {errors}, registers {monitor.registers()}")
    eq_lock_stimulus(out)
    return 0


if __name__ == "__main__":
    sys.exit(main())
