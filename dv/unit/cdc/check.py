#!/usr/bin/env python3
"""Check the CD spectra against the model, numpy and the other build."""
import argparse
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE.parent / "fft"))
import fftref  # noqa: E402

NEW = 160
OLD = 96
POINTS = 256


def rows(path):
    return [[int(v) for v in line.split()] for line in path.read_text().split("\n") if line.strip()]


def complex_parts(values, count, parts):
    arr = np.array(values).reshape(parts, count)
    return [arr[2 * p] + 1j * arr[2 * p + 1] for p in range(parts // 2)]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()
    out = Path(args.out)

    sent = rows(out / "blocks.txt")
    blocks = [row for row in sent if row[0] != 2]
    expected = rows(out / "expected.txt")
    got = rows(out / "cdc_out.txt")
    banks = {}
    for row in rows(out / "banks.txt"):
        banks[(row[0], row[1])] = np.array(row[2:2 + POINTS]) + 1j * np.array(row[2 + POINTS:])
    failures = 0
    if len(got) != len(blocks):
        print(f"{len(got)} output blocks for {len(blocks)} inputs")
        return 1

    # Bank and scale of every block from the request schedule
    swap_tags = {row[2] for row in blocks if row[2] >= 0}
    commits = {row[3]: row[4] for row in blocks if row[3] >= 0}
    bank = 0
    scale = 0x55
    previous = None
    for block, model_row, rtl_row in zip(blocks, expected, got):
        phase, tag = block[0], block[1]

        # After the datapath reset the window starts empty and the bank select is kept
        if phase == 3 and tag == 0:
            previous = None
        if phase < 2 and tag in swap_tags:
            bank ^= 1
        if phase < 2:
            scale = commits.get(tag, scale)
        current = complex_parts(block[5:], NEW, 4)
        rtl = complex_parts(rtl_row[1:], POINTS, 4)
        model = complex_parts(model_row[4:], POINTS, 4)
        notes = []
        if rtl_row[0] != tag:
            notes.append(f"tag {rtl_row[0]}")
        if model_row[1] != bank or model_row[3] != scale:
            notes.append(f"model used bank {model_row[1]} scale {model_row[3]:02x}")
        exact = all(np.array_equal(a, b) for a, b in zip(rtl, model))
        if not exact:
            notes.append("differs from the model")

        # Float reference of the window, transform and coefficients
        errors = {}
        bound = 0.0
        for pol in range(2):
            old = np.zeros(OLD, complex) if previous is None else previous[pol][NEW - OLD:]
            window = np.concatenate([old, current[pol]])
            _, steps = fftref.fwd256(window, scale)
            spectrum = np.fft.fft(window) / 2 ** sum(fftref.shifts(scale))
            for which in (0, 1):
                h = banks[(min(phase, 1), which)]
                ref = spectrum * h / 4096
                limit = steps.err * np.abs(h) / 4096 + fftref.HALF
                errors[which] = errors.get(which, 0) + int(np.sum(np.abs(rtl[pol] - ref) > limit))
            bound = max(bound, steps.err)
        if errors[bank]:
            notes.append(f"{errors[bank]} bins outside the float bound for bank {bank}")
        if phase != 0 and errors[bank ^ 1] < POINTS:
            notes.append(f"only {errors[bank ^ 1]} bins rule out bank {bank ^ 1}")
        previous = current
        status = "FAIL " + ", ".join(notes) if notes else "ok"
        print(f"block {tag:2d} phase {phase} bank {bank} scale {scale:02x} model {'exact' if exact else 'DIFF '} "
              f"float bound {bound:6.2f} {status}")
        failures += bool(notes)

    # Same bits in both builds
    other = out.parent / ("160" if args.lane_samples == 16 else "16") / "cdc_out.txt"
    if other.exists():
        same = other.read_text() == (out / "cdc_out.txt").read_text()
        print(f"output {'identical to' if same else 'DIFFERS from'} {other}")
        failures += not same
    else:
        print("the other build has no output yet, build comparison not run")

    print("check.py:", "PASS" if failures == 0 else f"FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
