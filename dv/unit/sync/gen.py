#!/usr/bin/env python3
"""Write the frame search vectors"""

import argparse
import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
import cases  # noqa: E402
from rk_model import frame  # noqa: E402

BAUD = 64e9
BLOCK = 120
FRAME = 128 * BLOCK


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default=cases.DEFAULT)
    args = parser.parse_args()
    name = args.case
    case = cases.CASES[name]
    frames = case["frames"]
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    rng = np.random.default_rng(cases.SEED)
    start = BLOCK * case["ref_tag"] + case["frame_sym"]
    count = start + frames * FRAME + 4 * BLOCK
    count = -(-count // BLOCK) * BLOCK
    swap = cases.setting(name, "swap", False)
    exchange = cases.setting(name, "exchange", False)
    exchange_block = None
    if exchange:
        exchange_block = (start + 239) // BLOCK + cases.EXCHANGE_EFFECT
        print(f"gen: outputs exchanged up to block {exchange_block}")
    levels = cases.per_frame(cases.setting(name, "level", 1.0), frames)
    offsets = cases.per_frame(case["freq"], frames)
    esn0 = cases.setting(name, "esn0", cases.ESN0_DB)
    print(f"gen: case {name}, {count // BLOCK} blocks, frames start at symbol {start}")

    # Data with the training and pilots of each frame
    if cases.setting(name, "qpsk", False):
        levels_data = np.array([-572, 572])
    else:
        levels_data = np.array([-768, -256, 256, 768])
    copy = cases.setting(name, "false_copy")
    streams = {}
    for pol in ("x", "y"):
        data = rng.choice(levels_data, count) + 1j * rng.choice(levels_data, count)
        source = ("y" if pol == "x" else "x") if swap else pol
        train_re, train_im = frame.training(source)
        pilot_re, pilot_im = frame.pilots(source)
        for index in range(frames):
            origin = start + index * FRAME
            if case["training"][index]:
                data[origin:origin + 240] = train_re + 1j * train_im
            for j in range(2, 128):
                data[origin + BLOCK * j] = pilot_re[j - 2] + 1j * pilot_im[j - 2]
        if copy is not None:
            data[start - copy:start - copy + 240] = train_re + 1j * train_im
        streams[pol] = data

    # Turn the outputs by 45 degrees over the mixed frames
    mixed_end = start + cases.setting(name, "mixed", 0) * FRAME
    if mixed_end > start:
        ahead = slice(0, mixed_end)
        x, y = streams["x"][ahead].copy(), streams["y"][ahead].copy()
        streams["x"][ahead] = (x + y) / np.sqrt(2)
        streams["y"][ahead] = (y - x) / np.sqrt(2)
        print(f"gen: outputs mixed by 45 degrees up to symbol {mixed_end}")

    # Turn the Y stream against the X stream
    turn = cases.setting(name, "phase", 0.0)
    if turn:
        streams["y"] = streams["y"] * np.exp(1j * turn)
        print(f"gen: Y stream turned by {turn} rad against X")

    # Level and offset change at frame starts, before the first frame they take the first entry
    position = np.arange(count)
    frame_of = np.clip((position - start) // FRAME, 0, frames - 1)
    gain = np.array(levels)[frame_of]
    step = np.array(offsets)[frame_of] / BAUD
    if copy is not None:
        print(f"gen: false training copy at symbol {start - copy}")

    # Common carrier, independent noise scaled with the level
    sigma2 = 2 * np.pi * cases.LINEWIDTH / BAUD
    phase = np.cumsum(rng.normal(0, np.sqrt(sigma2), count)) / (2 * np.pi)
    phase += np.concatenate([[0.0], np.cumsum(step[:-1])]) + rng.uniform(0, 1)
    sigma = np.sqrt(2 * 572 ** 2 / (2 * 10 ** (esn0 / 10)))
    columns = []
    for pol in ("x", "y"):
        rx = streams[pol] * np.exp(2j * np.pi * phase)
        rx += rng.normal(0, sigma, count) + 1j * rng.normal(0, sigma, count)
        rx *= gain
        columns.append(np.clip(np.floor(rx.real + 0.5), -2048, 2047).astype(np.int64))
        columns.append(np.clip(np.floor(rx.imag + 0.5), -2048, 2047).astype(np.int64))

    # Exchange the outputs ahead of the block where the tracker exchanges its rows
    if exchange_block is not None:
        ahead = slice(0, exchange_block * BLOCK)
        for k in range(2):
            columns[k][ahead], columns[k + 2][ahead] = columns[k + 2][ahead].copy(), columns[k][ahead].copy()

    restarts = [(start + index * FRAME) // BLOCK + 64 for index in cases.setting(name, "restart", [])]
    hold = cases.setting(name, "hold")
    holds = [] if hold is None else [(start + hold[0] * FRAME) // BLOCK + hold[1] + k for k in range(hold[2])]
    np.save(out / "columns.npy", np.array(columns))
    per_beat = BLOCK // args.block_beats
    beats = count // per_beat
    with open(out / "in.hex", "w") as handle:
        for beat in range(beats):
            word = 0
            lo = beat * per_beat
            for part in columns:
                chunk = 0
                for k, value in enumerate(part[lo:lo + per_beat]):
                    chunk |= (int(value) & 0xFFF) << (12 * k)
                word = (word << (12 * per_beat)) | chunk
            handle.write(f"{word:x}\n")
    with open(out / "params.hex", "w") as handle:
        hold_range = [holds[0], holds[-1] + 1] if holds else [0, 0]
        for value in [beats, cases.THRESH, cases.MISS_LIMIT, len(restarts)] + restarts + hold_range:
            handle.write(f"{value:x}\n")
    expect = dict(start=start, frames=frames, training=case["training"], swap=swap, freq=offsets,
                  blocks=count // BLOCK, restarts=restarts, holds=holds,
                  false_copy=None if copy is None else start - copy, exchange_block=exchange_block,
                  mixed_end=mixed_end, phase=turn)
    (out / "expect.json").write_text(json.dumps(expect))
    print(f"gen: wrote {beats} beats to {out}/in.hex")
    return 0


if __name__ == "__main__":
    sys.exit(main())
