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


def check_route(args, vectors):
    """Run rk_model.upd over the whole plan and compare every update and swap of the design."""
    from rk_model import cpr, upd  # noqa: E402

    route = np.load(os.path.join(args.out, "route.npz"))
    spec_x = route["spec_x"]
    spec_y = route["spec_y"]
    lock = route["lock"]
    conf = route["conf"]
    symbols = route["symbols"]
    phases = route["phases"]
    blocks = spec_x.shape[0]
    trk = vectors["trk"]
    mu = int(vectors["mu_shift"])
    qam16 = bool(vectors["qam16"])
    err_mode = int(vectors["err_mode"])
    z = np.loadtxt(os.path.join(args.out, "z.txt"), dtype=np.int64).reshape(-1, 2, 120, 2)
    seen_swaps = [int(v) for v in np.atleast_1d(np.loadtxt(os.path.join(args.out, "swaps.txt"), dtype=np.int64))]
    updates = []
    with open(os.path.join(args.out, "updates.txt")) as handle:
        lines = handle.read().split("\n")
    for start in range(0, len(lines) - 1, 1025):
        rows = np.array([[int(v) for v in line.split()] for line in lines[start + 1:start + 1025]])
        updates.append((rows[:, 0:2].reshape(4, 256, 2), rows[:, 2:4].reshape(4, 256, 2)))
    print(f"check: {len(updates)} updates and {len(seen_swaps)} swaps from the design")

    # Run the model with its own banks, which equal the design's as long as every update does
    unit = upd.Upd(carrier_route=True)
    identity = np.zeros((4, 256), dtype=np.int64)
    identity[0] = 4096
    identity[3] = 4096
    bank = {"active": (identity.copy(), np.zeros((4, 256), dtype=np.int64)),
            "shadow": (identity.copy(), np.zeros((4, 256), dtype=np.int64))}
    swap_at = None
    model_swaps = []
    writes = []
    zeros = np.zeros(120, dtype=np.int64)
    for block in range(blocks):
        tag = block & 0xFF
        if swap_at == block:
            bank["active"] = bank["shadow"]
            swap_at = None
        frozen = int(route["freeze_first"]) <= block <= int(route["freeze_last"])
        zb = z[block // 8] if block % 8 == 0 else None
        tracker = (zb[0, :, 0], zb[0, :, 1], zb[1, :, 0], zb[1, :, 1]) if zb is not None else (zeros,) * 4
        out = unit.process(tag, spec_x[block].real, spec_x[block].imag, spec_y[block].real, spec_y[block].imag,
                           *tracker, trk.real, trk.imag, freeze=frozen, qam16=qam16, mu_shift=mu,
                           active=lambda: bank["active"], err_mode=err_mode)
        if out["write"] is not None:
            writes.append((block, bank["active"], out["write"]))
            bank["shadow"] = out["write"]
        if out["swap_req"]:
            swap_at = block + 1
            if block + 1 < blocks:
                model_swaps.append(block + 1)
        unit.route(tag, bool(conf[block]))
        core = {"tag": tag, "qam16": qam16, "frame_lock": bool(lock[block]), "frame_conf": bool(conf[block]),
                "frame_sym": int(route["frame_sym"]), "frame_ref_tag": int(route["frame_ref_tag"])}
        for index, pol in enumerate(("x", "y")):
            core[pol + "_re"] = symbols[block, index, 0]
            core[pol + "_im"] = symbols[block, index, 1]
            core["phase_" + pol] = phases[block, index]
            core["dec_" + pol] = cpr.decide(symbols[block, index, 0], qam16) | \
                (cpr.decide(symbols[block, index, 1], qam16) << 2)
        unit.carrier(core)
    print(f"check: model routes {unit.routes}, {len(writes)} updates, {len(model_swaps)} swaps")

    failed = False
    if model_swaps != seen_swaps:
        print(f"check: FAIL swaps differ, model only {sorted(set(model_swaps) - set(seen_swaps))}, "
              f"design only {sorted(set(seen_swaps) - set(model_swaps))}")
        failed = True
    if len(writes) != len(updates):
        print(f"check: FAIL {len(writes)} model updates against {len(updates)} from the design")
        failed = True
    for number, ((block, active, written), (design_active, design_written)) in enumerate(zip(writes, updates)):
        active_differs = int(np.sum((active[0] != design_active[..., 0]) | (active[1] != design_active[..., 1])))
        differs = int(np.sum((written[0] != design_written[..., 0]) | (written[1] != design_written[..., 1])))
        if active_differs or differs:
            print(f"check: FAIL update {number} (write block {block}): {active_differs} active and {differs} "
                  f"written weights differ")
            failed = True
            break
    else:
        print(f"check: every one of {len(writes)} updates equals rk_model.upd")

    # Make sure the case reaches the routes and errors it is named for
    wanted = {"carrier": ("carrier",), "decision": ("carrier", "decision"),
              "decision_qam16": ("carrier", "decision"), "switch": ("carrier", "decision", "tracker", "skipped"),
              "unconfirmed": ("carrier", "decision", "tracker"),
              "switch_late": ("carrier", "decision", "tracker", "skipped")}
    for name in wanted[args.case]:
        if unit.routes[name] == 0:
            print(f"check: FAIL no snapshot took {name}")
            failed = True
    if args.case == "decision" and unit.routes["decision"] >= unit.routes["carrier"] - 10:
        print("check: FAIL the noisy blocks did not release the update lock")
        failed = True
    if failed:
        sys.exit(1)
    print("check: route case matches")


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="")
    args = parser.parse_args()

    vectors = np.load(os.path.join(args.out, "vectors.npz"))
    if bool(vectors["route"]) if "route" in vectors else False:
        check_route(args, vectors)
        return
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
