#!/usr/bin/env python3
"""Matrix vectors for the rk_cdiv testbench"""
import argparse
import os

import numpy as np

FULL = 8192
SEED = 20261
COND_MAX = 8.0
FIT = 1.75


def unitary(rng):
    z = rng.normal(size=(2, 2)) + 1j * rng.normal(size=(2, 2))
    q, r = np.linalg.qr(z)
    return q * (np.diag(r) / np.abs(np.diag(r)))


def quantize(h):
    re = np.clip(np.round(h.real * 4096), -FULL, FULL - 1)
    im = np.clip(np.round(h.imag * 4096), -FULL, FULL - 1)
    return re.astype(int) + 1j * im.astype(int)


def largest(h):
    return max(np.max(np.abs(h.real)), np.max(np.abs(h.imag)))


def conditioned(rng, count):
    out = []
    while len(out) < count:
        kappa = np.exp(rng.uniform(0.0, np.log(COND_MAX)))
        h = unitary(rng) @ np.diag([1.0, 1.0 / kappa]) @ unitary(rng)
        high = FIT / largest(h)
        low = largest(np.linalg.inv(h)) / FIT
        if low > high:
            continue
        scale = np.exp(rng.uniform(np.log(low), np.log(high)))
        out.append(quantize(h * scale))
    return out


def full_range(rng, count):
    out = []
    for index in range(count):
        h = rng.integers(-FULL, FULL, size=(2, 2)) + 1j * rng.integers(-FULL, FULL, size=(2, 2))
        h = np.floor_divide(h.real, 1 << (index % 4)) + 1j * np.floor_divide(h.imag, 1 << (index % 4))
        out.append(h.astype(complex))
    # Corners with the largest det
    out.append(np.array([[-FULL - FULL * 1j, FULL - 1], [-(FULL - 1), -FULL - FULL * 1j]]))
    out.append(np.array([[-FULL, 0], [0, -FULL]], dtype=complex))
    out.append(np.array([[FULL - 1 + (FULL - 1) * 1j, -FULL], [FULL - 1, FULL - 1 + (FULL - 1) * 1j]]))
    return out


def near_singular(rng, count):
    out = []
    for index in range(count):
        if index % 2 == 0:
            # det near the 2^-6 threshold on both sides
            target = np.exp(rng.uniform(np.log(2.0**-9), np.log(2.0**-3)))
            a = rng.uniform(0.5, 1.5) * np.exp(2j * np.pi * rng.uniform())
            b = rng.uniform(-1.5, 1.5) + 1j * rng.uniform(-1.5, 1.5)
            c = rng.uniform(-1.5, 1.5) + 1j * rng.uniform(-1.5, 1.5)
            det = target * np.exp(2j * np.pi * rng.uniform())
            d = (det + b * c) / a
            h = np.array([[a, b], [c, d]])
            if largest(h) >= 1.99:
                h = h * (1.99 / largest(h))
        else:
            # Inverse near the output limit
            kappa = np.exp(rng.uniform(0.0, np.log(COND_MAX)))
            h = unitary(rng) @ np.diag([1.0, 1.0 / kappa]) @ unitary(rng)
            h = h * largest(np.linalg.inv(h)) / rng.uniform(1.85, 2.15)
            if largest(h) >= 1.99:
                continue
        out.append(quantize(h))
    return out


def singular(rng, count):
    out = [np.zeros((2, 2), dtype=complex)]
    while len(out) < count:
        x = rng.integers(-FULL, FULL) + 1j * rng.integers(-FULL, FULL)
        y = rng.integers(-FULL, FULL) + 1j * rng.integers(-FULL, FULL)
        k = [1, -1, 1j, -1j][len(out) % 4]
        if len(out) % 3 == 0:
            out.append(np.array([[x, y], [0, 0]]))
        else:
            out.append(np.array([[x, y], [k * x, k * y]]))
    # det of a few LSBs
    out.append(np.array([[1, 0], [0, 1]], dtype=complex))
    out.append(np.array([[300, 0], [0, 800]], dtype=complex))
    return out


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    rng = np.random.default_rng(SEED)
    sets = [
        ("conditioned", conditioned(rng, 3000)),
        ("full_range", full_range(rng, 2000)),
        ("near_singular", near_singular(rng, 600)),
        ("singular", singular(rng, 60)),
    ]
    cases = []
    for name, matrices in sets:
        for h in matrices:
            cases.append((name, h))
        print(f"gen: {len(matrices)} {name} matrices")
    order = rng.permutation(len(cases))
    cases = [cases[i] for i in order]

    # Both engines run back to back, with a few idle cycles
    lines = []
    slots = [[], []]
    index = 0
    while index < len(cases):
        if rng.uniform() < 0.05:
            lines.append("0 " + " ".join(["0"] * 18))
            continue
        fields = []
        valid = 0
        for engine in range(2):
            if index < len(cases) and rng.uniform() < 0.97:
                name, h = cases[index]
                valid |= 1 << engine
                slots[engine].append(index)
                ident = len(slots[engine]) % 256
                words = []
                for entry in h.reshape(4):
                    words += [int(entry.real) & 0x3FFF, int(entry.imag) & 0x3FFF]
                fields.append(f"{ident:02x} " + " ".join(f"{w:04x}" for w in words))
                index += 1
            else:
                fields.append("00 " + " ".join(["0000"] * 8))
        lines.append(f"{valid:x} " + " ".join(fields))

    with open(os.path.join(args.out, "cdiv_in.txt"), "w") as handle:
        handle.write(f"{len(lines)}\n")
        handle.write("\n".join(lines) + "\n")
    np.savez(
        os.path.join(args.out, "cdiv_cases.npz"),
        h=np.array([c[1] for c in cases]),
        name=np.array([c[0] for c in cases]),
        slot0=np.array(slots[0]),
        slot1=np.array(slots[1]),
    )
    print(f"gen: {len(cases)} matrices in {len(lines)} cycles")


if __name__ == "__main__":
    main()
