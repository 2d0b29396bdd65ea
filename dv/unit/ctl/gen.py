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

# Equalizer lock windows: mode, kind of output for X and Y, rk_mimo's lock on ev_eq_lock. The kinds "low",
# "mid" and "high" put the spread above the release level, between the levels and at or below the lock level.
# "half" and "mixed" take clean outputs at half gain and mixed by 45 degrees, which must read "low".
EQ_WINDOWS = (
    (1, "low", "low", 1),
    (1, "high", "high", 1),
    (1, "mid", "mid", 1),
    (1, "high", "low", 1),
    (1, "mid", "mid", 1),
    (1, "high", "mid", 1),
    (1, "high", "high", 1),
    (1, "half", "half", 1),
    (1, "high", "high", 1),
    (1, "mixed", "mixed", 1),
    (1, "high", "high", 1),
    (0, "high", "high", 0),
    (0, "high", "high", 0),
    (1, "mid", "mid", 0),
    (1, "low", "low", 0),
    (1, "high", "high", 1),
)
EQ_SIGMA = {"low": (280.0, 340.0), "mid": (195.0, 245.0), "high": (60.0, 140.0), "half": (40.0, 60.0),
            "mixed": (40.0, 60.0)}
EQ_DRAWS = 200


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


def band(spread):
    """Band of a window sum against the lock and release levels."""
    if spread <= ctl.EQ_LOCK_LEVEL:
        return "high"
    return "low" if spread > ctl.EQ_RELEASE_LEVEL else "mid"


def eq_outputs(rng, kind, qam16):
    """Both parts of one polarization for one block of the given kind."""
    levels = np.array([-768, -256, 256, 768]) if qam16 else np.array([-572, 572])
    sigma = rng.uniform(*EQ_SIGMA[kind])
    ideal = rng.choice(levels, (2, 120)).astype(float)
    if kind == "half":
        ideal *= 0.5
    elif kind == "mixed":
        other = rng.choice(levels, (2, 120)).astype(float)
        ideal = (ideal + other) / np.sqrt(2.0)
    parts = np.clip(np.round(ideal + rng.normal(0, sigma, (2, 120))), -2048, 2047).astype(np.int64)
    return parts[0], parts[1]


def eq_window(rng, first_tag, qam16, kinds):
    """Blocks of one window whose sums fall in the wanted band for each polarization, redrawn until they do."""
    for _ in range(EQ_DRAWS):
        blocks = []
        sums = [0, 0]
        for offset in range(ctl.EQ_WINDOW_BLOCKS):
            pols = []
            for index, kind in enumerate(kinds):
                re, im = eq_outputs(rng, kind, qam16)
                dec = cpr.decide(re, qam16) | (cpr.decide(im, qam16) << 2)
                sums[index] += ctl.output_spread(re, im)
                pols.append((re, im, dec))
            blocks.append((first_tag + offset, pols))
        wanted = ["low" if kind in ("half", "mixed") else kind for kind in kinds]
        if all(band(sums[i]) == wanted[i] for i in range(2)):
            return blocks
    raise SystemExit(f"gen: no draw of {EQ_DRAWS} puts the window at tag {first_tag} in bands {kinds}")


def eq_lock_stimulus(out):
    """Windows for the equalizer lock, with the live lock expected after each and the losses counted."""
    rng = np.random.default_rng(17)
    monitor = ctl.Monitor()
    stim = [f"{len(EQ_WINDOWS) * ctl.EQ_WINDOW_BLOCKS}"]
    expect = []
    live = False
    sticky = False
    losses = 0
    for window, (qam16, kind_x, kind_y, mimo_lock) in enumerate(EQ_WINDOWS):
        first_tag = (window * ctl.EQ_WINDOW_BLOCKS) & 0xFF
        for tag, ((x_re, x_im, dec_x), (y_re, y_im, dec_y)) in eq_window(rng, first_tag, qam16, (kind_x, kind_y)):
            result = monitor.block(tag, x_re, x_im, y_re, y_im, dec_x, dec_y, bool(qam16), False, 0, 0)
            now = ctl.select_eq_lock(qam16, result["eq_lock"], mimo_lock)
            losses += live and not now
            sticky |= now
            live = now
            words = [tag, 0, 0, 0, qam16, mimo_lock]
            for values in (x_re, x_im, y_re, y_im, dec_x, dec_y):
                words += [int(v) for v in values]
            stim.append(" ".join(str(w) for w in words))
        spread = result["eq_window"]
        print(f"gen: equalizer lock window {window}: spread {spread[0]} {spread[1]}, lock {int(monitor.eq_lock)}, "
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
