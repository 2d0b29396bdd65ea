#!/usr/bin/env python3
"""Compare rk_mimo outputs with rk_model and with numpy float references."""

import argparse
import os
import sys

import numpy as np

LATENCY_EQ_LOCK = 9
BUTTERFLY_BOUND = 0.5
TONE_BOUND = 4.0
CONVERGED_DISPERSION = 0.15
QPSK_RADIUS2 = 2 * 572 ** 2
QAM16_RINGS = np.array([2, 10, 18]) * 256 ** 2


class Failures:
    def __init__(self):
        self.count = 0

    def fail(self, text):
        self.count += 1
        if self.count <= 20:
            print("check: FAIL " + text)


def parse(path):
    records = {key: [] for key in "TMSELRPUF"}
    with open(path) as f:
        for line in f:
            fields = line.split()
            records[fields[0]].append([int(v) for v in fields[1:]])
    return records


def gather(beats_list, beats, width):
    """Join the beats of each block: list of (tag, first cycle, values (4, width*beats))."""
    blocks = []
    for start in range(0, len(beats_list), beats):
        group = beats_list[start:start + beats]
        values = [np.array(row[3:3 + 4 * width]).reshape(4, width) for row in group]
        extra = np.array(group[0][3 + 4 * width:])
        blocks.append((group[0][1], group[0][0], np.concatenate(values, axis=1), extra,
                       group[-1][0]))
    return blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    beats = args.block_beats
    sy = 120 // beats
    bf = 256 // beats
    bi = 192 // beats
    exp = np.load(os.path.join(args.out, "expect.npz"))
    rec = parse(os.path.join(args.out, "out.txt"))
    bad = Failures()

    # Tracker input and output, bit for bit against the model
    t_blocks = gather(rec["T"], beats, sy)
    m_blocks = gather(rec["M"], beats, sy)
    count = len(exp["tag"])
    if len(t_blocks) != count or len(m_blocks) != count:
        bad.fail(f"{len(t_blocks)} t and {len(m_blocks)} m blocks, expected {count}")
    eq_lock_at = {row[0]: row[1] for row in rec["E"]}
    for index in range(min(count, len(t_blocks), len(m_blocks))):
        tag, _, t_values, _, _ = t_blocks[index]
        mtag, _, m_values, trk, last_cycle = m_blocks[index]
        if tag != exp["tag"][index] or mtag != exp["tag"][index]:
            bad.fail(f"block {index}: tags {tag}/{mtag}, expected {exp['tag'][index]}")
        if not np.array_equal(t_values, exp["tx"][index]):
            diff = np.argwhere(t_values != exp["tx"][index])
            bad.fail(f"block {index} tag {tag}: t differs at {len(diff)} places, first "
                     f"{diff[0].tolist()} got {t_values[tuple(diff[0])]} expected "
                     f"{exp['tx'][index][tuple(diff[0])]}")
        if not np.array_equal(m_values, exp["m"][index]):
            diff = np.argwhere(m_values != exp["m"][index])
            bad.fail(f"block {index} tag {tag}: m differs at {len(diff)} places, first "
                     f"{diff[0].tolist()} got {m_values[tuple(diff[0])]} expected "
                     f"{exp['m'][index][tuple(diff[0])]}")
        if not np.array_equal(trk, exp["trk"][index]):
            bad.fail(f"block {index} tag {tag}: m_trk {trk.tolist()}, expected "
                     f"{exp['trk'][index].tolist()}")
        lock = eq_lock_at.get(last_cycle + LATENCY_EQ_LOCK)
        if lock is None or lock != exp["eq_lock"][index]:
            bad.fail(f"block {index} tag {tag}: eq_lock {lock}, expected {exp['eq_lock'][index]}")
        if index % 50 == 0:
            print(f"check: block {index} compared with the model")
    print(f"check: {count} blocks of t, m, m_trk and eq_lock compared with the model")

    # One eq_lock_valid pulse per block, with the tag and the lock of that block
    pulses = rec["L"]
    if len(pulses) != count:
        bad.fail(f"{len(pulses)} eq_lock_valid pulses, expected one for each of {count} blocks")
    for index in range(min(count, len(pulses), len(m_blocks))):
        cycle, tag, lock = pulses[index]
        due = m_blocks[index][4] + LATENCY_EQ_LOCK
        if cycle != due or tag != exp["tag"][index] or lock != exp["eq_lock"][index]:
            bad.fail(f"block {index}: eq_lock_valid in cycle {cycle} with tag {tag} and eq_lock "
                     f"{lock}, expected cycle {due}, tag {exp['tag'][index]}, eq_lock "
                     f"{exp['eq_lock'][index]}")
    pulse_cycles = {row[0] for row in pulses}
    reset_rows = set(int(c) for c in exp["reset_rows"])
    moves = 0
    for before, after in zip(rec["E"], rec["E"][1:]):
        if after[1] != before[1]:
            moves += 1
            if after[0] not in pulse_cycles and after[0] - 1 not in reset_rows:
                bad.fail(f"eq_lock moved to {after[1]} in cycle {after[0]} without eq_lock_valid")
    print(f"check: {len(pulses)} eq_lock_valid pulses compared with the model, eq_lock moved "
          f"{moves} times")

    # Tracker convergence seen at the RTL output
    track = int(exp["track_blocks"])
    qam16 = bool(exp["qam16"])
    dispersion = []
    for index in range(min(track, len(m_blocks))):
        z = m_blocks[index][2]
        power = np.concatenate([z[0] ** 2 + z[1] ** 2, z[2] ** 2 + z[3] ** 2])
        if qam16:
            # Distance to the nearest ring of a separated 16QAM output, against the middle ring
            distance = np.min(np.abs(power[:, None] - QAM16_RINGS[None, :]), axis=1)
            dispersion.append(np.mean(distance) / QAM16_RINGS[1])
        else:
            dispersion.append(np.mean(np.abs(power - QPSK_RADIUS2)) / QPSK_RADIUS2)
    first, last = np.mean(dispersion[:10]), np.mean(dispersion[-20:])
    print(f"check: tracker dispersion {first:.3f} in the first 10 blocks, {last:.3f} in the "
          f"last 20")
    if not last < CONVERGED_DISPERSION < first:
        bad.fail(f"tracker did not converge (dispersion {first:.3f} to {last:.3f})")
    locks = [eq_lock_at.get(m_blocks[i][4] + LATENCY_EQ_LOCK, 0) for i in range(track)]
    if not any(locks):
        bad.fail(f"eq_lock never rose on the rotated {'16QAM' if qam16 else 'QPSK'} stream")

    # Preset at the first training swap, identity at the one without a capture
    train_swaps = [int(b) for b in exp["train_swaps"]] if "train_swaps" in exp else []
    identity = [4096, 0, 0, 4096, 0, 0, 0, 0]
    if train_swaps and len(m_blocks) > max(train_swaps):
        preset_block, bare_block = train_swaps
        trk = m_blocks[preset_block][3].tolist()
        print(f"check: m_trk at the preset swap (block {preset_block}) {trk}")
        if trk == identity:
            bad.fail(f"block {preset_block}: the training swap left the tracker at identity")
        if m_blocks[bare_block][3].tolist() != identity:
            bad.fail(f"block {bare_block}: a training swap without a capture did not set identity")
        around = [dispersion[b] for b in range(preset_block - 8, min(preset_block + 8, len(dispersion)))]
        print(f"check: dispersion {np.mean(around[:8]):.3f} in the 8 blocks before the preset swap, "
              f"{np.mean(around[8:]):.3f} from it on")

    swaps = [row[0] for row in rec["S"]]
    if swaps != list(exp["swap_cycles"]):
        bad.fail(f"swap_done at {swaps}, expected {list(exp['swap_cycles'])}")

    # Read ports
    reads = {row[0]: row[1:] for row in rec["R"]}
    for row in exp["reads"]:
        got = reads.get(int(row[0]))
        if got is None or list(got) != list(row[1:]):
            bad.fail(f"w_rd at cycle {row[0]} differs")
    taps = {row[0]: row[1:] for row in rec["P"]}
    for row in exp["taps"]:
        got = taps.get(int(row[0]))
        if got is None or list(got) != list(row[1:]):
            bad.fail(f"tap_rd at cycle {row[0]}: {got}, expected {list(row[1:])}")
    print(f"check: {len(exp['reads'])} wide and {len(exp['taps'])} tap reads compared")

    # Butterfly against a float product, fold against an exact sum
    spectra = exp["spectra"]
    butterfly = rec["U"]
    fold = rec["F"]
    worst = 0.0
    for index in range(min(count, len(butterfly) // beats)):
        u = np.concatenate([np.array(butterfly[index * beats + b][2:]).reshape(4, bf)
                            for b in range(beats)], axis=1)
        natural = np.zeros_like(u)
        for b in range(beats):
            natural[:, b::beats] = u[:, b * bf:(b + 1) * bf]
        x = spectra[index][0] + 1j * spectra[index][1]
        y = spectra[index][2] + 1j * spectra[index][3]
        w = (exp["weights_re"][index] + 1j * exp["weights_im"][index]) / 4096.0
        ref = [w[0] * x + w[1] * y, w[2] * x + w[3] * y]
        for row in range(2):
            got = natural[2 * row] + 1j * natural[2 * row + 1]
            live = (np.abs(ref[row].real) < 8191) & (np.abs(ref[row].imag) < 8191)
            err = np.maximum(np.abs(got.real - ref[row].real), np.abs(got.imag - ref[row].imag))
            worst = max(worst, float(np.max(err[live])))
        f = np.concatenate([np.array(fold[index * beats + b][2:]).reshape(4, bi)
                            for b in range(beats)], axis=1)
        fnat = np.zeros_like(f)
        for b in range(beats):
            fnat[:, b::beats] = f[:, b * bi:(b + 1) * bi]
        expect_fold = np.concatenate([natural[:, 0:64],
                                      np.clip(natural[:, 64:128] + natural[:, 128:192],
                                              -8192, 8191),
                                      natural[:, 192:256]], axis=1)
        if not np.array_equal(fnat, expect_fold):
            bad.fail(f"block {index}: fold differs from the butterfly output")
    print(f"check: butterfly within {worst:.3f} of the float product (bound {BUTTERFLY_BOUND})")
    if worst > BUTTERFLY_BOUND:
        bad.fail(f"butterfly error {worst:.3f} above {BUTTERFLY_BOUND}")

    # Tones through fold, inverse transform and discard
    kinds = list(exp["kinds"])
    amplitude = float(exp["tone_amplitude"])
    n = np.arange(36, 156)
    for tone, k in zip([i for i, kind in enumerate(kinds) if kind == "tone"], exp["tone_bins"]):
        j = k if k < 96 else (k - 64 if k >= 160 else (k if k < 128 else k - 64))
        gain = 2.0 ** -sum((int(exp["scale"][tone]) >> (2 * s)) & 3 for s in range(4))
        phase = np.exp(2j * np.pi * j * n / 192)
        t = t_blocks[tone][2]

        # Pass the tone through the weights in use, identity in every case but the preset one
        weights = (exp["weights_re"][tone][:, k] + 1j * exp["weights_im"][tone][:, k]) / 4096.0
        y_tone = 0.5 - 0.25j
        factors = (weights[0] + weights[1] * y_tone, weights[2] + weights[3] * y_tone)
        for part, factor in enumerate(factors):
            ref = amplitude * factor * gain * phase
            got = t[2 * part] + 1j * t[2 * part + 1]
            err = np.max(np.abs(got - ref))
            print(f"check: tone at bin {k} (inverse bin {j}), polarization {part}: largest "
                  f"error {err:.2f} LSB (bound {TONE_BOUND})")
            if err > TONE_BOUND:
                bad.fail(f"tone at bin {k}: error {err:.2f}")

    # The other build must give the same symbols block for block
    other = {1: ("16", 4), 4: ("160", 1)}[beats]
    other_path = os.path.join(args.out, "..", other[0], "out.txt")
    if os.path.exists(other_path):
        other_rec = parse(other_path)
        other_sy = 120 // other[1]
        for key in ("T", "M"):
            mine = gather(rec[key], beats, sy)
            theirs = gather(other_rec[key], other[1], other_sy)
            same = len(mine) == len(theirs) and all(
                a[0] == b[0] and np.array_equal(a[2], b[2]) and np.array_equal(a[3], b[3])
                for a, b in zip(mine, theirs))
            print(f"check: {key} stream {'identical to' if same else 'DIFFERENT from'} the "
                  f"{other[0]}-sample build")
            if not same:
                bad.fail(f"{key} stream differs between the builds")
    else:
        print("check: no output of the other build yet, builds not compared")

    if bad.count:
        print(f"check: {bad.count} failures")
        sys.exit(1)
    print("check: all comparisons passed")


if __name__ == "__main__":
    main()
