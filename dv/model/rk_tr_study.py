#!/usr/bin/env python3
"""Timing pull-in study"""
import argparse
import sys
import time
from concurrent.futures import ProcessPoolExecutor
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))

import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
from rk_model import chain as exact_chain  # noqa: E402
from rk_model import tr  # noqa: E402

CASES = ("tap_read", "freq_edge_m", "freq_in_m", "freq_edge_p", "freq_in_p", "acq_qpsk_p3_11", "acq_qpsk_1",
         "acq_16qam_1", "awgn_qpsk", "awgn_16qam", "tr_step_clean")

# The variants before no_repeat leave out the lock check and change the design in one respect, or two where the
# name joins them. no_repeat steps as the design does and never repeats the preset. main_rule judges every window on
# the sum of Re(Gn), steps on each negative window of the first GEAR_BLOCKS + 64 tracked blocks and repeats after them.
VARIANTS = {
    "no_step": {},
    "acq6": {"reset_acq_log2": 6},
    "acq7": {"reset_acq_log2": 7},
    "wide7": {"gear_blocks": 128, "kp_wide": 7},
    "wide7_256": {"gear_blocks": 256, "kp_wide": 7},
    "fold": {"fold": True},
    "fold_acq7": {"fold": True, "reset_acq_log2": 7},
    "no_repeat": {"half_step": True, "rule": "no_repeat"},
    "main_rule": {"half_step": True, "rule": "main"},
    "design": {"half_step": True},
    "design_acq7": {"half_step": True, "reset_acq_log2": 7},
}
EXACT_VARIANTS = ("no_step", "no_repeat", "main_rule", "design")
MAIN_PULL_BLOCKS = 64

# Channels that differ from a top-level case only in the line
CHANNELS = {"tr_step_fast": ("tr_step_clean", {"ppm": 136.0, "seed": 7, "timing_phase": 42.1})}

# Lock of the timing phase: the angle of G, averaged over 16 blocks, within 45 degrees for the rest of the run
LOCK_ANGLE = np.pi / 4
LOCK_WINDOW = 16
SWAP_BLOCK = 477


def case_setup(gen, case):
    """Plan and channel of a top-level case or of a study channel."""
    base, line = CHANNELS.get(case, (case, {}))
    return gen.case_plan(base), replace(gen.case_channel(base), **line)


def main_check(loop, tag, real):
    """Lock check of main on one tracked block, on the window sum of Re(Gn)."""
    if loop.block_wait:
        return
    loop.check_plus += real
    loop.check_count += 1
    if loop.check_count < tr.CHECK_BLOCKS:
        return

    # Step on every negative window of the pull-in time and repeat the preset after it
    if loop.check_plus < 0 and loop.tracked > int(loop.cfg["gear_blocks"]) + MAIN_PULL_BLOCKS:
        loop.repeat_tag = (tag + tr.REPEAT_LAG) & 0xFF
    elif loop.check_plus < 0:
        loop.half_queue[(tag + tr.EP_TR) & 0xFF] = True
        loop.check_wait = tr.STEP_WAIT
    loop.check_plus = 0
    loop.check_count = 0


def check_variant(loop, design_check, tag, real):
    """Run the lock check of a variant on one tracked block and count the half-symbol steps."""
    if not loop.options.get("half_step"):
        return
    queued = len(loop.half_queue)
    rule = loop.options.get("rule")
    if rule == "main":
        main_check(loop, tag, real)
    else:
        design_check()
        if rule == "no_repeat":
            loop.repeat_tag = None
    loop.steps += len(loop.half_queue) > queued


class StudyTr(rk_float.Tr):
    """rk_float.Tr with the candidate changes, which records G and the loop state of every CD block."""

    def __init__(self, cfg, options):
        super().__init__(cfg)
        self.options = options
        self.trace = []
        self.preset = None
        self.steps = 0

    def feedback(self, tag, x, y, hold=False):
        bins = tr.TED_BINS
        gn = rk_float.normalize(np.sum(x[bins] * np.conj(x[bins - 64])) + np.sum(y[bins] * np.conj(y[bins - 64])))
        state = self.state
        if self.state == tr.TRACK and self.options.get("fold") and gn.real < 0 and not hold and not self.held:
            self._fold_update(tag, gn)
        else:
            super().feedback(tag, x, y, hold)
        if state == tr.ACQUIRE and self.state == tr.SETTLE and self.preset is None:
            self.preset = self.integ / 2.0 ** 16
        self.trace.append((state, gn))

    def _check(self, tag, gn):
        check_variant(self, lambda: super(StudyTr, self)._check(tag, gn), tag, gn.real)

    def _fold_update(self, tag, gn):
        # Beyond 90 degrees the error keeps growing to the unstable point instead of falling back to zero
        cfg = self.cfg
        self.tracked += 1
        wide = self.tracked <= int(cfg["gear_blocks"])
        kp = int(cfg["kp_wide"] if wide else cfg["kp_narrow"])
        ki = int(cfg["ki_wide"] if wide else cfg["ki_narrow"])
        error = gn.imag + np.copysign(abs(gn.real), gn.imag)
        error = float(np.clip(error, -2.0 ** 13, 2.0 ** 13 - 1))
        limit = tr.DELTA_MAX * 2.0 ** 16
        self.integ = float(np.clip(self.integ + error * 2.0 ** (16 - ki), -limit, limit))
        proportional = error * 2.0 ** (19 - kp)
        self._queue(tag, float(np.clip((self.integ + proportional) / 2.0 ** 16, -tr.DELTA_MAX, tr.DELTA_MAX)))
        self.history = (self.history + [gn])[-tr.ACQ_LAG:]


class ExactTr(tr.Tr):
    """Bit-exact rk_tr with the lock check of a variant, which records G and the loop state of every CD block."""

    latest = None
    options = VARIANTS["design"]

    def reset(self):
        super().reset()
        self.trace = []
        self.preset = None
        self.steps = 0
        ExactTr.latest = self

    def feedback(self, tag, x_re, x_im, y_re, y_im, hold=False, cfg=None):
        state = self.state
        result = super().feedback(tag, x_re, x_im, y_re, y_im, hold, cfg)
        if state == tr.ACQUIRE and self.state == tr.SETTLE and self.preset is None:
            self.preset = self.integ >> 16
        self.trace.append((state, complex(*tr.normalize(*tr.godard(x_re, x_im, y_re, y_im)))))
        return result

    def _check(self, tag, gn):
        check_variant(self, lambda: super(ExactTr, self)._check(tag, gn), tag, int(gn[0]))


def timing_phase(trace, blocks):
    """Godard phase at the first tracked block, the first block from which it stays locked, and the tracked blocks
    that lie between 90 and 135 degrees from lock and beyond 135 degrees."""
    states = [state for state, _ in trace]
    if tr.TRACK not in states:
        return dict(start_angle=None, pull_in=None, timing_lock=None, near=0, far=0)
    values = np.array([gn for _, gn in trace])
    angles = np.angle(np.convolve(values, np.ones(LOCK_WINDOW), mode="full")[LOCK_WINDOW - 1:values.size])
    first = states.index(tr.TRACK)
    tracked = np.abs(angles[first:blocks - LOCK_WINDOW])
    outside = np.flatnonzero(tracked > LOCK_ANGLE)
    pull_in = 0 if outside.size == 0 else int(outside[-1]) + 1
    result = dict(start_angle=float(np.degrees(angles[first])), pull_in=pull_in, timing_lock=first + pull_in,
                  near=int(np.count_nonzero((tracked > np.pi / 2) & (tracked <= 3 * np.pi / 4))),
                  far=int(np.count_nonzero(tracked > 3 * np.pi / 4)))
    if first + pull_in >= blocks - LOCK_WINDOW:
        result.update(pull_in=None, timing_lock=None)
    return result


def frame_lock(status):
    """First block with frame lock, the falls of frame lock, and the first block of the lock held to the end."""
    locked = [bool(entry["frame_lock"]) for entry in status]
    first = next((index for index, value in enumerate(locked) if value), None)
    falls = sum(1 for index in range(1, len(locked)) if locked[index - 1] and not locked[index])
    final = None
    if locked and locked[-1]:
        final = len(locked)
        while final > 0 and locked[final - 1]:
            final -= 1
    return first, falls, final


def run_exact(case, variant):
    import check
    import gen

    plan, config = case_setup(gen, case)
    tx = channel.generate(config)
    cd_re, cd_im = gen.cd_bank(config, plan)
    controls = gen.bring_up_controls(plan, cd_re, cd_im)

    # Swap the timing unit of the bit-exact chain for this run only
    start = time.time()
    design = exact_chain.tr.Tr
    ExactTr.options = VARIANTS[variant]
    exact_chain.tr.Tr = ExactTr
    try:
        blocks = gen.model_blocks(tx.adc, controls, [])
    finally:
        exact_chain.tr.Tr = design
    loop = ExactTr.latest
    status = gen.model_blocks.status[:plan["blocks"]]
    blocks = blocks[:plan["blocks"]]
    first, falls, final = frame_lock(status)
    measured = check.hardware_ber(blocks, tx, config)
    own = check.polarization_ber(blocks, tx, config)
    return dict(case=case, variant=variant, preset=loop.preset, **timing_phase(loop.trace, plan["blocks"]),
                repeats=loop.repeats, frame_lock=first, falls=falls, final=final,
                ber=measured[0] / measured[1] if measured else None,
                own=None if own is None else tuple(float(own[0][k, k]) for k in range(2)),
                slips=sum(int(entry.get("cycle_slip", 0)) for entry in status),
                steps=loop.steps, seconds=time.time() - start)


def run_case(case, variant):
    import check
    import gen

    options = VARIANTS[variant]
    plan, config = case_setup(gen, case)
    tx = channel.generate(config)
    table = gen.cd_bank(config, plan)
    cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"],
           "ctrl_upd_freeze": plan["freeze"]}
    if plan.get("gear_blocks"):
        cfg["tr_cfg_gear_blocks"] = plan["gear_blocks"]
    if "reset_acq_log2" in options and not plan["acq_log2"]:
        cfg["tr_cfg_acq_log2"] = options["reset_acq_log2"]
    for name in ("gear_blocks", "kp_wide"):
        if name in options:
            cfg["tr_cfg_" + name] = options[name]
    cfg.update(gen.target_registers(plan))

    # Take the firmware swap of the BER points at the block where the reduced build makes it
    firmware = None
    if plan["flow"] == gen.FLOW_MATCHED_SWAP:
        firmware = check.MatchedSwap(config, plan, SWAP_BLOCK)

    start = time.time()
    chain = rk_float.Chain(table, cfg, firmware=firmware)
    chain.tr = StudyTr(rk_float.chain.tr_cfg(chain.cfg), options)
    records = chain.run(*tx.adc)
    blocks = records["llr"][:plan["blocks"]]

    status = records["status"][:plan["blocks"]]
    first, falls, final = frame_lock(status)
    measured = check.hardware_ber(blocks, tx, config, gen.BER_COUNT_BLOCK if firmware else 0)
    own = check.polarization_ber(blocks, tx, config)
    return dict(case=case, variant=variant, preset=chain.tr.preset, **timing_phase(chain.tr.trace, plan["blocks"]),
                repeats=chain.tr.repeats, frame_lock=first, falls=falls, final=final,
                ber=measured[0] / measured[1] if measured else None,
                own=None if own is None else tuple(float(own[0][k, k]) for k in range(2)),
                slips=sum(int(entry.get("cycle_slip", 0)) for entry in status),
                steps=chain.tr.steps, seconds=time.time() - start)


def text(value, form):
    return "-" if value is None else format(value, form)


def row(result):
    own = result["own"]
    return (f"{result['case']:15s} {result['variant']:10s} {text(result['preset'], '8.1f')} "
            f"{text(result['start_angle'], '7.1f')} {text(result['pull_in'], '7d')} "
            f"{text(result['timing_lock'], '6d')} {result['near']:6d} {result['far']:5d} {result['repeats']:4d} "
            f"{text(result['frame_lock'], '6d')} {result['falls']:5d} {text(result['final'], '6d')} "
            f"{text(result['ber'], '9.2e')} "
            f"{'-' if own is None else f'{own[0]:.3f}/{own[1]:.3f}':>11s} {result['slips']:6d} {result['steps']:5d}")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--cases", nargs="+", default=list(CASES), help="top-level cases or " + ", ".join(CHANNELS))
    parser.add_argument("--variants", nargs="+", default=list(VARIANTS), choices=list(VARIANTS))
    parser.add_argument("--jobs", type=int, default=2)
    parser.add_argument("--exact", action="store_true",
                        help="run the bit-exact model (" + ", ".join(EXACT_VARIANTS) + " only)")
    args = parser.parse_args()
    if args.exact and not set(args.variants) <= set(EXACT_VARIANTS):
        parser.error("--exact runs only " + ", ".join(EXACT_VARIANTS))

    print("case            variant      preset  angle0 pull-in   lock 90-135  >135 reps  frame falls  final       BER"
          "   X/Y own BER  slips steps", flush=True)
    jobs = [(case, variant) for case in args.cases for variant in args.variants]
    with ProcessPoolExecutor(max_workers=args.jobs) as pool:
        for result in pool.map(run_exact if args.exact else run_case, *zip(*jobs)):
            print(row(result) + f"   ({result['seconds']:.0f} s)", flush=True)


if __name__ == "__main__":
    main()
