#!/usr/bin/env python3
"""Write the transform test vectors."""
import argparse
from pathlib import Path

import numpy as np

WORD_MIN = -8192
WORD_MAX = 8191
SEED = 20261


def clip(z):
    re = np.clip(np.round(z.real), WORD_MIN, WORD_MAX).astype(int)
    im = np.clip(np.round(z.imag), WORD_MIN, WORD_MAX).astype(int)
    return re, im


def tone(points, freq, amp, phase=0.0):
    n = np.arange(points)
    return amp * np.exp(1j * (2 * np.pi * freq * n / points + phase))


def cases(points, rng):
    """Blocks as (name, scale, complex samples)."""
    out = []

    # Impulses
    for pos, amp, scale in ((0, 4000, 0x55), (37, -3000, 0x00), (points - 1, 8191, 0xAA), (101, 2500, 0x1B)):
        x = np.zeros(points, complex)
        x[pos] = amp * (1 + 0.5j)
        out.append((f"impulse{pos}", scale, x))

    # Tones on and between bins
    for freq, amp, scale in ((5, 4000, 0xAA), (-17, 3000, 0xAA), (64, 2000, 0x5A), (12.5, 3000, 0xAA),
                             (95.25, 5000, 0xA9), (points // 2, 8000, 0xAA)):
        out.append((f"tone{freq}", scale, tone(points, freq, amp, 0.3)))

    # Full scale and worst-case growth
    corner = np.full(points, WORD_MAX + 1j * WORD_MAX)
    out.append(("dc_full_55", 0x55, corner))
    out.append(("dc_full_aa", 0xAA, corner))
    out.append(("dc_full_ff", 0xFF, corner))
    alt = WORD_MAX * np.where(np.arange(points) % 2, -1, 1) * (1 - 1j)
    out.append(("alternate_ff", 0xFF, alt))
    out.append(("alternate_55", 0x55, alt))
    low = np.full(points, complex(WORD_MIN, WORD_MIN))
    out.append(("min_ff", 0xFF, low))
    square = np.where(np.cos(2 * np.pi * 3 * np.arange(points) / points) >= 0, 1, -1)
    out.append(("corner_square_ff", 0xFF, WORD_MAX * (1 + 1j) * square))

    # A corner value meeting a 45 degree twiddle saturates only in the multiply
    spike = np.zeros(points, complex)
    if points == 256:
        spike[32 + 64 * np.arange(4)] = WORD_MAX * (1 + 1j) * 1j ** np.arange(4)
    else:
        spike[24] = WORD_MAX * (1 - 1j)
    out.append(("twiddle_saturate", 0xFE if points == 256 else 0xFC, spike))

    # Random vectors
    for index in range(6):
        z = rng.uniform(WORD_MIN, WORD_MAX, points) + 1j * rng.uniform(WORD_MIN, WORD_MAX, points)
        out.append((f"uniform{index}", 0xFF if index % 2 else 0xAA, z))
    for index in range(12):
        z = 572 * (rng.normal(size=points) + 1j * rng.normal(size=points))
        out.append((f"nominal{index}", 0x55, z))
    for index in range(4):
        z = 6 * (rng.normal(size=points) + 1j * rng.normal(size=points))
        out.append((f"small{index}", 0x00, z))
    for index in range(8):
        scale = int(rng.integers(0, 256))
        amp = 8000 / 2 ** (8 - sum((scale >> (2 * i)) & 3 for i in range(4)) / 2 + 1)
        z = amp * (rng.normal(size=points) + 1j * rng.normal(size=points))
        out.append((f"mixed{index}", scale, z))
    return out


def write(path, blocks):
    with open(path, "w") as f:
        for name, scale, z in blocks:
            re, im = clip(z)
            f.write(" ".join(str(v) for v in [scale, *re, *im]) + "\n")
    with open(path.with_suffix(".names"), "w") as f:
        for name, scale, _ in blocks:
            f.write(f"{name} {scale}\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    rng = np.random.default_rng(SEED)
    fwd = cases(256, rng)
    inv = cases(192, rng)
    write(out / "fwd_in.txt", fwd)
    write(out / "inv_in.txt", inv)
    print(f"wrote {len(fwd)} forward and {len(inv)} inverse blocks to {out}")


if __name__ == "__main__":
    main()
