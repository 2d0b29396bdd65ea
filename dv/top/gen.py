#!/usr/bin/env python3
"""Write the vectors of one rk_rx top-level case"""
import argparse
import sys
from dataclasses import asdict, replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_channel as channel  # noqa: E402

FRAME = channel.FRAME_BLOCKS
FFT_SCALE = 0x5555
NOISE_SCALE = 0x100

BASE = channel.ChannelConfig(modulation="16qam", pulse="rrc", esn0_db=16.0, cd_memory=80.0,
                             frame_offset=5000, symbols=0, seed=101)

# Channel and run plan per case, with blocks counted in the last segment
CASES = {
    "awgn_16qam": dict(channel={}, blocks=6 * FRAME),
    "awgn_qpsk": dict(channel=dict(modulation="qpsk", esn0_db=9.0), blocks=6 * FRAME, qam16=0),
    "full_width": dict(channel={}, blocks=2 * FRAME, lock=0),
    "rst_mid": dict(channel={}, blocks=6 * FRAME, event_block=FRAME + 37),
    "dprst_mid": dict(channel={}, blocks=6 * FRAME, event_block=FRAME + 37),
    "cd_swap": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME),
    "mimo_swap": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME, freeze=1),
    "joint_swap": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME, freeze=1),
    "commit": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME, fft_scale_new=0x5455),
    "mode_change": dict(channel=dict(modulation="qpsk", switch_symbol=5 * FRAME * 120), blocks=6 * FRAME,
                        event_block=5 * FRAME, qam16=0),
}

# Weight (re, im) loaded on xx and yy for the weight swap cases
SWAP_WEIGHT = (0, 4096)


def case_plan(name):
    if name not in CASES:
        raise SystemExit(f"unknown case {name}; known: {', '.join(CASES)}")
    entry = CASES[name]
    plan = dict(blocks=entry["blocks"], qam16=entry.get("qam16", 1), noise_scale=NOISE_SCALE,
                lock=entry.get("lock", 1), freeze=entry.get("freeze", 0), event_block=entry.get("event_block", 0),
                fft_scale=FFT_SCALE, fft_scale_new=entry.get("fft_scale_new", FFT_SCALE), reset_cycles=8)
    return plan


def case_channel(name):
    # Cover the segment, the pipeline and two frames of margin
    plan = case_plan(name)
    symbols = (plan["blocks"] + 256 + 2 * FRAME) * channel.BLOCK_SYMBOLS
    return replace(BASE, symbols=symbols, **CASES[name]["channel"])


def max_cycles(plan, lane_samples):
    cycles_per_block = 160 // lane_samples
    blocks = plan["blocks"] + plan["event_block"] + 512
    setup = 20000 + (12000 if plan["freeze"] else 0)
    return int(setup + 1.2 * blocks * cycles_per_block)


def adc_lines(adc, lane_samples):
    """One hex word per cycle: lanes XI XQ YI YQ from bit 0, sample i of a lane at bits 8i."""
    cycles = adc.shape[1] // lane_samples
    codes = adc[:, :cycles * lane_samples].astype(np.int64) & 0xFF
    words = codes.reshape(4, cycles, lane_samples).transpose(1, 0, 2).reshape(cycles, 4 * lane_samples)
    data = words[:, ::-1].astype(np.uint8)
    return [row.tobytes().hex() for row in data]


def cd_words(re, im):
    return [f"{((int(i) & 0x3FFF) << 16) | (int(r) & 0x3FFF):08x}" for r, i in zip(re, im)]


def rotate_j(re, im):
    # Multiply by j exactly, so the swap changes every block it reaches
    return -im, re


def bring_up_controls(plan, cd_re, cd_im):
    """Control state at the start of a segment, as the testbench sets it during the datapath reset."""
    return dict(qam16=plan["qam16"], noise_scale=plan["noise_scale"], fft_scale=plan["fft_scale"],
                freeze=plan["freeze"], cd_bank=(cd_re, cd_im))


def model_blocks(adc, controls, commands):
    """Expected LLR blocks from the bit-exact model.

    controls is the bring-up state of the segment. commands holds chain
    events (dicts with at, kind and tag) for the requests made in the run.
    """
    from rk_model import chain

    cfg = {"mode_qam16": controls["qam16"], "noise_scale_value": controls["noise_scale"],
           "fft_scale_cd_fwd": controls["fft_scale"] & 0xFF, "fft_scale_mimo_inv": controls["fft_scale"] >> 8,
           "ctrl_upd_freeze": controls["freeze"]}
    zeros = np.zeros(256, dtype=np.int64)

    # Bank 1 is loaded and swapped in with the commit at tag 0, during the datapath reset
    model = chain.Chain(cfg=cfg, cd_bank0=(zeros, zeros), cd_bank1=controls["cd_bank"], cd_bank_sel=0,
                        record=("llr",))
    events = [dict(at=0, kind="commit", tag=0, values={}), dict(at=0, kind="cd_swap", tag=0)]
    records = model.run(*adc, events=events + list(commands))
    model_blocks.status = records["status"]
    return records["llr"]


def expect_lines(blocks, block_beats):
    """Per beat: block beat sof sof_pos qam16 llr_x llr_y, as the LLR sink reads them."""
    sy = 120 // block_beats
    digits = sy * 20 // 4
    lines = []
    for index, block in enumerate(blocks):
        x = np.asarray(block["llr_x"], dtype=np.int64).reshape(120, 4) & 0x1F
        y = np.asarray(block["llr_y"], dtype=np.int64).reshape(120, 4) & 0x1F
        sof, position = block["sof"], block["sof_pos"]
        for beat in range(block_beats):
            words = []
            for llrs in (x, y):
                value = 0
                for symbol in range(sy):
                    for j in range(4):
                        value |= int(llrs[beat * sy + symbol, j]) << (20 * symbol + 5 * j)
                words.append(f"{value:0{digits}x}")
            here = int(sof) and beat * sy <= position < (beat + 1) * sy
            lines.append(f"{index} {beat} {int(here)} {position - beat * sy if here else 0} "
                         f"{int(block['qam16'])} {words[0]} {words[1]}")
    return lines


def write_lines(path, lines):
    path.write_text("\n".join(lines) + "\n")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="awgn_16qam")
    args = parser.parse_args()
    if (args.lane_samples, args.block_beats) not in ((160, 1), (16, 4)):
        raise SystemExit("LANE_SAMPLES and BLOCK_BEATS must be 160/1 or 16/4")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)

    plan = case_plan(args.case)
    plan["max_cycles"] = max_cycles(plan, args.lane_samples)
    plan["progress"] = 2000 if args.lane_samples == 16 else 500
    config = case_channel(args.case)
    print(f"{args.case}: {config.symbols} symbols, {config.modulation}, Es/N0 {config.esn0_db} dB, "
          f"CD memory {config.cd_memory} samples", flush=True)

    # Channel
    tx = channel.generate(config)
    print(f"channel: {tx.adc.shape[1]} samples per lane, {tx.clipped} clipped", flush=True)
    write_lines(out / "adc.hex", adc_lines(tx.adc, args.lane_samples))
    np.savez_compressed(out / "channel.npz", adc=tx.adc, bits=tx.bits, payload=tx.payload,
                        frame_index=tx.frame_index, config=np.array(repr(asdict(config))))

    # CD banks
    cd_re, cd_im = channel.cd_table(config.cd_memory, rolloff=config.rolloff, pulse=config.pulse)
    write_lines(out / "cd_table.hex", cd_words(cd_re, cd_im))
    write_lines(out / "cd_table_alt.hex", cd_words(*rotate_j(cd_re, cd_im)))

    write_lines(out / "plan.txt", [f"{key} {value}" for key, value in plan.items()])
    print(f"plan: {plan}", flush=True)

    # Expected LLRs without run-time commands
    controls = bring_up_controls(plan, cd_re, cd_im)
    blocks = model_blocks(tx.adc, controls, [])
    print(f"model: {len(blocks)} LLR blocks", flush=True)
    write_lines(out / "expect.hex", expect_lines(blocks, args.block_beats))

    # Timing-recovery events per block, for the counter check
    status = getattr(model_blocks, "status", [])
    write_lines(out / "model_tr.txt", [f"{int(s['stuff_event'])} {int(s['tr_slip_event'])}" for s in status])
    return 0


if __name__ == "__main__":
    sys.exit(main())
