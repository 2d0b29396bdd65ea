#!/usr/bin/env python3
"""Vectors for the H estimation unit test"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import hest_ref  # noqa: E402
from rk_model import hest, sync, upd  # noqa: E402

REF_TAG = 40
REPORT_DISTANCE = 50
DROP_DISTANCE = 180
PEAK_DISTANCE = 102
PEAK_MAGNITUDE = 3000
STORED_BLOCKS = 7
FALSE_SYM = 10
EFFECT = 576
FIRST_LAG = 32
LAST_BACK = 64

# Timing phase reports: value of block 0, rise per block and the block whose report is left out.
# A report leaves rk_tr 21 cycles after its block enters rk_upd at full width, and the testbench
# sends it 32 cycles after beat 0.
PHASE_BASE = 0x2A5C3
REPORT_LAG = 32
PHASES = {"turn": (0xFF9E0, 7, None), "report_miss": (PHASE_BASE, 0, REF_TAG + EFFECT - LAST_BACK)}

# Frame symbol, offset, drop distance and the distance of a false detection ahead of the training.
# With a false detection the drop is counted from it, and rk_sync reports the real training in the
# cycle of the drop, as when a new first detection replaces a pending one.
CASES = {
    "": (48, 2e9, 0, 0),
    "ring": None,
    "drop": (48, 2e9, DROP_DISTANCE, 0),
    "retrain": (48, 2e9, 128 + REPORT_DISTANCE, 128),
    "retrain_mid": (48, 2e9, 60 + REPORT_DISTANCE, 60),
}
CASES["turn"] = CASES[""]
CASES["report_miss"] = CASES[""]
for sym in (0, 48, 100, 119):
    for ghz in (0, 2, 4):
        CASES[f"f{sym}_o{ghz}"] = (sym, ghz * 1e9, 0, 0)

# The training block is a multiple of 8, so the last blind update may swap in at block r + P_H - 8,
# the write block of the estimate. This case swaps in a blind bank there.
CASES["blind_swap"] = (48, 2e9, 0, 0)
BLIND_SWAP_CASES = ("blind_swap",)

# Update lock results of rk_upd_carrier, by case: (slot, first block, block after the last). A window result
# reaches its slot at the latest 13 blocks before the first block that reads it, and keeps it until the slot
# is written again 64 tags later. In "converged" the window of tag r + P_H - 168 locks, first read at the
# write block. In "converged_early" a window read around block r + 200 is locked and released again, and in
# "converged_before" the lock is seen and released before the report. Every other case keeps every window
# unlocked.
WRITE_BLOCK = REF_TAG + EFFECT - 8
LAST_BLOCK = REF_TAG + EFFECT + 144
WINDOWS = {
    "converged": [(((WRITE_BLOCK - upd.HEST_LOCK_DELAY) % 256) // 64, WRITE_BLOCK - 13, LAST_BLOCK)],
    "converged_early": [(1, 140, 300)],
    "converged_before": [(2, 20, 60)],
}

# Block record of rk_upd_hest, by case: (kind, first block, block after the last), counted from the training
# block. "eq" sets rk_mimo's equalizer lock after the block, "conf" clears the confirmed frame lock of the
# block, and every other block has the confirmed lock without the equalizer lock. The path reads the record
# of block t - 48 at block t. "eq_before" reports the training at block r + 8, as the reduced build does at
# the block rate of this testbench, so the equalizer lock of blocks r - 39 to r + 15 is read while the estimate
# is in flight, with fewer than 64 blocks counted. "eq_conf" sets both on one block, where the refusal must win.
RECORD_END = EFFECT + 200
RECORDS = {
    "eq_before": [("eq", -39, 16)],
    "eq_early": [("eq", 100, RECORD_END)],
    "eq_write": [("eq", EFFECT - 56, EFFECT - 55)],
    "eq_late": [("eq", EFFECT - 55, RECORD_END)],
    "conf_before": [("conf", 175, 176)],
    "conf_first": [("conf", 176, RECORD_END)],
    "conf_write": [("conf", EFFECT - 56, EFFECT - 55)],
    "eq_conf": [("eq", 300, 301), ("conf", 300, 301)],
}
REPORT_DISTANCES = {"eq_before": 8}
for name in list(WINDOWS) + list(RECORDS):
    CASES[name] = (48, 2e9, 0, 0)

# Rule of the block record: the read lags by 48 blocks, the equalizer lock counts from 64 blocks after the
# training block and the confirmed lock from 224
RECORD_BACK = 48
EQ_FROM = 64
CONF_FROM = 224

# A second report after the estimate has ended, and its det_drop, show whether the search started again
PROBE_REPORT = REF_TAG + EFFECT + 8
PROBE_DROP = REF_TAG + EFFECT + 24


def window_bits(case, block):
    """Lock bits of the four window slots at one block."""
    bits = 0
    for slot, first, last in WINDOWS.get(case, []):
        if first <= block < last:
            bits |= 1 << slot
    return bits


def record(case, ref_tag, block):
    """Confirmed frame lock and equalizer lock of one block."""
    conf, eq = True, False
    for kind, first, last in RECORDS.get(case, []):
        if ref_tag + first <= block < ref_tag + last:
            if kind == "eq":
                eq = True
            else:
                conf = False
    return conf, eq


def rule_end(case, ref_tag, report_block):
    """Block and kind of the end of the estimate by the window reads and the block record, or (None, None) when
    it reaches its write."""
    seen = False
    for block in range(ref_tag + EFFECT - 7):
        slot = ((block - upd.HEST_LOCK_DELAY) % 256) // 64
        seen = seen or bool(window_bits(case, block) >> slot & 1)
        if block <= report_block:
            continue
        count = block - ref_tag
        conf, eq = record(case, ref_tag, block - RECORD_BACK)
        if seen or (count >= EQ_FROM and eq):
            return block, "refused"
        if count >= CONF_FROM and not conf:
            return block, "dropped"
    return None, None


class WriteReached(Exception):
    pass


def model_end(case, ref_tag, report_block):
    """The same from rk_model.upd, stepped over the blocks with only its window reads and block record, with the
    hold of every block and whether the search is on after the estimate."""
    model = upd.Upd()
    model.timing_turn = False
    model.search = False
    model.estimate = {"ref": ref_tag, "count": None, "h": (), "drop": False, "drop_event": False, "sym": 48,
                      "spectra": [], "wait": False, "phase": 0}
    end, kind, holds = None, None, {}

    def reach_write():
        raise WriteReached

    for block in range(ref_tag + EFFECT):
        lock = window_bits(case, block)
        model.update_lock.results = [bool(lock >> slot & 1) for slot in range(4)]
        if model.update_lock.converged(block):
            model.link_locked = True

        # Record each block as it reaches the path, which never overwrites the slot of block t - 48
        conf, eq = record(case, ref_tag, block)
        model.block_conf(block % 256, conf)
        model.block_eq_lock(block % 256, eq)
        if block <= report_block:
            continue
        out = {"hest_drop": False, "hest_refuse": False}
        try:
            holds[block] = model._hest_step(block % 256, False, reach_write, out)
        except WriteReached:
            return None, None, holds, None
        if out["hest_drop"] and end is None:
            end, kind = block, "refused" if out["hest_refuse"] else "dropped"
    return end, kind, holds, model.search


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    if args.case not in CASES:
        raise SystemExit(f"gen: unknown case {args.case}")
    setup = CASES[args.case]
    params = {"mode": 0}
    if setup is not None:
        frame_sym, offset, drop_distance, false_back = setup
        ref_tag = REF_TAG + false_back

        # Report a correlation peak whose angle gives the offset, and use the word it yields
        step = 2 * np.pi * offset / hest_ref.SYMBOL_RATE * sync.PEAK_LAG
        peak = (int(round(PEAK_MAGNITUDE * np.cos(step))), int(round(PEAK_MAGNITUDE * np.sin(step))))
        word = sync.coarse_word(*peak)
        print(f"gen: frame_sym {frame_sym}, offset {offset / 1e9:.0f} GHz, peak {peak}, word {word}")
        channel = hest_ref.Channel(offset_hz=offset)
        spec_re, spec_im = hest_ref.make_spectra(channel, frame_sym, 2, STORED_BLOCKS)
        np.save(os.path.join(args.out, "spec_re.npy"), spec_re)
        np.save(os.path.join(args.out, "spec_im.npy"), spec_im)

        # One line per block and bin: x_re x_im y_re y_im
        with open(os.path.join(args.out, "cd.hex"), "w") as handle:
            for block in range(STORED_BLOCKS):
                for k in range(256):
                    words = [spec_re[block, 0, k], spec_im[block, 0, k],
                             spec_re[block, 1, k], spec_im[block, 1, k]]
                    value = 0
                    for index, item in enumerate(words):
                        value |= (int(item) & 0x3FFF) << (14 * index)
                    handle.write(f"{value:014x}\n")
        report_distance = REPORT_DISTANCES.get(args.case, REPORT_DISTANCE)
        params = {"mode": 1, "frame_sym": frame_sym, "word": word, "offset": offset,
                  "ref_tag": ref_tag, "first_block": ref_tag - 2,
                  "report_distance": report_distance, "drop_distance": drop_distance,
                  "peak": peak, "peak_distance": PEAK_DISTANCE, "false_back": false_back,
                  "blind_swap": int(args.case in BLIND_SWAP_CASES)}

        # Block at which the estimate ends with a drop, or -1 when it swaps. The window reads and the block
        # record take the block from the rule and from the model, which must agree.
        report_block = ref_tag + report_distance
        end_block = -1
        window_end, refused, restart = 0, 0, -1
        if args.case in WINDOWS or args.case in RECORDS:
            end, kind = rule_end(args.case, ref_tag, report_block)
            model_block, model_kind, holds, search = model_end(args.case, ref_tag, report_block)
            print(f"gen: the reads end the estimate at block {end} ({kind}), model {model_block} ({model_kind})")
            if (end, kind) != (model_block, model_kind):
                raise SystemExit("gen: the rule and rk_model.upd end the estimate differently")
            for block, hold in holds.items():
                expect = block >= ref_tag + EFFECT - 127 and (end is None or block < end)
                if hold != expect:
                    raise SystemExit(f"gen: model hold {hold} at block {block}, rule {expect}")
            if end is not None:
                end_block, window_end, refused = end, 1, int(kind == "refused")
                restart = int(search)
                print(f"gen: search {'on' if search else 'off'} after block {ref_tag + EFFECT - 1}, "
                      f"probe report at block {PROBE_REPORT}, det_drop at {PROBE_DROP}")
        elif false_back:
            end_block = ref_tag - false_back + drop_distance
        elif drop_distance:
            end_block = ref_tag + drop_distance
        elif args.case in PHASES and PHASES[args.case][2] is not None:
            end_block = ref_tag + EFFECT - 8
        params.update({"window_end": window_end, "refused": refused, "restart": restart,
                       "end_block": end_block})

        # Lock bits of every block, one hex digit a line, and the block record, one hex digit a line with the
        # equalizer lock in bit 1 and the confirmed frame lock in bit 0
        with open(os.path.join(args.out, "windows.hex"), "w") as handle:
            for block in range(ref_tag + EFFECT + 145):
                handle.write(f"{window_bits(args.case, block):x}\n")
        with open(os.path.join(args.out, "blocks.hex"), "w") as handle:
            for block in range(ref_tag + EFFECT + 145):
                conf, eq = record(args.case, ref_tag, block)
                handle.write(f"{2 * eq + conf:x}\n")

        # Report the timing phase of every block, and the advance that the weights must take
        base, slope, missing = PHASES.get(args.case, (PHASE_BASE, 0, None))
        first = (base + slope * (ref_tag + FIRST_LAG)) % (1 << 20)
        last = (base + slope * (ref_tag + EFFECT - LAST_BACK)) % (1 << 20)
        params.update({"phase_base": base, "phase_slope": slope,
                       "phase_missing": -1 if missing is None else missing,
                       "advance": (last - first) % (1 << 20)})
        print(f"gen: timing reports from {base:#x}, {slope} per block, U_r {first:#x}, U_s {last:#x}, "
              f"difference {params['advance']}")
        if missing is not None:
            print(f"gen: the report of block {missing} is left out")
        print(f"gen: wrote {STORED_BLOCKS} blocks from tag {ref_tag - 2}")
        if params["blind_swap"]:
            print(f"gen: blind swap at block {ref_tag + hest.EP_HEST - 8}")
        for slot, first, last in WINDOWS.get(args.case, []):
            last = "on" if last >= LAST_BLOCK else f"to {last - 1}"
            print(f"gen: lock bit of window slot {slot} from block {first} {last}")
        for kind, first, last in RECORDS.get(args.case, []):
            text = "equalizer lock" if kind == "eq" else "confirmed frame lock clear"
            last = "on" if last >= RECORD_END else f"to {ref_tag + last - 1}"
            print(f"gen: {text} from block {ref_tag + first} {last}")
        if report_distance != REPORT_DISTANCE:
            print(f"gen: training reported at block {report_block}")
        if window_end:
            print(f"gen: estimate {'refused' if refused else 'dropped'} at block {end_block}")
        elif end_block >= 0 and not false_back:
            print(f"gen: estimate dropped at block {end_block}")
        if false_back:
            print(f"gen: false detection at block {ref_tag - false_back}, dropped at block "
                  f"{ref_tag - false_back + drop_distance}")
    with open(os.path.join(args.out, "params.json"), "w") as handle:
        json.dump(params, handle)
    with open(os.path.join(args.out, "params.txt"), "w") as handle:
        handle.write(f"{params['mode']} {params.get('frame_sym', 0)} {params.get('word', 0)} "
                     f"{params.get('ref_tag', REF_TAG)} {params.get('first_block', REF_TAG - 2)} "
                     f"{params.get('report_distance', REPORT_DISTANCE)} {params.get('drop_distance', 0)} "
                     f"{params.get('peak', (0, 0))[0]} {params.get('peak', (0, 0))[1]} "
                     f"{params.get('peak_distance', 0)} {params.get('false_back', 0)} {FALSE_SYM} "
                     f"{params.get('blind_swap', 0)} {params.get('window_end', 0)} {params.get('refused', 0)} "
                     f"{params.get('restart', -1)} {PROBE_REPORT} {PROBE_DROP} "
                     f"{params.get('phase_base', 0)} {params.get('phase_slope', 0)} "
                     f"{params.get('phase_missing', -1)} {REPORT_LAG} "
                     f"{params.get('end_block', -1)}\n")


if __name__ == "__main__":
    main()
