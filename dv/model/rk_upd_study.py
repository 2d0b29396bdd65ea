#!/usr/bin/env python3
"""Update error study"""
import argparse
import sys
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(HERE.parents[0] / "top"))

import rk_ber  # noqa: E402
import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402
import rk_tracker_study  # noqa: E402
from rk_model import upd  # noqa: E402

CASES = ("ber_qpsk_static_b", "ber_qpsk_b", "ber_16qam_static_b", "ber_16qam_b", "resp_2g", "resp_4g")


# Symbol taps on each side of the main tap in the fit of the output response, and the blocks it takes
ISI_TAPS = 6
ISI_BLOCKS = 512


class TracedChain(rk_float.Chain):
    """Chain that keeps the active weights of every frame and the blocks that leave rk_cpr."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.count = 0
        self.weights = []
        self.corrected = []
        process = self.cpr.process

        def keep(*args, **kwargs):
            block = process(*args, **kwargs)
            if block is not None:
                self.corrected.append(np.stack([block["x"], block["y"]]))
            return block

        self.cpr.process = keep

    def _block(self, block, records):
        super()._block(block, records)
        self.count += 1
        if self.count % channel.FRAME_BLOCKS == 0:
            self.weights.append((self.count, self.mimo.read_active() / 4096.0))


def output_isi(corrected, tx):
    """Response error seen at rk_cpr's output: a 2 x 2 symbol-spaced response is fitted from the sent
    symbols to the last ISI_BLOCKS blocks but 64, and the power of every tap but the main one is taken
    against the main tap. Unlike the response of the weights, this includes the timing phase that rk_tr
    holds."""
    stop = len(corrected) - 64
    start = stop - ISI_BLOCKS
    outputs = np.concatenate(corrected[start:stop], axis=1)
    count = outputs.shape[1]
    sent = tx.symbols
    symbol = start * channel.BLOCK_SYMBOLS + np.arange(count)

    # Align on the sent stream by correlation over the first 20 blocks
    probe = slice(0, 20 * channel.BLOCK_SYMBOLS)
    offsets = [value for value in range(-400, 400)
               if symbol[0] - value - ISI_TAPS >= 0 and symbol[-1] - value + ISI_TAPS < sent.shape[1]]
    offset = max(offsets, key=lambda value: abs(np.vdot(sent[0, symbol[probe] - value], outputs[0, probe]))
                 + abs(np.vdot(sent[1, symbol[probe] - value], outputs[0, probe])))

    # Fit the taps and compare them with the main tap
    lags = np.arange(-ISI_TAPS, ISI_TAPS + 1)
    system = np.concatenate([sent[:, symbol - offset - lag].T for lag in lags], axis=1)
    taps = np.linalg.lstsq(system, outputs.T, rcond=None)[0].reshape(lags.size, 2, 2)
    power = np.sum(np.abs(taps) ** 2, axis=(1, 2))
    main = int(np.argmax(power))
    return 10 * np.log10((power.sum() - power[main]) / power[main])


def run_case(case, error, mu_shift, frozen=False, seed=None, err_mode=0):
    import check
    import gen

    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    if seed is not None:
        config = replace(config, seed=seed)
    tx = channel.generate(config)
    table = gen.cd_bank(config, plan)
    cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"], "upd_error": error}
    cfg.update(gen.target_registers(plan))
    if mu_shift is not None:
        cfg["upd_cfg_mu_shift"] = mu_shift
    cfg["upd_cfg_err_mode"] = err_mode
    if frozen:
        cfg["ctrl_upd_freeze"] = 1
    chain = TracedChain(table, cfg)
    records = chain.run(*tx.adc, record=("llr", "status", "mimo"))

    # Score the payload, the locks and the output gain and mixing
    blocks = records["llr"][:plan["blocks"]]
    result = {"ber": check.hardware_ber(blocks, tx, config), "blocks": plan["blocks"],
              "counted": check.hardware_ber(blocks, tx, config, gen.BER_COUNT_BLOCK),
              "eq_lock": sum(bool(entry["eq_lock"]) for entry in records["status"][:plan["blocks"]]),
              "counts": dict(chain.upd.counts), "ratios": chain.upd.update_lock.ratios}
    outputs = np.array([[entry["x"], entry["y"]] for entry in records["mimo"][:plan["blocks"]]])
    result["mixing"] = rk_tracker_study.output_mixing(outputs, tx, config)
    result["slips"] = [index for index, entry in enumerate(records["status"][:plan["blocks"]])
                       if entry.get("cycle_slip")]
    result["frames"] = [check.hardware_ber(blocks[start:start + channel.FRAME_BLOCKS], tx, config)
                        for start in range(0, len(blocks), channel.FRAME_BLOCKS)]
    result["trace"] = [(count, check.response_error(weights.T.reshape(-1, 2, 2), config, plan)[0])
                       for count, weights in chain.weights]
    weights = chain.mimo.read_active() / 4096.0
    result["response"] = check.response_error(weights.T.reshape(-1, 2, 2), config, plan)
    result["isi"] = output_isi(chain.corrected, tx)
    return config, result


def span_optimum(case):
    """Best response within the equalizer span, noise-free and at the Es/N0 of the case, and the profile
    of the identity weights.

    The channel of the response cases is one scalar response times a constant matrix, so one set of taps
    on the 13 lags of the span serves all entries. The taps are fitted by least squares to a flat folded
    response at each trial delay, with the noise of the case added as a penalty for the minimum
    mean-square fit.
    """
    import check
    import gen

    plan = gen.case_plan(case)
    config = gen.case_channel(case)
    bins = np.fft.fftfreq(256, 1.0 / 256)
    table_re, table_im = gen.cd_bank(config, plan)
    table = (table_re + 1j * table_im) / 4096.0
    truth = channel.true_response(config, bins)
    matrix = truth[0] / truth[0, 0, 0]
    scalar = table * truth[:, 0, 0]
    output = np.fft.fftfreq(192, 1.0 / 192).astype(int)
    target = np.array([int(np.flatnonzero(output == ((int(k) + 96) % 192) - 96)[0]) for k in bins])
    lags = np.r_[0:7, -6:0]
    transform = np.exp(-2j * np.pi * np.outer(bins, lags) / 256)
    folded = np.zeros((192, lags.size), dtype=complex)
    np.add.at(folded, target, scalar[:, None] * transform)
    noise = table[:, None] * transform / np.sqrt(10 ** (config.esn0_db / 10))

    # Fit the taps at every trial delay
    rows = []
    for weight in (0.0, 1.0):
        best = None
        for delay in np.arange(-4.0, 4.0, 0.25):
            flat = np.exp(2j * np.pi * output * delay / 192)
            system = np.vstack([folded, weight * noise])
            taps = np.linalg.lstsq(system, np.concatenate([flat, np.zeros(256)]), rcond=None)[0]
            weights = (transform @ taps)[:, None, None] * np.linalg.inv(matrix)[None, :, :]
            error_db = check.response_error(weights, config, plan)[0]
            if best is None or error_db < best[0]:
                best = (error_db, delay)
        rows.append(best)

    # Profile of the identity weights over the output bins
    identity = np.tile(np.eye(2, dtype=complex), (256, 1, 1))
    error_db, delay, fit, _ = check.response_error(identity, config, plan)
    combined = identity @ (table[:, None, None] * truth)
    summed = np.zeros((192, 2, 2), dtype=complex)
    np.add.at(summed, target, combined)
    aligned = summed * np.exp(-2j * np.pi * output * delay / 192)[:, None, None]
    per_bin = np.sum(np.abs(aligned - fit) ** 2, axis=(1, 2)) / np.sum(np.abs(fit) ** 2)
    return rows, (error_db, delay), 10 * np.log10(per_bin[output == 0][0]), 10 * np.log10(per_bin.max()), \
        int(output[np.argmax(per_bin)])


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--cases", nargs="*", default=list(CASES))
    parser.add_argument("--errors", nargs="*", default=["blind", "decision"], choices=rk_float.ERRORS)
    parser.add_argument("--mu-shift", type=int, default=None)
    parser.add_argument("--err-mode", type=int, default=0, help="code of UPD_CFG.ERR_MODE")
    parser.add_argument("--length", type=int, default=1, help="run length as a multiple of the case's own")
    parser.add_argument("--span", action="store_true", help="print the best response within the span only")
    parser.add_argument("--frozen", action="store_true", help="hold the identity weights and tracker")
    parser.add_argument("--seed", type=int, default=None, help="channel seed in place of the case's own")
    parser.add_argument("--effect-point", type=int, default=upd.EP_UPD,
                        help="block after the snapshot where its update takes effect (RK_EP_UPD)")
    args = parser.parse_args()

    # Print the best response that the span allows
    if args.span:
        for case in args.cases:
            fits, (identity, identity_delay), centre, worst, worst_bin = span_optimum(case)
            (free, free_delay), (mmse, mmse_delay) = fits
            print(f"{case}: best response within the span {free:.1f} dB noise-free (delay {free_delay:.2f}), "
                  f"{mmse:.1f} dB minimum mean-square (delay {mmse_delay:.2f}); identity weights {identity:.1f} dB "
                  f"(delay {identity_delay:.2f}), "
                  f"{centre:.1f} dB at the band centre and {worst:.1f} dB at output bin {worst_bin}", flush=True)
        return

    # Stretch the cases, then run every case with every error
    import gen

    for case in args.cases:
        gen.CASES[case] = dict(gen.CASES[case], blocks=gen.CASES[case]["blocks"] * args.length)

    # Move the write window and the request with the effect point, as the RTL would
    shift = args.effect_point - upd.EP_UPD
    upd.WRITE_AFTER += shift
    upd.SWAP_REQ_AFTER += shift
    upd.EP_UPD += shift
    for case in args.cases:
        for error in args.errors:
            print(f"{case} {error}: running" + ("" if args.seed is None else f" on seed {args.seed}")
                  + f", error mode {args.err_mode}, updates take effect {upd.EP_UPD} blocks after the snapshot",
                  flush=True)
            config, result = run_case(case, error, args.mu_shift, args.frozen, args.seed, args.err_mode)
            line = f"{case} {error}:"
            if result["ber"] is None:
                line += " no frame start in the LLR stream,"
            else:
                errors, total = result["ber"]
                rate = errors / total
                penalty = rk_ber.penalty_db(config.modulation, rate, config.esn0_db)
                line += f" BER {rate:.3e} ({errors:g} of {total}), penalty {penalty:.2f} dB,"
            if result["counted"] is not None:
                errors, total = result["counted"]
                penalty = rk_ber.penalty_db(config.modulation, errors / total, config.esn0_db)
                line += (f" from block {gen.BER_COUNT_BLOCK} BER {errors / total:.3e} ({errors:g} of {total}), "
                         f"penalty {penalty:.2f} dB,")
            error_db, delay, _, count = result["response"]
            line += (f" response {error_db:.1f} dB over {count} bins at a delay of {delay:.2f} symbols "
                     f"({result['isi']:.1f} dB at rk_cpr's output), "
                     f"equalizer lock in {result['eq_lock']} of "
                     f"{result['blocks']} blocks, snapshots {result['counts']}")
            print(line, flush=True)
            if result["ratios"]:
                ratios = ", ".join(f"{value:.1f}" + ("" if held else " unlocked")
                                   + (f" {errors} pilot errors" if errors else "")
                                   for value, held, errors in result["ratios"])
                print(f"  windows of the update lock, decision signal-to-error ratio (dB): {ratios}", flush=True)
            frames = " ".join("-" if entry is None else f"{entry[0] / entry[1]:.2e}" for entry in result["frames"])
            print(f"  BER per frame: {frames}, cycle slips at blocks {result['slips']}", flush=True)
            trace = ", ".join(f"{count} {value:.1f}" for count, value in result["trace"])
            print(f"  response by block: {trace}", flush=True)
            gains = [gain for _, gain, _ in result["mixing"]]
            angles = [angle for _, _, angle in result["mixing"]]
            for block, gain, angle in result["mixing"]:
                if block % channel.FRAME_BLOCKS == 0:
                    print(f"  block {block}: output gain {gain:.3f}, mixing {angle:.3f} rad", flush=True)
            if gains:
                print(f"  every {rk_tracker_study.SPREAD_STEP} blocks from block {rk_tracker_study.SETTLED_BLOCK}: "
                      f"output gain {min(gains):.3f} to {max(gains):.3f}, mixing {min(angles):.3f} to "
                      f"{max(angles):.3f} rad", flush=True)


if __name__ == "__main__":
    main()
