#!/usr/bin/env python3
"""Checks of the H estimation unit test against the NumPy reference"""

import argparse
import json
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import hest_ref  # noqa: E402
from rk_model import hest  # noqa: E402

# The transforms of the design round after every stage and the reference rounds
# once, so the words of H may differ by a few LSB.
H_TOLERANCE = 24
H_RMS_BOUND = 0.20
H_MAX_BOUND = 0.45
WH_BOUND = 2.0 ** -9


def read_h(path):
    h_re = np.zeros((256, 4), np.int64)
    h_im = np.zeros((256, 4), np.int64)
    seen = np.zeros(256, bool)
    for line in open(path):
        fields = [int(item) for item in line.split()]
        if len(fields) != 9:
            raise SystemExit(f"check: bad line in h.txt: {line.strip()}")
        k = fields[0]
        h_re[k] = fields[1::2]
        h_im[k] = fields[2::2]
        seen[k] = True
    if not seen.all():
        raise SystemExit(f"check: {int((~seen).sum())} bins missing in h.txt")
    return h_re, h_im


def read_w(path, beats):
    w_re = np.zeros((256, 4), np.int64)
    w_im = np.zeros((256, 4), np.int64)
    seen = np.zeros((256, 4), bool)
    for line in open(path):
        fields = [int(item) for item in line.split()]
        if len(fields) != 5:
            raise SystemExit(f"check: bad line in w.txt: {line.strip()}")
        entry, beat, element, re, im = fields
        k = element * beats + beat
        w_re[k, entry], w_im[k, entry] = re, im
        seen[k, entry] = True
    if not seen.all():
        raise SystemExit(f"check: {int((~seen).sum())} weights missing in w.txt")
    return w_re, w_im


def read_counts(path):
    fields = open(path).read().split()
    if len(fields) != 2:
        raise SystemExit(f"check: bad counts.txt: {' '.join(fields)}")
    return int(fields[0]), int(fields[1])


def active_bank(blind_swap):
    """Active weights (256, 4) at the write block: the identity, or the blind bank of the testbench."""
    if not blind_swap:
        previous_re = np.zeros((256, 4), np.int64)
        previous_re[:, 0] = 4096
        previous_re[:, 3] = 4096
        return previous_re, np.zeros_like(previous_re)
    bins = np.arange(256)[:, None]
    entries = np.arange(4)[None, :]
    diagonal = (entries == 0) | (entries == 3)
    previous_re = np.where(diagonal, 3000 + bins, bins - 128)
    previous_im = (bins * 7) % 64 - 32 + entries
    return previous_re.astype(np.int64), previous_im.astype(np.int64)


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    params = json.load(open(os.path.join(args.out, "params.json")))
    if params["mode"] == 0:
        print("check: ring case, checked in the testbench")
        return
    if params["drop_distance"] and not params.get("false_back"):
        print("check: drop case, checked in the testbench")
        return
    if params["phase_missing"] >= 0:
        print("check: missing report case, checked in the testbench")
        return
    if params.get("window_end"):
        print("check: estimate ended on the window results or the block record, checked in the testbench")
        return
    failures = []

    # H against the reference of the page
    spec_re = np.load(os.path.join(args.out, "spec_re.npy"))
    spec_im = np.load(os.path.join(args.out, "spec_im.npy"))
    h_re, h_im = read_h(os.path.join(args.out, "h.txt"))
    ref_re, ref_im = hest_ref.estimate(spec_re[2:5], spec_im[2:5], params["frame_sym"], params["word"])
    diff = np.abs((h_re - ref_re) + 1j * (h_im - ref_im)).max()
    print(f"check: H against the reference, largest difference {diff:.1f} LSB (bound {H_TOLERANCE})")
    if diff > H_TOLERANCE:
        failures.append("H differs from the reference")

    # H and weights against the bit-exact model
    spectra = [{"x_re": spec_re[b, 0], "x_im": spec_im[b, 0], "y_re": spec_re[b, 1], "y_im": spec_im[b, 1]}
               for b in range(2, 5)]
    model_re, model_im = hest.estimate(spectra, params["frame_sym"], params["word"])
    differ = int(np.sum((model_re != h_re) | (model_im != h_im)))
    print(f"check: H against rk_model.hest, {differ} words differ")
    if differ:
        failures.append("H differs from the model")

    # H against the true response, up to one common phase
    channel = hest_ref.Channel(offset_hz=params["offset"])
    true_h = channel.true_h()
    estimate = (h_re + 1j * h_im).reshape(256, 2, 2) / 4096.0
    mask = np.abs(true_h).max(axis=(1, 2)) > 0.25
    phase = np.angle(np.sum(np.conj(true_h[mask]) * estimate[mask]))
    error = np.abs(estimate * np.exp(-1j * phase) - true_h)[mask]
    rms = np.sqrt(np.mean(error ** 2))
    print(f"check: H against the channel over {int(mask.sum())} bins, rms {rms:.3f} "
          f"(bound {H_RMS_BOUND}), largest {error.max():.3f} (bound {H_MAX_BOUND})")
    if rms > H_RMS_BOUND or error.max() > H_MAX_BOUND:
        failures.append("H outside the bound against the channel")

    # Weights against the combination of the page, then W H against I
    w_re, w_im = read_w(os.path.join(args.out, "w.txt"), args.block_beats)
    previous_re, previous_im = active_bank(params.get("blind_swap", 0))
    expect_re, expect_im, singular = hest_ref.combine(h_re, h_im, previous_re, previous_im)
    advance = params["advance"]
    print(f"check: timing advance {advance}, table index of bin 127 {int(hest_ref.turn_index(advance)[127])}")
    expect_re, expect_im = hest_ref.turn(expect_re, expect_im, hest_ref.formed_bins(h_re, h_im), advance)
    model_w_re, model_w_im, model_flag = hest.new_weights(h_re, h_im, previous_re.T.copy(),
                                                          previous_im.T.copy(), advance=advance)
    differ = int(np.sum((model_w_re.T != w_re) | (model_w_im.T != w_im)))
    print(f"check: weights against rk_model.hest, {differ} words differ")
    if differ:
        failures.append("weights differ from the model")
    mismatch = int(np.sum((w_re != expect_re) | (w_im != expect_im)))
    print(f"check: weights against the turned combination, {mismatch} words differ, "
          f"{int(singular.sum())} bins flagged")
    if mismatch:
        failures.append("weights differ from the combination")
    # Flagged bins and training swaps as rk_ctl would count them
    flagged, swaps = read_counts(os.path.join(args.out, "counts.txt"))
    print(f"check: {flagged} flagged bins counted (model {int(model_flag.sum())}), "
          f"{swaps} training swaps (expected 1)")
    if flagged != int(model_flag.sum()):
        failures.append("flagged bin count differs from the model")
    if swaps != 1:
        failures.append("training swap count is not 1")
    # Take the turn out again before W H is compared with I
    unturned = hest_ref.unturn(w_re, w_im, advance)
    w_re, w_im = unturned.real, unturned.imag
    worst = hest_ref.identity_error(w_re, w_im, h_re, h_im, singular)
    print(f"check: W H against I, largest entry error {worst * 512:.3f} x 2^-9")
    if worst > WH_BOUND:
        failures.append("W H outside 2^-9 of I")

    # Folded sums of the pairs with one flagged bin, where the partner takes the whole weight
    single = hest_ref.single_flag_pairs(singular)
    if single.size == 0:
        failures.append("no fold pair with exactly one flagged bin")
    else:
        worst_single = hest_ref.folded_error(w_re, w_im, h_re, h_im, single)
        print(f"check: {single.size} fold pairs with one flagged bin, folded sum within "
              f"{worst_single * 512:.3f} x 2^-9 of I")
        if worst_single > WH_BOUND:
            failures.append("folded sum of a pair with one flagged bin outside 2^-9 of I")

    if failures:
        for item in failures:
            print(f"check: FAIL {item}")
        sys.exit(1)
    print("check: all checks held")


if __name__ == "__main__":
    main()
