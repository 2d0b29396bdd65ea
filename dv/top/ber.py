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
import rk_channel as channel  # noqa: E402

TARGETS = {"float": 0.3, "theory": 1.0, "tracking": 0.5}


def read_point(build, case, lanes):
    path = build / f"top.{case}" / str(lanes) / "ber.txt"
    if not path.exists():
        return None
    modulation, esn0, rate, errors, total = path.read_text().split()
    return float(esn0), float(errors), int(total)


def float_point(case):
    """Errors and bits of the floating-point model on the channel of one case."""
    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    tx = channel.generate(config)
    return check.float_ber(tx, plan, config)


def snr_at(points, ber):
    """Es/N0 where log10 BER crosses ber, linear between the two points that bracket it."""
    points = sorted(points)
    logs = [(snr, np.log10(errors / total)) for snr, errors, total in points if errors > 0]
    target = np.log10(ber)
    for (low, low_log), (high, high_log) in zip(logs, logs[1:]):
        if (low_log - target) * (high_log - target) <= 0 and low_log != high_log:
            return low + (target - low_log) * (high - low) / (high_log - low_log), True
    if len(logs) < 2:
        return float("nan"), False
    (low, low_log), (high, high_log) = logs[:2] if target > logs[0][1] else logs[-2:]
    if low_log == high_log:
        return float("nan"), False
    return low + (target - low_log) * (high - low) / (high_log - low_log), False


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default=os.environ.get("BUILD", "build"))
    parser.add_argument("--lanes", type=int, default=16)
    args = parser.parse_args()
    build = Path(args.build)
    ok = True
    crossing = {}

    for modulation in ("qpsk", "16qam"):
        theory = rk_ber.required_esn0(modulation, gen.REFERENCE_BER)
        for rotation in ("", "_static"):
            label = f"{modulation}{rotation}"
            hardware, floating = [], []
            for step in gen.BER_STEPS_DB:
                case = f"ber_{modulation}{rotation}_{step}"
                point = read_point(build, case, args.lanes)
                if point is None:
                    print(f"{case}: no ber.txt under {build}, run the case first")
                    ok = False
                    continue
                hardware.append(point)
                print(f"{case}: hardware BER {point[1] / point[2]:.3e} ({point[1]:g} errors in {point[2]} bits) "
                      f"at Es/N0 {point[0]} dB", flush=True)
                if point[1] < gen.BER_ERRORS:
                    print(f"{case}: fewer than {gen.BER_ERRORS} errors, the point is too weak")
                    ok = False
                measured = float_point(case)
                if measured is None:
                    print(f"{case}: the float model found no frame start")
                    ok = False
                    continue
                floating.append((point[0], measured[0], measured[1]))
                print(f"{case}: float model BER {measured[0] / measured[1]:.3e} ({measured[0]:g} errors)", flush=True)
            crossing[label] = (snr_at(hardware, gen.REFERENCE_BER), snr_at(floating, gen.REFERENCE_BER), theory)

    # Penalties at the 1e-2 point
    print(f"\nEs/N0 at BER {gen.REFERENCE_BER:g}, interpolated between the three points of each curve")
    for label, ((hardware, inside), (floating, float_inside), theory) in crossing.items():
        note = "" if inside and float_inside else " (outside the measured range, extrapolated)"
        print(f"{label}: hardware {hardware:.2f} dB, float model {floating:.2f} dB, theory {theory:.2f} dB{note}")
    rows = []
    for modulation in ("qpsk", "16qam"):
        (hardware, inside), (floating, _), theory = crossing[modulation]
        rows.append((f"{modulation} implementation loss against the float model", hardware - floating, "float"))
        rows.append((f"{modulation} implementation loss against theory", hardware - theory, "theory"))
        static = crossing[f"{modulation}_static"][0][0]
        rows.append((f"{modulation} tracking penalty at 1 Mrad/s", hardware - static, "tracking"))
    print()
    for name, value, target in rows:
        met = np.isfinite(value) and value <= TARGETS[target]
        ok &= bool(met)
        print(f"{name}: {value:.2f} dB, target {TARGETS[target]} dB " + ("met" if met else "MISSED"))
    print("ber " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
