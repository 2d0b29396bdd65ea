#!/usr/bin/env python3
"""Write the carrier recovery vectors"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cases  # noqa: E402
import stimulus  # noqa: E402


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default=cases.DEFAULT)
    args = parser.parse_args()
    case = cases.CASES[args.case]
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    beats = args.block_beats
    per_beat = stimulus.BLOCK // beats
    blocks = case["frames"] * stimulus.FRAME_BLOCKS
    rng = np.random.default_rng(cases.SEED)
    print(f"gen: case {args.case}, {blocks} blocks, {beats} beats per block")

    # Transmit, then impair both polarizations
    columns = {}
    truth = {}
    for pol in ("x", "y"):
        data, known = stimulus.transmit(rng, blocks, case["qam16"], cases.FRAME_SYM,
                                        cases.REF_TAG, pol, case.get("mode_block"))
        steps = [(position, cycles) for name, position, cycles in cases.steps(case) if name == pol]
        for position, cycles in steps:
            print(f"gen: {pol} steps by {cycles} cycles at block {position // 120} symbol {position % 120}")
        rx, phase = stimulus.channel(rng, data, case["esn0"], cases.LINEWIDTH, cases.FREQ_OFFSET, steps)
        columns[pol] = stimulus.quantize(rx)
        truth[pol] = (data, known, phase)
        np.save(out / f"tx_{pol}.npy", data)
        np.save(out / f"known_{pol}.npy", known)
        np.save(out / f"phase_{pol}.npy", phase)
        np.save(out / f"rx_{pol}.npy", rx)

    # One memory word per beat, element 0 in the low bits
    with open(out / "in.hex", "w") as handle:
        for beat in range(blocks * beats):
            word = 0
            parts = [columns["x"][0], columns["x"][1], columns["y"][0], columns["y"][1]]
            lo = beat * per_beat
            for part in parts:
                chunk = 0
                for k, value in enumerate(part[lo:lo + per_beat]):
                    chunk |= (int(value) & 0xFFF) << (12 * k)
                word = (word << (12 * per_beat)) | chunk
            handle.write(f"{word:x}\n")

    word = int(np.floor(cases.FREQ_OFFSET / stimulus.BAUD * 2 ** 23 + 0.5))
    params = [blocks * beats, cases.FRAME_SYM, cases.REF_TAG, cases.LOCK_BLOCK,
              word & 0x1FFFFF, cases.FREQ_BLOCK, (cases.FREQ_BLOCK + 64) & 0xFF,
              int(case["qam16"]), case.get("slip_log2", cases.SLIP_LOG2),
              case.get("mode_block", cases.NO_BLOCK),
              int(not case["qam16"]), *case.get("unlock", (cases.NO_BLOCK, cases.NO_BLOCK)),
              *case.get("size_change", (cases.NO_BLOCK, cases.SLIP_LOG2)),
              int(case.get("back_to_back", False))]
    with open(out / "params.hex", "w") as handle:
        for value in params:
            handle.write(f"{value:x}\n")
    if case.get("back_to_back"):
        print("gen: beats back to back")
    if "slip_log2" in case:
        print(f"gen: pilot sum of 2^{case['slip_log2']} blocks from reset")
    if "size_change" in case:
        print(f"gen: pilot sum of 2^{case['size_change'][1]} blocks from block {case['size_change'][0]}")
    if "unlock" in case:
        print(f"gen: frame lock off from block {case['unlock'][0]} to block {case['unlock'][1]}")
    print(f"gen: wrote {out}/in.hex and params.hex, freq word {word}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
