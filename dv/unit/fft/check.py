#!/usr/bin/env python3
"""Check the transform outputs against numpy.fft and the other build."""
import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import fftref  # noqa: E402

ROOT = Path(__file__).resolve().parents[3]


def read_blocks(path, points, header):
    rows = []
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        values = [int(v) for v in line.split()]
        if len(values) != header + 2 * points:
            raise SystemExit(f"{path}: a line holds {len(values)} values, expected {header + 2 * points}")
        head = values[:header]
        z = np.array(values[header:header + points]) + 1j * np.array(values[header + points:])
        rows.append((head, z))
    return rows


def check_transform(out, label, points, reference, exact):
    names = [line.split()[0] for line in (out / f"{label}_in.names").read_text().split("\n") if line.strip()]
    inputs = read_blocks(out / f"{label}_in.txt", points, 1)
    outputs = read_blocks(out / f"{label}_out.txt", points, 2)
    failures = 0
    if len(outputs) != len(inputs):
        print(f"{label}: {len(outputs)} output blocks for {len(inputs)} inputs")
        return 1
    worst_ratio = 0.0
    for index, ((scale_row, x), ((tag, ovf), y)) in enumerate(zip(inputs, outputs)):
        scale = scale_row[0]
        ref, steps = reference(x, scale)
        total = sum(fftref.shifts(scale))
        if np.max(np.abs(ref - exact(x) / 2 ** total)) > 1e-6 * (1 + np.max(np.abs(ref))):
            print(f"{label} {names[index]}: the float steps disagree with numpy.fft")
            failures += 1
        must, safe = steps.verdict()
        err = np.abs(y - ref)
        note = ""
        if tag != index % 256:
            note = f"tag {tag}"
        elif must and not ovf:
            note = "saturation expected but ovf low"
        elif safe and ovf:
            note = "ovf asserted where no stage can saturate"
        elif not ovf and np.max(err) > steps.err:
            note = f"error {np.max(err):.2f} over the bound {steps.err:.2f}"
        if not ovf:
            worst_ratio = max(worst_ratio, np.max(err) / steps.err)
        status = "FAIL" if note else "ok"
        print(f"{label} {index:3d} {names[index]:<18} scale {scale:02x} ovf {ovf} "
              f"max {np.max(err):8.2f} rms {np.sqrt(np.mean(err ** 2)):7.2f} bound {steps.err:7.2f} {status} {note}")
        failures += bool(note)
    print(f"{label}: {len(outputs)} blocks, {failures} failed, largest error/bound {worst_ratio:.3f}")
    return failures


def compare_builds(out, lanes):
    other = out.parent / ("160" if lanes == 16 else "16")
    failures = 0
    for label in ("fwd", "inv"):
        mine = out / f"{label}_out.txt"
        theirs = other / f"{label}_out.txt"
        if not theirs.exists():
            print(f"{label}: the other build has no output yet, build comparison not run")
            continue
        same = mine.read_text() == theirs.read_text()
        print(f"{label}: output {'identical to' if same else 'DIFFERS from'} {theirs}")
        failures += not same
    return failures


def compare_model(out):
    sys.path.insert(0, str(ROOT / "dv" / "model"))
    try:
        from rk_model import fft as model
        fwd = model.fwd256
        inv = model.inv192
    except (ImportError, AttributeError) as err:
        print(f"model: no usable rk_model.fft ({err}), bit-exact comparison not run")
        return 0
    failures = 0
    for label, points, func in (("fwd", 256, fwd), ("inv", 192, inv)):
        inputs = read_blocks(out / f"{label}_in.txt", points, 1)
        outputs = read_blocks(out / f"{label}_out.txt", points, 2)
        for index, ((scale_row, x), ((_, ovf), y)) in enumerate(zip(inputs, outputs)):
            re, im, movf = func(x.real.astype(int), x.imag.astype(int), scale_row[0])
            model_y = np.array(re) + 1j * np.array(im)
            if not np.array_equal(model_y, y) or bool(movf) != bool(ovf):
                bad = int(np.sum(model_y != y))
                print(f"model {label} block {index}: {bad} elements differ, ovf model {int(movf)} rtl {ovf}")
                failures += 1
        print(f"model {label}: {len(outputs)} blocks compared bit for bit")
    return failures


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()
    out = Path(args.out)

    failures = check_transform(out, "fwd", 256, fftref.fwd256, np.fft.fft)
    failures += check_transform(out, "inv", 192, fftref.inv192, lambda z: np.fft.ifft(z) * len(z))
    failures += compare_builds(out, args.lane_samples)
    failures += compare_model(out)
    print("check.py:", "PASS" if failures == 0 else f"FAIL ({failures})")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
