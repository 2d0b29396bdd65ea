#!/usr/bin/env python3
"""Check the first rk_upd update against the float reference and the model."""

import argparse
import os
import sys

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.join(HERE, "..", "..", "model"))
import upd_ref  # noqa: E402

# Float bound in weight LSB: half an LSB of the final rounding plus the
# transform error of P (a few LSB) divided by 2^mu
FLOAT_BOUND = 1.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    vectors = np.load(os.path.join(args.out, "vectors.npz"))
    spec_x = vectors["spec_x"][0]
    spec_y = vectors["spec_y"][0]
    trk = vectors["trk"]
    mu = int(vectors["mu_shift"])
    qam16 = bool(vectors["qam16"])
    radius = int(vectors["err_mode"]) == 1
    written = np.loadtxt(os.path.join(args.out, "first_update.txt"), dtype=np.int64).reshape(4, 256, 2)
    symbols = np.loadtxt(os.path.join(args.out, "first_symbols.txt"), dtype=np.int64).reshape(2, 120, 2)
    z = symbols[..., 0] + 1j * symbols[..., 1]
    identity = np.zeros((4, 256))
    identity[0] = 4096
    identity[3] = 4096
    failed = False

    # Float reference
    projected = upd_ref.gradient(spec_x, spec_y, z, trk, qam16, radius)
    expected = upd_ref.update(identity, projected, mu - 1 if qam16 and mu > 0 else mu)
    got = written[..., 0] + 1j * written[..., 1]
    error = np.maximum(np.abs(got.real - expected.real), np.abs(got.imag - expected.imag))
    worst = float(error.max())
    print(f"check: float reference, worst error {worst:.3f} LSB over 1024 weights, "
          f"bound {FLOAT_BOUND} LSB")
    if worst > FLOAT_BOUND:
        print("check: FAIL float reference")
        failed = True

    # Bit-exact model
    from rk_model import upd  # noqa: E402
    p_re, p_im = upd.snapshot_gradient(spec_x.real, spec_x.imag, spec_y.real, spec_y.imag,
                                       z[0].real, z[0].imag, z[1].real, z[1].imag,
                                       trk.real, trk.imag, qam16, upd.radius_mode(vectors["err_mode"], qam16))
    w_re, w_im = upd.new_weights(identity, np.zeros((4, 256)), p_re, p_im, upd.step_shift(mu, qam16))
    mismatch = int(np.sum((w_re != written[..., 0]) | (w_im != written[..., 1])))
    print(f"check: rk_model.upd, {mismatch} of 1024 weights differ")
    if mismatch:
        first = np.argwhere((w_re != written[..., 0]) | (w_im != written[..., 1]))[:5]
        for entry, k in first:
            print(f"check:   entry {entry} bin {k}: model {w_re[entry, k]} {w_im[entry, k]}, "
                  f"rtl {written[entry, k, 0]} {written[entry, k, 1]}")
        failed = True

    # Make sure the radius-directed case is not the constant-modulus one
    if upd.radius_mode(vectors["err_mode"], qam16):
        c_re, c_im = upd.snapshot_gradient(spec_x.real, spec_x.imag, spec_y.real, spec_y.imag,
                                           z[0].real, z[0].imag, z[1].real, z[1].imag,
                                           trk.real, trk.imag, qam16)
        c_re, c_im = upd.new_weights(identity, np.zeros((4, 256)), c_re, c_im, upd.step_shift(mu, qam16))
        apart = int(np.sum((c_re != w_re) | (c_im != w_im)))
        print(f"check: the constant-modulus update differs in {apart} of 1024 weights")
        if not apart:
            print("check: FAIL the radius-directed update equals the constant-modulus one")
            failed = True

    if failed:
        sys.exit(1)
    print("check: first update matches")


if __name__ == "__main__":
    main()
