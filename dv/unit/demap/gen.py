#!/usr/bin/env python3
"""Demapper vectors with a closed-form max-log reference."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "..", "model"))
from rk_model import demap  # noqa: E402

LEVELS_16QAM = np.array([-768, -256, 256, 768])
LEVEL_QPSK = 572
LLR_MAX = 15
MID_RESET_BLOCK = 36
MID_RESET_CYCLES = 3
LATENCY = 5
BUSY_BLOCKS = 6


def maxlog_16qam(y, sigma2):
    """Return (sign LLR, magnitude LLR) per dimension as floats."""
    # Gray bits per level: sign is 1 for negative, magnitude is 1 for outer
    sign_bit = (LEVELS_16QAM < 0).astype(int)
    mag_bit = (np.abs(LEVELS_16QAM) == 768).astype(int)
    dist = (y[:, None] - LEVELS_16QAM[None, :]) ** 2
    out = []
    for bits in (sign_bit, mag_bit):
        d1 = np.min(np.where(bits[None, :] == 1, dist, np.inf), axis=1)
        d0 = np.min(np.where(bits[None, :] == 0, dist, np.inf), axis=1)
        out.append((d1 - d0) / (2.0 * sigma2))
    return out


def maxlog_qpsk(y, sigma2):
    d1 = (y + LEVEL_QPSK) ** 2
    d0 = (y - LEVEL_QPSK) ** 2
    return (d1 - d0) / (2.0 * sigma2)


def bounds(value, slack):
    """Rounded and saturated LLR range for a float LLR with a given slack."""
    lo = np.clip(np.floor(value - slack + 0.5), -LLR_MAX, LLR_MAX).astype(int)
    hi = np.clip(np.floor(value + slack + 0.5), -LLR_MAX, LLR_MAX).astype(int)
    return lo, hi


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    beats = args.block_beats
    sy = 120 // beats
    rng = np.random.default_rng(20261220)
    blocks = 48
    reset_cycles = 6

    # The reset_busy case fills the pipeline before a one-cycle reset, so beats leave as it starts
    busy = args.case == "reset_busy"
    if args.case not in ("", "reset_busy"):
        raise SystemExit(f"unknown case {args.case}")
    mid_reset_cycles = 1 if busy else MID_RESET_CYCLES
    mid_reset_start = None

    # Commit plan per tag: mode, scale select and override scale
    commits = {6: (0, 1, 0x2A0), 10: (1, 0, 0x40), 20: (1, 1, 0x1000), 26: (1, 0, 0x1000), 30: (0, 0, 0x100),
               40: (0, 1, 0xFFFF)}
    scale_choices = [0x100, 0x40, 0x1000, 0x2A0, 0xFFFF, 0x10, 0x7F3]
    stim = []
    expect = []
    cfg_qam16, cfg_ovr, cfg_ns = 0, 1, 0x100
    mode, ovr, ovr_scale = 0, 1, 0x100
    est = (0x100, 0x100)
    est_pending = None
    pending = None
    model = demap.Demap(qam16=False, noise_ovr=True, noise_scale=0x100)
    cycle = 0

    def idle_line(valid, beat, tag, fl, fs, fr, vals, done, rst_n=1, mon=(0, 0, 0, 0)):
        cp, ct = (1, pending[0]) if pending else (0, 0)
        return ([valid, beat, tag, cfg_ns, cfg_qam16, cp, ct, fl, fs, fr, done, rst_n, cfg_ovr] + list(mon) +
                list(vals))

    # Reset with junk on the bus
    for _ in range(reset_cycles):
        junk = rng.integers(-2048, 2048, 4 * sy)
        stim.append(idle_line(1, 0, 0, 1, 0, 0, junk, 0, rst_n=0))
        cycle += 1

    # Blocks in flight when the second reset starts are lost
    beat_cycles = []
    done_next = 0
    print(f"gen: {blocks} blocks, {sy} symbols per beat, {beats} beats per block")
    for tag in range(blocks):
        # Stage the commit a few blocks ahead and change the inputs early
        if tag + 3 in commits:
            pending = (tag + 3, commits[tag + 3])
            model.commit(tag + 3, *(bool(v) for v in commits[tag + 3][:2]), commits[tag + 3][2])
        if pending and tag >= pending[0] - 2:
            cfg_qam16, cfg_ovr, cfg_ns = pending[1]
        elif rng.random() < 0.5:
            # The override input moves between commits, and no block may use it
            cfg_ns = int(rng.choice(scale_choices))
        frame_lock = int(tag >= 4 and tag % 9 != 0)
        if rng.random() < 0.4:
            frame_ref = (tag + int(rng.choice([0, 128]))) % 256
        else:
            frame_ref = int(rng.integers(0, 256))
        frame_sym = int(rng.integers(0, 128))

        # Reset in mid-traffic, right behind the previous block, with the inputs changed
        if tag == MID_RESET_BLOCK:
            cfg_qam16, cfg_ovr, cfg_ns = 1, 0, 0x2A0
            mid_reset_start = len(stim)
            for _ in range(mid_reset_cycles):
                junk = rng.integers(-2048, 2048, 4 * sy)
                stim.append(idle_line(1, 0, tag, 0, 0, 0, junk, 0, rst_n=0))
            mode, ovr, ovr_scale = 1, 0, 0x2A0
            est = (0x2A0, 0x2A0)
            est_pending = None
            model.reset(True, False, 0x2A0)

        # Estimates from the monitor on beat 0, some replaced before their tag
        mon = (0, 0, 0, 0)
        if tag % 3 == 0 or (tag % 9 == 1 and tag > 1):
            target = (tag + (3 if tag % 3 == 0 else 1)) & 0xFF
            mon = (1, target, int(rng.choice(scale_choices)), int(rng.choice(scale_choices)))

        for beat in range(beats):
            hit = pending is not None and beat == 0 and tag == pending[0]
            if hit:
                mode, ovr, ovr_scale = pending[1]
            if beat == 0 and est_pending is not None and est_pending[0] == tag:
                est = est_pending[1:]
                est_pending = None
            scale = (ovr_scale, ovr_scale) if ovr else est
            # Symbols near the constellation, plus full-range values
            if mode:
                pts = rng.choice(LEVELS_16QAM, 4 * sy)
            else:
                pts = rng.choice([-LEVEL_QPSK, LEVEL_QPSK], 4 * sy)
            vals = pts + rng.normal(0, 120, 4 * sy)
            wide = rng.random(4 * sy) < 0.15
            vals[wide] = rng.integers(-2048, 2048, int(wide.sum()))
            vals = np.clip(np.round(vals), -2048, 2047).astype(int)

            beat_cycles.append(len(stim))
            stim.append(idle_line(1, beat, tag, frame_lock, frame_sym, frame_ref, vals, done_next,
                                  mon=mon if beat == 0 else (0, 0, 0, 0)))
            done_next = 1 if hit else 0
            if hit:
                pending = None
            cycle += 1

            # Reference LLRs, dimension order x_re x_im y_re y_im
            y = vals.astype(float)
            slo, shi, mlo, mhi = (np.zeros(4 * sy, dtype=int) for _ in range(4))
            for pol in range(2):
                part = slice(2 * pol * sy, (2 * pol + 2) * sy)
                sigma2 = 256.0 * 65536.0 / scale[pol]
                if mode:
                    sign, mag = maxlog_16qam(y[part], sigma2)
                    # 16QAM uses the scale as given, so the match is exact
                    slo[part], shi[part] = bounds(sign, 0.0)
                    mlo[part], mhi[part] = bounds(mag, 0.0)
                else:
                    # The QPSK scale is rounded to an integer, so allow its error
                    slack = 0.5 * 2048.0 / 32768.0 + 1e-9
                    slo[part], shi[part] = bounds(maxlog_qpsk(y[part], sigma2), slack)
            # Bit-exact values from the transaction-level model
            exact_x = demap.llr(vals[0:sy], vals[sy:2 * sy], scale[0], bool(mode))
            exact_y = demap.llr(vals[2 * sy:3 * sy], vals[3 * sy:4 * sy], scale[1], bool(mode))
            exact = np.concatenate([exact_x, exact_y])
            if beat == 0:
                block_out = model.process(tag, *(np.zeros(120, dtype=np.int64) for _ in range(4)))
                if (block_out["scale_x"], block_out["scale_y"], block_out["qam16"]) != (*scale, bool(mode)):
                    raise SystemExit(f"block {tag}: the model applies {block_out['scale_x']:#x} "
                                     f"{block_out['scale_y']:#x} mode {block_out['qam16']}, the rules "
                                     f"{scale[0]:#x} {scale[1]:#x} mode {mode}")
            base = beat * sy
            sof = int(frame_lock and (tag - frame_ref) % 128 == 0
                      and base <= frame_sym < base + sy)
            pos = frame_sym - base if sof else 0
            row = [mode, sof, pos]
            for pol in range(2):
                for sym in range(sy):
                    re_i = (2 * pol) * sy + sym
                    im_i = (2 * pol + 1) * sy + sym
                    cell = pol * sy + sym
                    row += [slo[re_i], shi[re_i], exact[cell, 0], slo[im_i], shi[im_i],
                            exact[cell, 1], mlo[re_i], mhi[re_i], exact[cell, 2],
                            mlo[im_i], mhi[im_i], exact[cell, 3]]
            expect.append(row)

        # The estimate is pending from the end of beat 0
        if mon[0]:
            est_pending = mon[1:]
            model.estimate(*mon[1:])

        # Gap between blocks, none before the mid-traffic reset
        no_gap = tag + 1 == MID_RESET_BLOCK
        if busy and MID_RESET_BLOCK - BUSY_BLOCKS <= tag < MID_RESET_BLOCK:
            no_gap = True
        gap = 0 if no_gap else int(rng.integers(0, 5))
        for _ in range(gap):
            junk = rng.integers(-2048, 2048, 4 * sy)
            stim.append(idle_line(0, 0, 0, frame_lock, frame_sym, frame_ref, junk, done_next))
            done_next = 0
            cycle += 1

    # Drain
    for _ in range(12):
        stim.append(idle_line(0, 0, 0, 0, 0, 0, np.zeros(4 * sy, dtype=int), done_next))
        done_next = 0

    # Check a beat leaves in the first cycle of the reset
    if busy and not all(stim[c][0] and stim[c][11] for c in range(mid_reset_start - LATENCY, mid_reset_start)):
        raise SystemExit("reset_busy: the pipeline is not full when the reset starts")

    # Drop the beats whose pipeline or output cycle saw the reset
    kept = []
    for cycle, row in zip(beat_cycles, expect):
        if all(stim[c][11] for c in range(cycle, min(cycle + LATENCY + 1, len(stim)))):
            kept.append(row)
    print(f"gen: {len(expect) - len(kept)} beats lost to the mid-traffic reset")
    expect = kept

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        f.write(f"{len(stim)} {reset_cycles}\n")
        for row in stim:
            f.write(" ".join(str(int(v)) for v in row) + "\n")
    with open(os.path.join(args.out, "expect.txt"), "w") as f:
        f.write(f"{len(expect)}\n")
        for row in expect:
            f.write(" ".join(str(int(v)) for v in row) + "\n")
    print(f"gen: {len(stim)} cycles, {len(expect)} output beats written to {args.out}")


if __name__ == "__main__":
    main()
