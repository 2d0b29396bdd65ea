#!/usr/bin/env python3
"""Equalizer lock study"""
import argparse
import dataclasses
import sys
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))

import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
from rk_model import cpr, ctl  # noqa: E402

NOMINAL_ENERGY = 655360.0
LOCK_RATIO = 16
RELEASE_RATIO = 14
STRETCH_BLOCKS = 512

# Output power of the three 16QAM rings at the nominal gain, and the bounds between them
RINGS = np.array([131072.0, 655360.0, 1179648.0])
RING_BOUNDS = np.array([393216.0, 917504.0])
RING_SPAN = 262144.0

# Levels of the ring rule, the sum of the squared ring powers against the ring spread, as (lock, release)
RING_LEVELS = (8, 6)

# Blocks from the close of a window at rk_cpr's output in this chain to st_eq_lock of the reduced build, as
# acq_16qam_1 reads them under the decision rule, and the full-width pipelines that dv/top/check.py adds
REDUCED_OFFSET_BLOCKS = 15.6
FULL_WIDTH_BLOCKS = 74 + 58

# Output faults, as the matrix that the output takes from the block of the fault on
FAULTS = {
    "right": np.eye(2),
    "half": 0.5 * np.eye(2),
    "mixed": np.array([[1.0, 1.0], [-1.0, 1.0]]) / np.sqrt(2.0),
    "leak": np.array([[1.0, 0.5], [-0.5, 1.0]]) / np.sqrt(1.25),
}


class FaultChain(rk_float.Chain):
    """Chain whose equalizer output takes a fault matrix on its way to rk_sync and rk_cpr.

    The equalizer and its update keep the true output, so the fault stays in place for the whole run.
    The candidate sums are taken over windows of tags on rk_cpr's output.
    """

    def __init__(self, table, cfg, fault, fault_block, window_blocks):
        super().__init__(table, cfg)
        self.window_blocks = window_blocks
        self.fault = fault
        self.fault_block = fault_block
        self.count = 0
        self.windows = []
        self.error = np.zeros(2)
        self.power = np.zeros(2)
        self.decided = np.zeros(2)
        self.ring = np.zeros(2)
        self.spread = np.zeros(2)
        self.fourth = np.zeros(2)
        self.godard = np.zeros(2)
        self.held = True
        sync_process = self.sync.process
        cpr_process = self.cpr.process

        def faulty(x, y):
            if self.count < self.fault_block:
                return x, y
            return (self.fault[0, 0] * x + self.fault[0, 1] * y,
                    self.fault[1, 0] * x + self.fault[1, 1] * y)

        def sync(tag, x, y, **kwargs):
            return sync_process(tag, *faulty(x, y), **kwargs)

        def carrier(tag, x, y, *args):
            block = cpr_process(tag, *faulty(x, y), *args)
            if block is not None:
                self.measure(block)
            return block

        self.sync.process = sync
        self.cpr.process = carrier

    def _block(self, block, records):
        super()._block(block, records)
        self.count += 1

    def measure(self, block):
        tag = block["tag"]
        frame_info = (block["frame_lock"], block["frame_sym"], block["frame_ref_tag"])
        qam16 = bool(self.cfg["mode_qam16"])

        # Restart the sums on the first block of a window
        if tag % self.window_blocks == 0:
            self.error[:] = 0.0
            self.power[:] = 0.0
            self.decided[:] = 0.0
            self.ring[:] = 0.0
            self.spread[:] = 0.0
            self.fourth[:] = 0.0
            self.godard[:] = 0.0
            self.held = True
        self.held = self.held and bool(frame_info[0])

        # Take the known positions at the QPSK level, as the monitor marks them
        known = cpr.known_symbols(tag, *frame_info)
        for index, pol in enumerate(("x", "y")):
            c = block[pol]
            reference = np.where(known, rk_float.decide(c, False), rk_float.decide(c, qam16))
            self.error[index] += np.sum(np.abs(c - reference) ** 2)
            self.power[index] += np.sum(np.abs(c) ** 2)
            self.decided[index] += np.sum(np.abs(reference) ** 2)
            ring, spread = ring_terms(c)
            self.ring[index] += np.sum(ring ** 2)
            self.spread[index] += np.sum(spread ** 2)
            self.fourth[index] += np.sum(np.abs(c) ** 4)
            self.godard[index] += rk_float.output_spread(c)

        # Close the window
        if tag % self.window_blocks == self.window_blocks - 1:
            self.windows.append({"block": self.count, "error": self.error.copy(), "power": self.power.copy(),
                                 "decided": self.decided.copy(), "ring": self.ring.copy(),
                                 "spread": self.spread.copy(), "fourth": self.fourth.copy(),
                                 "godard": self.godard.copy(),
                                 "frame_lock": self.held})


def ring_terms(c):
    """Nearest ring and the saturated distance of the output power from it, per symbol."""
    power = np.abs(c) ** 2
    ring = RINGS[np.searchsorted(RING_BOUNDS, power)]
    return ring, np.clip(power - ring, -RING_SPAN, RING_SPAN)


def run(case, esn0_db, fault, fault_block, window_blocks, seed=None):
    import gen

    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    if esn0_db is not None:
        config = dataclasses.replace(config, esn0_db=esn0_db)
    if seed is not None:
        config = dataclasses.replace(config, seed=seed)
    tx = channel.generate(config)
    table = gen.cd_bank(config, plan)
    cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"]}
    cfg.update(gen.target_registers(plan))
    chain = FaultChain(table, cfg, FAULTS[fault], fault_block, window_blocks)
    chain.run(*tx.adc, record=("llr", "status"))
    return chain.windows


def ratios_db(window, window_blocks):
    """Measures of a window per polarization in dB, the Godard spread as G / S of doc/ctl.rst."""
    error = np.maximum(window["error"], 1e-9)
    nominal = NOMINAL_ENERGY * window_blocks * channel.BLOCK_SYMBOLS
    symbols = window_blocks * channel.BLOCK_SYMBOLS
    kurtosis = symbols * window["fourth"] / np.maximum(window["power"], 1e-9) ** 2
    return {"signal": 10 * np.log10(window["power"] / error),
            "decided": 10 * np.log10(window["decided"] / error),
            "nominal": 10 * np.log10(nominal / error),
            "ring": 10 * np.log10(window["ring"] / np.maximum(window["spread"], 1e-9)),
            "godard": 10 * np.log10(symbols * ctl.EQ_RADIUS ** 2 / np.maximum(window["godard"], 1e-9)),
            "gain": 10 * np.log10(window["power"] / (NOMINAL_ENERGY * symbols)),
            "kurtosis": 10 * np.log10(kurtosis)}


def lock_trace(windows, window_blocks, name, levels):
    """Lock after each window by a ratio in dB, locking at or above the first level and releasing below the second.

    The Godard rule takes the levels of the model on the window sums instead.
    """
    lock = False
    trace = []
    for window in windows:
        if name == "godard":
            lock = ctl.eq_lock_step(lock, window["godard"])
            trace.append(lock)
            continue
        value = ratios_db(window, window_blocks)[name]
        if np.all(value >= 10 * np.log10(levels[0])):
            lock = True
        elif np.any(value < 10 * np.log10(levels[1])):
            lock = False
        trace.append(lock)
    return trace


def acquisition(cases, window_blocks, seed, verbose):
    """First window that locks by each rule in the acquisition cases."""
    for case in cases:
        print(f"{case}: running", flush=True)
        windows = run(case, None, "right", 1 << 30, window_blocks, seed)
        for name, levels in (("decided", (LOCK_RATIO, RELEASE_RATIO)), ("ring", RING_LEVELS), ("godard", None)):
            trace = lock_trace(windows, window_blocks, name, levels)
            first = next((w["block"] for w, lock in zip(windows, trace) if lock), None)
            falls = sum(1 for a, b in zip(trace, trace[1:]) if a and not b)
            if first is None:
                print(f"  {name} rule: never locks", flush=True)
                continue
            full = first + REDUCED_OFFSET_BLOCKS + FULL_WIDTH_BLOCKS
            print(f"  {name} rule: first lock with the window closing at block {first}, {full:.1f} blocks with "
                  f"the full-width latency, {falls} releases after it", flush=True)
        for window in windows if verbose else []:
            ratio = ratios_db(window, window_blocks)
            if window["block"] < 4 * channel.FRAME_BLOCKS:
                print(f"    window ending at block {window['block']:4d}, frame lock {int(window['frame_lock'])}: "
                      f"decided {ratio['decided'].min():6.2f} ring {ratio['ring'].min():6.2f} "
                      f"godard {ratio['godard'].min():6.2f} dB", flush=True)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--case", default="ber_16qam_static_b")
    parser.add_argument("--esn0", nargs="*", type=float, default=[13.9, 11.9])
    parser.add_argument("--faults", nargs="*", default=list(FAULTS), choices=list(FAULTS))
    parser.add_argument("--fault-block", type=int, default=1024)
    parser.add_argument("--blocks", type=int, default=1536)
    parser.add_argument("--window-blocks", type=int, default=ctl.EQ_WINDOW_BLOCKS)
    parser.add_argument("--seed", type=int, default=None, help="channel seed in place of the case's own")
    parser.add_argument("--windows", action="store_true", help="print every window")
    parser.add_argument("--acquisition", nargs="*", default=None, help="acquisition cases to run without a fault")
    args = parser.parse_args()

    import gen

    if args.acquisition is not None:
        acquisition(args.acquisition, args.window_blocks, args.seed, args.windows)
        return

    gen.CASES[args.case] = dict(gen.CASES[args.case], blocks=args.blocks)
    for esn0_db in args.esn0:
        for fault in args.faults:
            print(f"{args.case} {esn0_db:.1f} dB {fault}: running", flush=True)
            windows = run(args.case, esn0_db, fault, args.fault_block, args.window_blocks, args.seed)

            # Print every window on request
            for window in windows if args.windows else []:
                ratio = ratios_db(window, args.window_blocks)
                print(f"  window ending at block {window['block']:5d}, frame lock {int(window['frame_lock'])}: "
                      + ", ".join(f"{name} X {value[0]:6.2f} Y {value[1]:6.2f} dB" for name, value in ratio.items()),
                      flush=True)

            # Count the windows below the release level in each stretch of the run
            for start in range(0, windows[-1]["block"] + 1, STRETCH_BLOCKS) if args.windows else []:
                chosen = [w for w in windows if start <= w["block"] < start + STRETCH_BLOCKS]
                below = sum(max(w["godard"]) > ctl.EQ_RELEASE_LEVEL for w in chosen)
                above = sum(max(w["godard"]) <= ctl.EQ_LOCK_LEVEL for w in chosen)
                print(f"  windows closing in blocks {start} to {start + STRETCH_BLOCKS - 1}: {len(chosen)}, "
                      f"{below} below the release level, {above} at or above the lock level", flush=True)

            # Range over the locked windows ahead of the fault and over the windows after it
            before = [ratios_db(w, args.window_blocks) for w in windows
                      if w["frame_lock"] and args.fault_block - 512 < w["block"] <= args.fault_block]
            after = [ratios_db(w, args.window_blocks) for w in windows
                     if w["block"] > args.fault_block + 2 * cpr.DELAY_BLOCKS + args.window_blocks]
            for label, chosen in (("before the fault", before), ("after the fault", after)):
                if not chosen:
                    print(f"  {label}: no window")
                    continue
                text = ", ".join(f"{name} {min(r[name].min() for r in chosen):6.2f} to "
                                 f"{max(r[name].max() for r in chosen):6.2f} dB" for name in chosen[0])
                print(f"  {label} ({len(chosen)} windows): {text}", flush=True)


if __name__ == "__main__":
    main()
