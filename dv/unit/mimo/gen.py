#!/usr/bin/env python3
"""rk_mimo vectors: stimulus per cycle and expected values from rk_model."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))

import stream  # noqa: E402
from rk_model import mimo  # noqa: E402

LATENCY_T = {1: 26, 4: 32}
HEAD = ["valid", "beat", "tag", "swap_pend", "swap_tag", "commit_pend", "commit_tag",
        "cfg_qam16", "cfg_scale", "freeze", "trk_shift", "thresh", "wr_valid", "wr_entry",
        "wr_beat", "one_valid", "one_bin", "one_entry", "one_re", "one_im", "rd_valid",
        "rd_entry", "rd_beat", "tap_valid", "tap_bin", "tap_entry", "rst_n", "exchange_valid",
        "exchange_tag", "swap_train", "det_valid", "det_confirm", "det_tag",
        "frame_valid", "frame_tag", "frame"]
COL = {name: i for i, name in enumerate(HEAD)}

TRACK_BLOCKS = 200

# The 16QAM case tracks a rotated DP-16QAM stream in 16QAM mode from reset. Its step is 5, because
# at 3 the tracker alone grows its gain without bound from a static mixing of 0.6 rad.
QAM16_TRK_SHIFT = 5
QAM16_THRESH = 0x1800
TONE_BINS = (20, 100, 140, 230)
TONE_AMPLITUDE = 8000
RESET_CYCLES = 8

# The preset case reports the training at block 100 and its blind response G after block 130, swaps in
# G^-1 times the tracker matrix of that block as the weights on its training swap at block 164, and
# later makes a training swap with no capture held. G is crossed, so it exchanges the outputs.
PRESET_TRAINING = 100
PRESET_REPORT = 110
PRESET_CONFIRM = 130
PRESET_RESPONSE = 130
PRESET_CROSSED = True
PRESET_ANGLE = 300
PRESET_STALE = 120
PRESET_STALE_REPORT = 190


def near_identity(rng):
    w_re = np.zeros((4, 256), dtype=np.int64)
    w_im = np.zeros((4, 256), dtype=np.int64)
    for entry in (0, 3):
        w_re[entry] = np.round(4096 * rng.uniform(0.8, 1.1, 256))
        w_im[entry] = np.round(4096 * rng.uniform(-0.2, 0.2, 256))
    for entry in (1, 2):
        w_re[entry] = rng.integers(-600, 600, 256)
        w_im[entry] = rng.integers(-600, 600, 256)
    return w_re, w_im


def exchange(rng):
    w_re = np.zeros((4, 256), dtype=np.int64)
    w_im = np.zeros((4, 256), dtype=np.int64)
    w_re[1] = 4096
    w_re[2] = 4096
    w_im[1, :40] = rng.integers(-8192, 8192, 40)
    w_re[0, 200:] = rng.integers(-8192, 8192, 56)
    return w_re, w_im


def training_weights(plan, tags, training, trk_shift, thresh):
    """Weights G^-1 M on every bin, with M the tracker matrix of the training block and G its blind response."""
    model = mimo.Mimo(qam16=False, scale=0x55, trk_shift=trk_shift, eq_lock_thresh=thresh)
    for index in range(training + 1):
        result = model.process(tags[index], *plan[index][1])
    matrix = (result["trk_re"] + 1j * result["trk_im"]).reshape(2, 2)
    turn = np.exp(-2j * np.pi * PRESET_ANGLE / 1024)
    response = np.array([[0, 1], [turn, 0]]) if PRESET_CROSSED else np.diag([1, turn])
    weights = (np.linalg.inv(response) @ matrix).ravel()
    w_re = np.repeat(np.round(weights.real).astype(np.int64)[:, None], 256, axis=1)
    w_im = np.repeat(np.round(weights.imag).astype(np.int64)[:, None], 256, axis=1)
    print(f"gen: weights of the training swap set to G^-1 times the tracker matrix of block {training}")
    return w_re, w_im


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    beats = args.block_beats
    bf = 256 // beats
    qam16 = args.case == "qam16"
    preset = args.case == "preset"
    if args.case not in ("", "qam16", "preset"):
        raise SystemExit(f"gen: unknown case {args.case}")
    trk_shift = QAM16_TRK_SHIFT if qam16 else 4
    thresh = QAM16_THRESH if qam16 else 0x800
    # Separate generators keep the blocks and weights the same in both builds
    rng = np.random.default_rng(7)
    gap_rng = np.random.default_rng(8)
    weight_rng = np.random.default_rng(9)
    read_rng = np.random.default_rng(10)
    lat_t = LATENCY_T[beats]
    jones = stream.jones(0.6, 0.4)

    # Block plan: (tag, spectra, gap after, kind)
    plan = []
    for block in range(TRACK_BLOCKS):
        if qam16:
            tx, ty = stream.rotated_16qam(rng, jones, noise=20.0)
        else:
            tx, ty = stream.rotated_qpsk(rng, jones, noise=20.0)
        plan.append(("track", stream.spectrum_for(tx, ty)))
    for k in TONE_BINS:
        spec = [np.zeros(256, dtype=np.int64) for _ in range(4)]
        spec[0][k] = TONE_AMPLITUDE
        spec[2][k] = TONE_AMPLITUDE // 2
        spec[3][k] = -TONE_AMPLITUDE // 4
        plan.append(("tone", spec))
    for block in range(72):
        plan.append(("random", stream.random_spectrum(rng)))
    second_start = len(plan)
    for block in range(8):
        plan.append(("after_reset", stream.random_spectrum(rng)))

    # Gaps: back to back in runs, with idle cycles between some blocks
    gaps = []
    for index in range(len(plan)):
        if beats == 1:
            gaps.append(0 if gap_rng.random() < 0.8 else int(gap_rng.integers(1, 3)))
        else:
            gaps.append(0 if gap_rng.random() < 0.4 else int(gap_rng.integers(1, 7)))

    # Cycle of beat 0 of every block
    in_cycle = []
    cycle = RESET_CYCLES
    for index in range(len(plan)):
        if index == second_start:
            cycle += 70
            reset_at = cycle
            cycle += RESET_CYCLES + 2
        in_cycle.append(cycle)
        cycle += beats + gaps[index]
    total = cycle + 80

    stim = np.zeros((total, len(HEAD) + 6 * bf), dtype=np.int64)
    stim[:, COL["rst_n"]] = 1
    stim[:RESET_CYCLES, COL["rst_n"]] = 0
    stim[reset_at:reset_at + RESET_CYCLES, COL["rst_n"]] = 0
    stim[:, COL["cfg_scale"]] = 0x55
    stim[:, COL["trk_shift"]] = trk_shift
    stim[:, COL["thresh"]] = thresh
    stim[:, COL["cfg_qam16"]] = int(qam16)

    tags = []
    for index, (kind, spec) in enumerate(plan):
        tag = (index if index < second_start else index - second_start) % 256
        tags.append(tag)
        for beat in range(beats):
            row = stim[in_cycle[index] + beat]
            row[COL["valid"]] = 1
            row[COL["beat"]] = beat
            row[COL["tag"]] = tag
            for part in range(4):
                first = len(HEAD) + part * bf
                row[first:first + bf] = spec[part][beat::beats]

    # Weight sets and writes
    set_a = near_identity(weight_rng)
    set_b = exchange(weight_rng)
    if preset:
        set_a = training_weights(plan, tags, PRESET_TRAINING, trk_shift, thresh)
    writes = []

    def schedule_wide(start, weights):
        cycle = start
        for entry in range(4):
            for beat in range(beats):
                writes.append((cycle, "wide", entry, beat, weights[0][entry, beat::beats],
                               weights[1][entry, beat::beats]))
                cycle += 1
        return cycle

    end = schedule_wide(in_cycle[20], set_a)
    # A single write that meets a wide write on the same word, and a few more
    writes.append((end - 1, "one", 3, 255, 1234, -77))
    set_a[0][3, 255], set_a[1][3, 255] = 1234, -77
    for k in range(6):
        bin_index = int(weight_rng.integers(0, 256))
        entry = int(weight_rng.integers(0, 4))
        value = (int(weight_rng.integers(-8192, 8192)), int(weight_rng.integers(-8192, 8192)))
        writes.append((end + 3 + k, "one", entry, bin_index, value[0], value[1]))
        set_a[0][entry, bin_index], set_a[1][entry, bin_index] = value

    swap_first = TRACK_BLOCKS + len(TONE_BINS) + 10
    swap_second = TRACK_BLOCKS + len(TONE_BINS) + 50
    commit_block = TRACK_BLOCKS + len(TONE_BINS) + 44
    freeze_blocks = range(TRACK_BLOCKS + len(TONE_BINS) + 20, TRACK_BLOCKS + len(TONE_BINS) + 30)
    shift_block = TRACK_BLOCKS + len(TONE_BINS) + 34
    end = schedule_wide(in_cycle[swap_first + 6], set_b)
    writes.append((end + 1, "one", 2, 7, -4096, 100))
    set_b[0][2, 7], set_b[1][2, 7] = -4096, 100

    # A write during the second reset is refused, one in the first cycle after it is taken
    writes.append((reset_at + 2, "one", 0, 9, 111, 222))
    writes.append((reset_at + RESET_CYCLES, "one", 0, 10, -333, 444))
    writes.sort(key=lambda item: item[0])

    for cycle, kind, entry, where, re, im in writes:
        row = stim[cycle]
        if kind == "wide":
            row[COL["wr_valid"]] = 1
            row[COL["wr_entry"]] = entry
            row[COL["wr_beat"]] = where
            first = len(HEAD) + 4 * bf
            row[first:first + bf] = re
            row[first + bf:first + 2 * bf] = im
        else:
            row[COL["one_valid"]] = 1
            row[COL["one_entry"]] = entry
            row[COL["one_bin"]] = where
            row[COL["one_re"]] = re
            row[COL["one_im"]] = im

    # Swap and commit requests, held until the tagged block arrives
    swaps = [swap_first, swap_second, second_start + 5]
    train_swaps = []
    if preset:
        train_swaps = [PRESET_TRAINING + mimo.PRESET_AHEAD, swap_second]
        swaps = sorted(swaps + train_swaps[:1])
    for block in swaps:
        stim[in_cycle[block - 4]:in_cycle[block] + 1, COL["swap_pend"]] = 1
        stim[in_cycle[block - 4]:in_cycle[block] + 1, COL["swap_tag"]] = tags[block]
        stim[in_cycle[block - 4]:in_cycle[block] + 1, COL["swap_train"]] = int(block in train_swaps)

    # Detection reports after their blocks have left the tracker: the training, its confirmation
    # and a first detection too old for the store
    reports = []
    if preset:
        reports = [(PRESET_REPORT, PRESET_TRAINING, 0), (PRESET_CONFIRM, PRESET_REPORT, 1),
                   (PRESET_STALE_REPORT, PRESET_STALE, 0)]
    for block, training, confirm in reports:
        row = stim[in_cycle[block] + lat_t + 2]
        row[COL["det_valid"]] = 1
        row[COL["det_confirm"]] = confirm
        row[COL["det_tag"]] = tags[training]
    frame = (PRESET_CROSSED, PRESET_ANGLE)
    if preset:
        row = stim[in_cycle[PRESET_RESPONSE] + lat_t + 2]
        row[COL["frame_valid"]] = 1
        row[COL["frame_tag"]] = tags[PRESET_TRAINING]
        row[COL["frame"]] = 1024 * int(frame[0]) + frame[1]
    stim[in_cycle[commit_block - 4]:in_cycle[commit_block] + 1, COL["commit_pend"]] = 1
    stim[in_cycle[commit_block - 4]:in_cycle[commit_block] + 1, COL["commit_tag"]] = tags[
        commit_block]
    stim[in_cycle[commit_block - 2]:, COL["cfg_qam16"]] = 1
    stim[in_cycle[commit_block - 2]:, COL["cfg_scale"]] = 0x56

    # Row exchanges while tracking, inside the freeze and on the block of a swap, each requested
    # shortly before its block reaches the tracker, so the updates of earlier blocks are in flight
    exchanges = [TRACK_BLOCKS - 50, freeze_blocks[2], swap_second]
    if preset:
        # The crossed detection of the training asks for its exchange 32 blocks after its last block
        exchanges[0] = PRESET_TRAINING + 2 + 32
    for block in exchanges:
        row = stim[in_cycle[block] + lat_t - 8]
        row[COL["exchange_valid"]] = 1
        row[COL["exchange_tag"]] = tags[block]

    # Freeze and step follow the cycle at which a block enters the tracker
    for block in freeze_blocks:
        stim[in_cycle[block] + lat_t, COL["freeze"]] = 1
    stim[in_cycle[shift_block] + lat_t:, COL["trk_shift"]] = 6

    # Reads at random cycles and in the first cycle after each reset
    read_cycles = sorted(set(range(RESET_CYCLES, total - 4, 5)) | {reset_at + RESET_CYCLES})
    for cycle in read_cycles:
        row = stim[cycle]
        row[COL["rd_valid"]] = 1
        row[COL["rd_entry"]] = read_rng.integers(0, 4)
        row[COL["rd_beat"]] = read_rng.integers(0, beats)
        row[COL["tap_valid"]] = 1
        row[COL["tap_bin"]] = read_rng.integers(0, 256)
        row[COL["tap_entry"]] = read_rng.integers(0, 4)

    # Bank as the read ports see it, cycle by cycle
    shadow = [np.zeros((4, 256), dtype=np.int64), np.zeros((4, 256), dtype=np.int64)]
    active = [np.zeros((4, 256), dtype=np.int64), np.zeros((4, 256), dtype=np.int64)]
    override = True
    ident = mimo.identity_weights()
    swap_cycles = [in_cycle[b] for b in swaps]
    read_expect = []
    tap_expect = []
    for cycle in range(total):
        row = stim[cycle]
        view = ident if override else active
        if row[COL["rd_valid"]]:
            entry, beat = int(row[COL["rd_entry"]]), int(row[COL["rd_beat"]])
            read_expect.append([cycle + 1] + list(view[0][entry, beat::beats])
                               + list(view[1][entry, beat::beats]))
        if row[COL["tap_valid"]]:
            entry, bin_index = int(row[COL["tap_entry"]]), int(row[COL["tap_bin"]])
            tap_expect.append([cycle + 2, view[0][entry, bin_index], view[1][entry, bin_index]])
        if not row[COL["rst_n"]]:
            override = True
            continue
        if cycle in swap_cycles:
            active = [shadow[0].copy(), shadow[1].copy()]
            override = False
        if row[COL["wr_valid"]]:
            entry, beat = int(row[COL["wr_entry"]]), int(row[COL["wr_beat"]])
            first = len(HEAD) + 4 * bf
            shadow[0][entry, beat::beats] = row[first:first + bf]
            shadow[1][entry, beat::beats] = row[first + bf:first + 2 * bf]
        if row[COL["one_valid"]]:
            entry, bin_index = int(row[COL["one_entry"]]), int(row[COL["one_bin"]])
            shadow[0][entry, bin_index] = row[COL["one_re"]]
            shadow[1][entry, bin_index] = row[COL["one_im"]]

    # Expected blocks from the model
    model = mimo.Mimo(qam16=qam16, scale=0x55, trk_shift=trk_shift, eq_lock_thresh=thresh)
    write_index = 0
    expect = {key: [] for key in ("tag", "tx", "m", "trk", "eq_lock", "weights_re",
                                  "weights_im", "scale")}
    print(f"gen: {len(plan)} blocks over {total} cycles, {beats} beats per block")
    for index, (kind, spec) in enumerate(plan):
        start = in_cycle[index]
        if index == second_start:
            model.reset(qam16=bool(stim[reset_at, COL["cfg_qam16"]]),
                        scale=int(stim[reset_at, COL["cfg_scale"]]))
        while write_index < len(writes) and writes[write_index][0] < start:
            cycle, kind_w, entry, where, re, im = writes[write_index]
            if not stim[cycle, COL["rst_n"]]:
                write_index += 1
                continue
            if kind_w == "wide":
                model.wide_write(entry, where, re, im, beats)
            else:
                model.write_shadow(entry, np.array([where]), re, im)
            write_index += 1
        if index in swaps:
            model.swap(tags[index], train=index in train_swaps)
        for block, training, confirm in reports:
            if index == block + 1 and not confirm:
                model.capture(tags[training], frame=frame if training == PRESET_TRAINING else None)
        if index == commit_block:
            model.commit(tags[index], True, 0x56)
        if index in exchanges:
            model.exchange(tags[index])
        enter = start + lat_t
        result = model.process(tags[index], *spec, freeze=bool(stim[enter, COL["freeze"]]),
                               trk_shift=int(stim[enter, COL["trk_shift"]]))
        w_re, w_im = model.read_active()
        expect["tag"].append(tags[index])
        expect["tx"].append(np.stack([result[k] for k in ("tx_re", "tx_im", "ty_re", "ty_im")]))
        expect["m"].append(np.stack([result[k] for k in ("x_re", "x_im", "y_re", "y_im")]))
        expect["trk"].append(np.concatenate([result["trk_re"], result["trk_im"]]))
        expect["eq_lock"].append(int(result["eq_lock"]))
        expect["weights_re"].append(w_re)
        expect["weights_im"].append(w_im)
        expect["scale"].append(result["scale"])
        if index % 50 == 0:
            print(f"gen: block {index} ({kind}) modelled, eq_lock {int(result['eq_lock'])}")

    os.makedirs(args.out, exist_ok=True)
    with open(os.path.join(args.out, "stim.txt"), "w") as f:
        f.write(f"{total} {len(plan)} {len(swaps)}\n")
        for row in stim:
            f.write(" ".join(str(int(v)) for v in row) + "\n")
    np.savez_compressed(
        os.path.join(args.out, "expect.npz"),
        kinds=np.array([kind for kind, _ in plan]),
        spectra=np.array([spec for _, spec in plan]),
        in_cycle=np.array(in_cycle),
        swap_cycles=np.array(swap_cycles) + 1,
        reads=np.array(read_expect),
        taps=np.array(tap_expect),
        tone_bins=np.array(TONE_BINS),
        tone_amplitude=TONE_AMPLITUDE,
        track_blocks=TRACK_BLOCKS,
        qam16=int(qam16),
        train_swaps=np.array(train_swaps, dtype=np.int64),
        reset_rows=np.flatnonzero(stim[:, COL["rst_n"]] == 0),
        **{key: np.array(value) for key, value in expect.items()})
    print(f"gen: stimulus and expected values written to {args.out}")


if __name__ == "__main__":
    main()
