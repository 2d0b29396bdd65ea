#!/usr/bin/env python3
"""Implementation loss and tracking penalty from the BER cases"""
import argparse
import os
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[1] / "dv" / "model"))

import check  # noqa: E402
import gen  # noqa: E402
import rk_ber  # noqa: E402

TARGETS = {"float": 0.3, "theory": 1.0, "tracking": 0.5}
MODULATIONS = ("qpsk", "16qam")
REFERENCE = gen.REFERENCE_BER


def read_point(build, case, lanes):
    path = build / f"top.{case}" / str(lanes) / "ber.txt"
    if not path.exists():
        return None
    modulation, esn0, rate, errors, total, begin, end = path.read_text().split()
    return float(esn0), float(errors), int(total), int(begin), int(end)


def run_verdict(build, case, lanes):
    path = build / f"top.{case}" / str(lanes) / "failure"
    if not path.exists():
        return "no verdict"
    failure = path.read_text().strip()
    return "passed" if failure == "none" else f"failed ({failure})"


def float_point(build, case, lanes, begin, end):
    """Errors and bits of the floating-point model over the same output blocks as the hardware point."""
    out = build / f"top.{case}" / str(lanes)
    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    tx = check.load_channel(out, config)

    # Take the firmware swap at the block where the hardware made it
    _, commands = check.read_events(out / "events.txt")
    return check.float_ber(tx, plan, config, blocks=end, begin=begin, swapped=check.swap_block(commands))


def crossing(points, ber=REFERENCE):
    """Es/N0 where a curve crosses ber, with log10 BER linear in dB between the two points that bracket it.

    Returns (Es/N0, text): Es/N0 is nan and text says why when no pair of points brackets the crossing.
    """
    points = sorted((snr, errors / total) for snr, errors, total in points)
    if len(points) < 2:
        return float("nan"), f"{len(points)} usable points"
    target = np.log10(ber)
    for (low, low_rate), (high, high_rate) in zip(points, points[1:]):
        if low_rate >= ber > high_rate and high_rate > 0:
            low_log, high_log = np.log10(low_rate), np.log10(high_rate)
            return low + (target - low_log) * (high - low) / (high_log - low_log), f"between {low} and {high} dB"
    if points and all(rate >= ber for _, rate in points):
        return float("nan"), f"above {ber:g} at every point up to {points[-1][0]} dB"
    if points and all(rate < ber for _, rate in points):
        return float("nan"), f"below {ber:g} at every point from {points[0][0]} dB"
    return float("nan"), "not bracketed by two adjacent points"


def log_ber_at(points, snr):
    """log10 BER at snr, linear in dB between the two points that bracket it."""
    points = sorted((point_snr, np.log10(errors / total)) for point_snr, errors, total in points if errors > 0)
    if len(points) < 2:
        return float("nan"), False
    for (low, low_log), (high, high_log) in zip(points, points[1:]):
        if low <= snr <= high:
            return low_log + (snr - low) * (high_log - low_log) / (high - low), True
    (low, low_log), (high, high_log) = points[:2] if snr < points[0][0] else points[-2:]
    return low_log + (snr - low) * (high_log - low_log) / (high - low), False


def penalty_at(modulation, points, snr):
    """Penalty against theory of one curve, read at snr."""
    log_ber, inside = log_ber_at(points, snr)
    if not np.isfinite(log_ber):
        return float("nan"), float("nan"), False
    return 10 ** log_ber, rk_ber.penalty_db(modulation, 10 ** log_ber, snr), inside


def decibels(value):
    return f"{value:.2f} dB" if np.isfinite(value) else "not measured"


def point_cases():
    return [f"ber_{modulation}{rotation}_{step}" for modulation in MODULATIONS for rotation in ("", "_static")
            for step in gen.BER_POINTS_DB]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--lanes", type=int, default=16)
    parser.add_argument("--list", action="store_true", help="print the cases of the BER points and stop")
    args = parser.parse_args()
    if args.list:
        print("\n".join(point_cases()))
        return 0
    build = Path(args.build)
    ok = True
    crossings = {}

    # Hardware and floating-point model at every point of every curve
    for modulation in MODULATIONS:
        for rotation in ("", "_static"):
            label = f"{modulation}{rotation}"
            hardware, floating = [], []
            for step in gen.BER_POINTS_DB:
                case = f"ber_{modulation}{rotation}_{step}"
                point = read_point(build, case, args.lanes)
                if point is None:
                    print(f"{case}: no ber.txt under {build}, run the case first")
                    ok = False
                    continue
                snr, errors, total, begin, end = point
                verdict = run_verdict(build, case, args.lanes)
                print(f"{case}: hardware BER {errors / total:.3e} ({errors:g} errors in {total} bits) at Es/N0 "
                      f"{snr} dB, blocks {begin} to {end - 1}, run {verdict}", flush=True)
                if verdict != "passed":
                    print(f"{case}: the run did not pass, so the point is not used")
                    ok = False
                    continue
                if errors < gen.BER_ERRORS:
                    print(f"{case}: fewer than {gen.BER_ERRORS} hardware errors, the point is too weak")
                    ok = False
                hardware.append((snr, errors, total))
                measured = float_point(build, case, args.lanes, begin, end)
                if measured is None:
                    print(f"{case}: the float model has no frame start by block {begin}")
                    ok = False
                    continue
                floating.append((snr, measured[0], measured[1]))
                print(f"{case}: float model BER {measured[0] / measured[1]:.3e} ({measured[0]:g} errors in "
                      f"{measured[1]} bits)", flush=True)
                if measured[0] < gen.BER_ERRORS:
                    print(f"{case}: fewer than {gen.BER_ERRORS} float model errors, the point is too weak")
                    ok = False
            crossings[label] = (crossing(hardware), crossing(floating))

    # Es/N0 of every curve at BER 1e-2 against the closed form
    print(f"\nEs/N0 at BER {REFERENCE:.0e}, log10 BER interpolated linearly in dB between the two points that "
          f"bracket it")
    for label, ((hardware, hardware_text), (floating, floating_text)) in crossings.items():
        reference = rk_ber.required_esn0(label.split("_")[0], REFERENCE)
        print(f"{label}: hardware {decibels(hardware)} ({hardware_text}), float model {decibels(floating)} "
              f"({floating_text}), closed form {reference:.2f} dB", flush=True)

    # Losses and tracking penalty against the targets
    rows = []
    for modulation in MODULATIONS:
        reference = rk_ber.required_esn0(modulation, REFERENCE)
        (hardware, _), (floating, _) = crossings[modulation]
        (static, _), (float_static, _) = crossings[f"{modulation}_static"]
        rows.append((f"{modulation} loss against the float model", hardware - floating, "float"))
        rows.append((f"{modulation} loss against theory", hardware - reference, "theory"))
        rows.append((f"{modulation} tracking penalty at 1 Mrad/s", hardware - static, "tracking"))
        print(f"{modulation} float model: {decibels(floating - reference)} against theory, tracking penalty "
              f"{decibels(floating - float_static)}, printed only")
        highest = max(gen.BER_POINTS_DB.values())
        if not np.isfinite(hardware) and crossings[modulation][0][1].startswith("above"):
            print(f"{modulation}: the hardware stays above {REFERENCE:g} at +{highest} dB, so its loss against "
                  f"theory exceeds {highest} dB")
    print()
    for name, value, target in rows:
        met = np.isfinite(value) and value <= TARGETS[target]
        ok &= bool(met)
        print(f"{name}: {decibels(value)}, target {TARGETS[target]} dB " + ("met" if met else "MISSED"))
    print("ber " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
