#!/usr/bin/env python3
"""CD table swap at the measured carrier offset"""
import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))

import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
from rk_tracker_study import offset_table  # noqa: E402

WORD_UNIT = 2.0 ** -23
WINDOW = 64
SETTLE_BLOCKS = 128

# Tags between the read of FREQ and the swap. Firmware at full width needs thousands of blocks to write the
# 256 coefficients, so its swap comes later than this one.
SWAP_LEAD = 16


class Firmware:
    """Reads FREQ once after frame lock, computes the moved table and swaps it in on a tag."""

    def __init__(self, config, plan, read_block, after_lock, swap):
        self.config = config
        self.plan = plan
        self.read_block = read_block
        self.after_lock = after_lock
        self.swap = swap
        self.block = 0
        self.lock_block = None
        self.word = None
        self.swap_block = None

    def __call__(self, chain, tag, status):
        if status["frame_lock"] and self.lock_block is None:
            self.lock_block = self.block
        due = self.read_block if self.after_lock is None else (
            None if self.lock_block is None else self.lock_block + self.after_lock)
        if self.word is None and due is not None and self.block >= due and status["frame_lock"]:
            self.word = chain.freq_register
            self.swap_block = self.block + SWAP_LEAD
            if self.swap:
                chain.swap_cd(offset_table(self.config, self.plan, self.word * WORD_UNIT), tag + SWAP_LEAD)
        self.block += 1


def error_power(entries, qam16):
    """Decision error power over the symbol energy of corrected blocks, in dB."""
    if not entries:
        return float("nan")
    c = np.concatenate([np.concatenate([entry["x"], entry["y"]]) for entry in entries])
    decided = rk_float.decide(c, qam16)
    return 10 * np.log10(np.sum(np.abs(c - decided) ** 2) / np.sum(np.abs(decided) ** 2))


def run(case, seed, offset, read_block, after_lock, swap, blocks):
    import check
    import gen

    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    if blocks is not None:
        config = replace(config, symbols=config.symbols + (blocks - plan["blocks"]) * channel.BLOCK_SYMBOLS)
        plan["blocks"] = blocks
    if seed is not None:
        config = replace(config, seed=seed)
    if offset is not None:
        config = replace(config, freq_offset=offset)
    tx = channel.generate(config)

    cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"]}
    cfg.update(gen.target_registers(plan))
    firmware = Firmware(config, plan, read_block, after_lock, swap)
    chain = rk_float.Chain(gen.cd_bank(config, plan), cfg, firmware=firmware)
    records = chain.run(*tx.adc, record=("llr", "status", "cpr"))

    # Align the LLR stream on the input blocks
    status = records["status"][:plan["blocks"]]
    llr = records["llr"][:plan["blocks"]]
    lag = len(records["status"]) - len(records["llr"])
    result = {"modulation": config.modulation, "esn0": config.esn0_db, "lock": firmware.lock_block,
              "word": firmware.word, "swap": firmware.swap_block, "lag": lag,
              "true": config.freq_offset / config.baud / WORD_UNIT}
    result["ber_512"] = check.hardware_ber(llr, tx, config, gen.BER_COUNT_BLOCK)
    if firmware.swap_block is None:
        return result

    # Count the BER of the settled part and the locks through the swap
    settled = firmware.swap_block + SETTLE_BLOCKS - lag
    result["ber_settled"] = check.hardware_ber(llr, tx, config, settled) if settled < len(llr) else None
    after = status[max(firmware.swap_block - WINDOW, firmware.lock_block):]
    result["frame_unlocked"] = sum(not entry["frame_lock"] for entry in after)
    result["eq_unlocked"] = sum(not entry["eq_lock"] for entry in after)
    result["swapped"] = any(entry.get("cd_swap") for entry in status)

    # Measure the decision error around the swap
    qam16 = bool(plan["qam16"])
    start = firmware.swap_block - lag
    result["power"] = [error_power(records["cpr"][max(begin, 0):begin + WINDOW], qam16)
                       for begin in (start - WINDOW, start, start + WINDOW)]
    return result


def ber_text(counted, modulation, esn0_db):
    import rk_ber

    if counted is None:
        return "none"
    ber = counted[0] / counted[1]
    return (f"{ber:.3e} ({int(counted[0])} of {counted[1]}), "
            f"{rk_ber.penalty_db(modulation, ber, esn0_db):.2f} dB from theory")


def report(result):
    def ber(counted):
        return ber_text(counted, result["modulation"], result["esn0"])

    # Print the read, the locks and the BER
    print(f"  frame lock at block {result['lock']}, FREQ {result['word']} against the true "
          f"{result['true']:.0f}, swap tag at block {result['swap']}", flush=True)
    print(f"  BER from block 512: {ber(result['ber_512'])}", flush=True)
    if result["swap"] is None:
        print("  no read: frame lock never held at the read block", flush=True)
        return
    print(f"  BER from block {result['swap'] + SETTLE_BLOCKS} at the input ({SETTLE_BLOCKS} after the swap): "
          f"{ber(result['ber_settled'])}", flush=True)
    print(f"  from block {max(result['swap'] - WINDOW, result['lock'])}: {result['frame_unlocked']} blocks "
          f"without frame lock, {result['eq_unlocked']} without equalizer lock"
          + (", swap applied" if result["swapped"] else ""), flush=True)

    # Print the decision error around the swap
    before, first, second = result["power"]
    print(f"  decision error power {before:.2f} dB in the {WINDOW} blocks before, {first:.2f} dB and "
          f"{second:.2f} dB in the two windows of {WINDOW} after", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", nargs="*", default=["ber_16qam_b"])
    parser.add_argument("--seed", type=int, default=None, help="channel seed in place of the case's own")
    parser.add_argument("--offsets", nargs="*", type=float, default=None,
                        help="carrier offsets in GHz in place of the case's own")
    parser.add_argument("--read-block", type=int, default=400, help="block at which firmware reads FREQ")
    parser.add_argument("--after-lock", type=int, default=None,
                        help="read FREQ this many blocks after frame lock in place of a fixed block")
    parser.add_argument("--reference", action="store_true", help="also run the same firmware without the swap")
    parser.add_argument("--blocks", type=int, default=None, help="run length in blocks in place of the case's own")
    args = parser.parse_args()

    offsets = [None] if args.offsets is None else [value * 1e9 for value in args.offsets]
    when = f"block {args.read_block}" if args.after_lock is None else f"{args.after_lock} blocks after frame lock"
    for case in args.cases:
        for offset in offsets:
            for swap in (True, False) if args.reference else (True,):
                name = (case + ("" if args.seed is None else f" seed {args.seed}")
                        + ("" if offset is None else f" at {offset / 1e9:+.2f} GHz"))
                print(f"{name}: running, FREQ read at {when}, " + ("swap to the moved table" if swap else "no swap"),
                      flush=True)
                result = run(case, args.seed, offset, args.read_block, args.after_lock, swap, args.blocks)
                report(result)

if __name__ == "__main__":
    main()
