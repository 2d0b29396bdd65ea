#!/usr/bin/env python3
"""Check the carrier recovery output against the channel and a float reference"""

import argparse
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cases  # noqa: E402
import cpr_ref  # noqa: E402
import model_compare  # noqa: E402

BLOCK = 120
SKIP_BLOCKS = 16
ACQUIRE_BLOCKS = 64
BER_LIMIT = {False: 0.026, True: 2e-3}
SPREAD_RATIO = 1.3
DAMAGE_BLOCKS = 2
DAMAGE_SYMBOLS = 4


def load(out, per_beat):
    rows = [line.split() for line in open(out / "out.txt")]
    values = np.array([[int(v) for v in row[2:]] for row in rows], dtype=np.int64)
    return values.reshape(len(rows) * per_beat, 8)


def slips(out):
    found = {"x": [], "y": []}
    for line in open(out / "slips.txt"):
        pol, beat, _ = line.split()
        found[pol].append(int(beat))
    return found


def decisions(out):
    """Counted slips as (polarization, tag of the decided block), in the order of slip_event."""
    return [(pol, int(tag)) for pol, _, tag in (line.split() for line in open(out / "slips.txt"))]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default=cases.DEFAULT)
    args = parser.parse_args()
    out = Path(args.out)
    case = cases.CASES[args.case]
    per_beat = BLOCK // args.block_beats
    values = load(out, per_beat)
    count = len(values)
    bound = DAMAGE_BLOCKS
    failures = []
    model = None
    if case.get("real_only"):
        model = model_compare.run(out, count // BLOCK, case, cases)
    print(f"check: {count} symbols, correction bound {bound} blocks")

    for k, pol in enumerate(("x", "y")):
        phase = np.load(out / f"phase_{pol}.npy")[:count]
        tx = np.load(out / f"tx_{pol}.npy")[:count]
        rx = np.load(out / f"rx_{pol}.npy")[:count]
        estimate = values[:, 4 + k] / 65536.0
        error = (estimate - phase + 0.5) % 1 - 0.5
        quadrant = np.round(error * 4).astype(int) % 4
        per_block = np.array([np.bincount(quadrant[b * BLOCK:(b + 1) * BLOCK], minlength=4).argmax()
                              for b in range(count // BLOCK)])

        # Every stretch in a wrong quadrant must end within the bound
        wrong = per_block != 0
        starts = [b for b in range(1, len(wrong)) if wrong[b] and not wrong[b - 1]]
        if wrong[0]:
            starts = [0] + starts
        longest = 0
        ended = 0
        for start in starts:
            stop = start
            while stop < len(wrong) and wrong[stop]:
                stop += 1
            if stop < len(wrong):
                ended += 1
                longest = max(longest, stop - start)
            if stop - start > bound and start >= ACQUIRE_BLOCKS:
                failures.append(f"{pol}: wrong quadrant from block {start} for {stop - start} blocks")
        counted = len(slips(out)[pol])
        # A slip is reported while its block is still in the delay line
        late = [beat for beat in slips(out)[pol]
                if beat // args.block_beats + cases.DELAY_BLOCKS + 1 >= ACQUIRE_BLOCKS]
        expected = case["expect_" + pol]
        print(f"check: {pol} {len(late)} slips after the first {ACQUIRE_BLOCKS} blocks, {expected} injected")
        if expected is not None and len(late) != expected:
            failures.append(f"{pol}: {len(late)} slips after acquisition, {expected} injected")

        # Count the damaged blocks around every slip
        wrong_symbols = np.add.reduceat(quadrant[:len(per_block) * BLOCK] != 0,
                                        np.arange(0, len(per_block) * BLOCK, BLOCK))
        damaged = wrong_symbols >= DAMAGE_SYMBOLS
        damaged[:ACQUIRE_BLOCKS] = False
        runs = []
        for block in np.flatnonzero(damaged):
            if runs and block - runs[-1][-1] <= DAMAGE_BLOCKS:
                runs[-1].append(block)
            else:
                runs.append([block])
        sizes = [int(np.sum(damaged[run[0]:run[-1] + 1])) for run in runs]
        print(f"check: {pol} damaged blocks {[int(run[0]) for run in runs]}, sizes {sizes}")
        for run, size in zip(runs, sizes):
            if size > DAMAGE_BLOCKS:
                failures.append(f"{pol}: {size} damaged blocks from block {run[0]}")

        # Every correction must undo a wrong quadrant of the search
        if model is not None:
            fix = np.array([block["fix_" + pol] for block in model[:len(per_block)]])
            before = (per_block - fix) % 4
            starts_fix = [b for b in range(len(fix)) if fix[b] != 0 and (b == 0 or fix[b] != fix[b - 1])]
            real = 0
            for start in starts_fix:
                stop = start
                while stop < len(fix) and fix[stop] == fix[start]:
                    stop += 1
                inner = before[start + DAMAGE_BLOCKS:stop]
                if inner.size and np.mean(inner != 0) > 0.5:
                    real += 1
                else:
                    failures.append(f"{pol}: correction from block {start} without a wrong quadrant")
            print(f"check: {pol} {len(starts_fix)} corrections in the line, {real} of them on a real slip")

            # The fix also changes where the unwrap takes an offset, but the output turns only
            # where the true offset changes. Two slips can merge into one turn.
            unwrap = np.array([block["offset_" + pol] for block in model[:len(per_block)]])
            true = (fix + unwrap) % 4
            turns = int(np.count_nonzero(np.diff(np.concatenate([[0], true]))))
            print(f"check: {pol} {turns} turns of the output in the line for {counted} counted slips")
            if turns > counted:
                failures.append(f"{pol}: {turns} turns in the line for {counted} counted slips")
        print(f"check: {pol} {ended} wrong-quadrant stretches ended, longest {longest} blocks")

        # Decisions against the transmitted symbols where the quadrant is right
        keep = np.zeros(count, dtype=bool)
        keep[:len(per_block) * BLOCK] = np.repeat(per_block == 0, BLOCK)
        keep[:SKIP_BLOCKS * BLOCK] = False
        dec = values[:, 6 + k]
        bit_i = (dec >> 1) & 1
        bit_q = (dec >> 3) & 1
        ber = np.mean(np.concatenate([(bit_i != (tx.real > 0))[keep], (bit_q != (tx.imag > 0))[keep]]))
        print(f"check: {pol} sign-bit error rate {ber:.4f} over {int(keep.sum())} symbols")
        if ber > BER_LIMIT[case["qam16"]]:
            failures.append(f"{pol}: sign-bit error rate {ber:.4f} above {BER_LIMIT[case['qam16']]}")

        # Phase within a quadrant against the float reference
        word = np.floor(cases.FREQ_OFFSET / 64e9 * 2 ** 23 + 0.5) / 2 ** 23
        blocks = np.arange(count) // BLOCK
        rate = np.where(blocks >= cases.FREQ_BLOCK + 64, word, 0.0)
        derotation = np.cumsum(np.concatenate([[0.0], rate[:-1]]))
        symbols = np.clip(np.round(rx.real), -2048, 2047) + 1j * np.clip(np.round(rx.imag), -2048, 2047)
        reference = cpr_ref.bps(symbols * np.exp(-2j * np.pi * derotation), case["qam16"])
        truth = phase - derotation
        mine = (estimate - derotation - truth + 0.125) % 0.25 - 0.125
        theirs = (reference - truth + 0.125) % 0.25 - 0.125
        spread = np.std(mine[SKIP_BLOCKS * BLOCK:])
        spread_ref = np.std(theirs[SKIP_BLOCKS * BLOCK:])
        print(f"check: {pol} phase error rms {spread:.4f} cycles, float reference {spread_ref:.4f}")
        if "mean_bound" in case:
            mean = 360 * np.mean(mine[SKIP_BLOCKS * BLOCK:])
            print(f"check: {pol} mean phase error {mean:.3f} degrees")
            if abs(mean) > case["mean_bound"]:
                failures.append(f"{pol}: mean phase error {mean:.3f} degrees")
        elif spread > SPREAD_RATIO * spread_ref:
            failures.append(f"{pol}: phase error rms {spread:.4f} above {SPREAD_RATIO} times the reference")

    # Bit-exact against the transaction-level model
    usable = len(values) // BLOCK * BLOCK
    decided = []
    compared, first = model_compare.compare(out, values[:usable], case, cases, decided)
    if first is None:
        print(f"check: {compared} blocks identical to rk_model.cpr")
    else:
        failures.append(f"output differs from rk_model.cpr from block {first}")

    # Every slip must be decided on the block the model decides it on
    counted = decisions(out)
    if counted == decided:
        print(f"check: {len(counted)} slip decisions on the same tags as rk_model.cpr")
    else:
        failures.append(f"slip decisions {counted} differ from rk_model.cpr {decided}")

    # Both builds must agree bit for bit
    other = out.parent / ("16" if args.lane_samples == 160 else "160") / "out.txt"
    if other.exists():
        a = load(out, per_beat)
        b = load(other.parent, BLOCK // (1 if args.lane_samples == 16 else 4))
        symbols = min(len(a), len(b)) - BLOCK
        if not np.array_equal(a[:symbols], b[:symbols]):
            first = int(np.argmax(np.any(a[:symbols] != b[:symbols], axis=1)))
            failures.append(f"builds differ from symbol {first}")
        else:
            print(f"check: {symbols} symbols identical in both builds")
    else:
        print("check: other build not run yet, bit identity not checked")

    for failure in failures:
        print("FAIL " + failure)
    if failures:
        return 1
    print("check: all checks held")
    return 0


if __name__ == "__main__":
    sys.exit(main())
