#!/usr/bin/env python3
"""Check an rk_rx top-level run against the model and report BER"""
import argparse
import re
import sys
import time
from dataclasses import replace
from pathlib import Path

import numpy as np

HERE = Path(__file__).resolve().parent
ROOT = HERE.parents[1]
sys.path.insert(0, str(HERE))
sys.path.insert(0, str(ROOT / "dv" / "model"))

import gen  # noqa: E402
import rk_ber  # noqa: E402
import rk_channel as channel  # noqa: E402
import rk_float  # noqa: E402

MAX_REPORTS = 10
COMMAND = re.compile(r"command (\w+) segment (\d+) tags ([0-9a-f]{6}) block (\d+) seen (\d+) at (\d+)")


def read_dump(path, block_beats):
    """LLR beats seen by the sink, grouped per segment into whole blocks."""
    sy = 120 // block_beats
    segments = {}
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 8:
            raise SystemExit(f"{path.name}: unparsed line {line[:80]}")
        segment, block, beat, sof, position, qam16 = (int(value) for value in fields[:6])
        words = [int(value, 16) for value in fields[6:]]
        llrs = []
        for word in words:
            values = np.array([(word >> (5 * n)) & 0x1F for n in range(4 * sy)], dtype=np.int64)
            llrs.append(np.where(values >= 16, values - 32, values).reshape(sy, 4))
        blocks = segments.setdefault(segment, {})
        entry = blocks.setdefault(block, dict(llr_x=[None] * block_beats, llr_y=[None] * block_beats,
                                              sof=0, sof_pos=0, qam16=qam16))
        entry["llr_x"][beat] = llrs[0]
        entry["llr_y"][beat] = llrs[1]
        if sof:
            entry["sof"] = 1
            entry["sof_pos"] = beat * sy + position
    out = {}
    for segment, blocks in segments.items():
        whole = []
        for index in sorted(blocks):
            entry = blocks[index]
            if any(part is None for part in entry["llr_x"]):
                break
            entry["llr_x"] = np.concatenate(entry["llr_x"])
            entry["llr_y"] = np.concatenate(entry["llr_y"])
            whole.append(entry)
        out[segment] = whole
    return out


def read_beats(path, block_beats):
    """LLR beats per segment as (block, beat, sof, sof_pos, qam16, x, y), checked to be in stream order."""
    segments = {}
    for number, line in enumerate(path.read_text().split("\n"), 1):
        if not line.strip():
            continue
        fields = line.split()
        if len(fields) != 8:
            raise SystemExit(f"{path.name}:{number}: unparsed line {line[:80]}")
        segment, block, beat, sof, position, qam16 = (int(value) for value in fields[:6])
        beats = segments.setdefault(segment, [])
        if (block, beat) != divmod(len(beats), block_beats):
            raise SystemExit(f"{path.name}:{number}: segment {segment} block {block} beat {beat} out of order")
        beats.append((block, beat, sof, position if sof else 0, qam16, int(fields[6], 16), int(fields[7], 16)))
    return segments


def expected_beats(lines):
    """The same tuples from lines of expect.hex or gen.expect_lines."""
    beats = []
    for line in lines:
        if not line.strip():
            continue
        block, beat, sof, position, qam16 = (int(value) for value in line.split()[:5])
        x, y = (int(value, 16) for value in line.split()[5:7])
        beats.append((block, beat, sof, position if sof else 0, qam16, x, y))
    return beats


def decode(word, sy):
    values = np.array([(word >> (5 * n)) & 0x1F for n in range(4 * sy)], dtype=np.int64)
    return np.where(values >= 16, values - 32, values).reshape(sy, 4)


def compare_beats(seen, expected, block_beats, label):
    """Every beat seen against the model, including a block cut short at the end of the run."""
    sy = 120 // block_beats
    if len(seen) > len(expected):
        print(f"{label}: {len(seen)} beats seen but the model made only {len(expected)}")
        return False
    reports = 0
    bad = 0
    for got, want in zip(seen, expected):
        if got == want:
            continue
        bad += 1
        if reports < MAX_REPORTS:
            reports += 1
            block, beat = got[:2]
            if got[2:5] != want[2:5]:
                print(f"{label}: block {block} beat {beat} sideband (sof, pos, qam16) expected {want[2:5]} "
                      f"seen {got[2:5]}")
            for name, index in (("x", 5), ("y", 6)):
                symbols = np.flatnonzero((decode(got[index], sy) != decode(want[index], sy)).any(axis=1))
                if symbols.size:
                    symbol = int(symbols[0])
                    print(f"{label}: block {block} beat {beat} {name} symbol {symbol}: expected "
                          f"{decode(want[index], sy)[symbol]} seen {decode(got[index], sy)[symbol]}, "
                          f"{symbols.size} symbols differ")
    blocks, rest = divmod(len(seen), block_beats)
    print(f"{label}: {len(seen)} beats ({blocks} blocks and {rest} beats) compared, {bad} differ", flush=True)
    return bad == 0 and len(seen) > 0


def read_events(path):
    lines = path.read_text().split("\n")
    commands = [COMMAND.search(line) for line in lines]
    return lines, [match for match in commands if match]


def compare(seen, expected, label):
    """Bit-exact comparison of LLR blocks, first mismatches reported."""
    count = min(len(seen), len(expected))
    reports = 0
    bad_blocks = 0
    for index in range(count):
        got, want = seen[index], expected[index]
        bad = False
        for pol in ("llr_x", "llr_y"):
            diff = np.argwhere(np.asarray(got[pol]) != np.asarray(want[pol]).reshape(120, 4))
            if diff.size:
                bad = True
                symbol, llr = diff[0]
                if reports < MAX_REPORTS:
                    print(f"{label}: block {index} {pol} symbol {symbol} LLR {llr}: expected "
                          f"{np.asarray(want[pol]).reshape(120, 4)[symbol]} seen {got[pol][symbol]}")
                    reports += 1
        sideband_seen = (got["sof"], got["sof_pos"] if got["sof"] else 0, got["qam16"])
        sideband_want = (int(want["sof"]), int(want["sof_pos"]) if want["sof"] else 0, int(want["qam16"]))
        if sideband_seen != sideband_want:
            bad = True
            if reports < MAX_REPORTS:
                print(f"{label}: block {index} sideband expected {sideband_want} seen {sideband_seen}")
                reports += 1
        bad_blocks += bad
    print(f"{label}: {count} blocks compared, {bad_blocks} differ", flush=True)
    return bad_blocks == 0 and count > 0


def command_events(match, plan, cd_re, cd_im):
    """Chain events for one logged command, with the tag that the hardware gave."""
    name = match.group(1)
    tags = int(match.group(3), 16)
    at = int(match.group(6))
    alt_re, alt_im = gen.rotate_j(cd_re, cd_im)
    bins = np.arange(256)
    weight_re = np.full(256, gen.SWAP_WEIGHT[0])
    weight_im = np.full(256, gen.SWAP_WEIGHT[1])
    zeros = np.zeros(256, dtype=np.int64)
    weights = [dict(at=at, kind="w_write", entry=entry, bins=bins,
                    re=weight_re if entry in (0, 3) else zeros, im=weight_im if entry in (0, 3) else zeros)
               for entry in range(4)]
    cd_load = dict(at=at, kind="cd_load", bank=0, re=alt_re, im=alt_im)
    if name == "cd_swap":
        return [cd_load, dict(at=at, kind="cd_swap", tag=tags & 0xFF)]
    if name == "mimo_swap":
        return weights + [dict(at=at, kind="mimo_swap", tag=(tags >> 8) & 0xFF)]
    if name == "joint_swap":
        return weights + [cd_load, dict(at=at, kind="cd_swap", tag=tags & 0xFF),
                          dict(at=at, kind="mimo_swap", tag=tags & 0xFF)]
    if name == "commit":
        values = {"fft_scale_cd_fwd": plan["fft_scale_new"] & 0xFF, "fft_scale_mimo_inv": plan["fft_scale_new"] >> 8}
        if config_switches(plan):
            values["mode_qam16"] = 1
        return [dict(at=at, kind="commit", tag=(tags >> 16) & 0xFF, values=values)]
    raise SystemExit(f"unknown command {name} in events.txt")


def config_switches(plan):
    return gen.CASES[plan["case"]].get("channel", {}).get("switch_symbol") is not None


def hardware_llrs(blocks, qam16):
    llr_x = np.concatenate([block["llr_x"] for block in blocks])
    llr_y = np.concatenate([block["llr_y"] for block in blocks])
    width = 4 if qam16 else 2
    return np.stack([llr_x[:, :width], llr_y[:, :width]])


def hardware_ber(blocks, tx, config):
    """Payload BER of the LLR stream, aligned on its first frame start."""
    starts = [index * 120 + block["sof_pos"] for index, block in enumerate(blocks) if block["sof"]]
    if not starts:
        return None
    width = channel.bits_per_symbol(config.modulation)
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    bits = llrs < 0
    zero = llrs == 0
    stream = np.arange(bits.shape[1])
    # Take the frame alignment with the lowest error rate over at least half of the stream
    candidates = []
    for frame_start in np.flatnonzero(tx.frame_index == 0):
        index = stream - starts[0] + frame_start
        valid = (stream >= starts[0]) & (index >= 0) & (index < tx.bits.shape[1])
        valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
        if not valid.any():
            continue
        sent = tx.bits[:, index[valid], :width].astype(bool)
        # A zero LLR decides nothing, so it counts as half an error
        wrong = np.count_nonzero((sent != bits[:, valid]) & ~zero[:, valid])
        candidates.append((wrong + 0.5 * np.count_nonzero(zero[:, valid]), sent.size))
    if not candidates:
        return None
    longest = max(total for _, total in candidates)
    best = min((errors / total, errors, total) for errors, total in candidates if total >= longest // 2)
    best = best[1:]
    return best


def report_ber(out, blocks, plan, config):
    data = np.load(out / "channel.npz")
    tx = channel.ChannelOutput(config=config, adc=data["adc"], field=None, symbols=None, bits=data["bits"],
                               payload=data["payload"], frame_index=data["frame_index"], scale=1.0, clipped=0)
    theory = float(rk_ber.theory(config.modulation, config.esn0_db))
    print(f"theory {config.modulation} at Es/N0 {config.esn0_db} dB: BER {theory:.3e}", flush=True)

    result = rk_float.receive(tx.adc, config)
    errors, total = rk_float.payload_ber(result, tx, skip=2 * channel.FRAME_SYMBOLS)
    float_ber = errors / total
    print(f"float model: BER {float_ber:.3e} ({errors}/{total}), penalty "
          f"{rk_ber.penalty_db(config.modulation, float_ber, config.esn0_db):.2f} dB against theory", flush=True)

    measured = hardware_ber(blocks, tx, config)
    if measured is None:
        print("hardware: no frame start in the LLR stream, BER not measured")
        return
    errors, total = measured
    ber = errors / total if total else float("nan")
    penalty = rk_ber.penalty_db(config.modulation, ber, config.esn0_db)
    float_penalty = rk_ber.penalty_db(config.modulation, float_ber, config.esn0_db)
    print(f"hardware: BER {ber:.3e} ({errors:g}/{total}), penalty {penalty:.2f} dB against theory, "
          f"{penalty - float_penalty:.2f} dB against the float model")


# Segments of each case: a reset in the run starts a second one
SEGMENTS = {"rst_mid": 2, "dprst_mid": 2}


def run_time(out):
    started = out / "started.txt"
    if not started.exists():
        return "run time unknown, no started.txt"
    return f"run time {time.time() - int(started.read_text()):.0f} s"


def compare_counters(lines, status):
    """Stuff and slip counters against the model over exactly the blocks that CNT_BLOCK counted."""
    counted = {name: int(value) for name, value in re.findall(r"counter (\w+) (\d+)", "\n".join(lines))}
    if not {"block", "stuff", "tr_slip"} <= set(counted):
        print("counters not compared: events.txt lacks the counter reads")
        return False
    if not status:
        print("counters not compared: no model timing-recovery events")
        return False
    blocks = counted["block"]
    if blocks > len(status):
        print(f"CNT_BLOCK {blocks} is beyond the {len(status)} blocks of the model")
        return False
    stuff = sum(entry[0] for entry in status[:blocks])
    slip = sum(entry[1] for entry in status[:blocks])
    same = (stuff, slip) == (counted["stuff"], counted["tr_slip"])
    print(f"counters over {blocks} blocks: stuff {counted['stuff']} (model {stuff}), "
          f"tr_slip {counted['tr_slip']} (model {slip})" + ("" if same else " DIFFER"), flush=True)
    return same


# Cases whose monitor registers and tap readout are compared with the model
MONITOR_CASES = ("mon_snr9", "mon_snr12", "tap_read")
SNR_TOLERANCE_DB = 1.5


def model_monitor(path):
    """Per model block: tag, pilot errors of X and Y, CPR lock and the MON_* registers after the block."""
    rows = []
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        fields = line.split()
        tag, errors_x, errors_y, lock = (int(value) for value in fields[:4])
        registers = {name: int(value) for name, value in (field.split("=") for field in fields[4:])}
        rows.append(dict(tag=tag, errors=(errors_x, errors_y), lock=lock, registers=registers))
    return rows


def compare_monitor(lines, out, config, llr_blocks):
    """MON_* registers against the model, pilot error counters over the blocks seen, SNR against the channel."""
    seen = {name: int(value) for name, value in re.findall(r"monitor (\w+) (\d+)", "\n".join(lines))}
    if "MON_WIN" not in seen or not (out / "model_mon.txt").exists():
        print("monitor not compared: the register reads or model_mon.txt are missing")
        return False
    rows = model_monitor(out / "model_mon.txt")
    ok = True
    windows = seen["MON_WIN"]
    print(f"monitor: {windows & 0xFFFF} noise windows and {windows >> 16} pilot windows", flush=True)
    if windows & 0xFFFF == 0 or windows >> 16 == 0:
        print("monitor: no complete window to compare")
        ok = False
    match = next((row for row in rows if row["registers"]["MON_WIN"] == windows), None)
    if match is None:
        print(f"monitor: the model never reaches MON_WIN {windows:#x}")
        return False
    for name, want in match["registers"].items():
        same = seen.get(name) == want
        ok &= same
        print(f"monitor {name}: {seen.get(name)} (model {want})" + ("" if same else " DIFFER"))

    # Pilot errors count per cycle, so blocks still inside rk_demap may already be counted
    for pol, name in ((0, "CNT_PILOT_ERR_X"), (1, "CNT_PILOT_ERR_Y")):
        sums = [sum(row["errors"][pol] for row in rows[:count]) for count in range(llr_blocks, llr_blocks + 3)]
        same = seen.get(name) in sums
        ok &= same
        print(f"monitor {name}: {seen.get(name)} (model {sums[0]} to {sums[-1]})" + ("" if same else " DIFFER"))
    same = abs(seen.get("CNT_LLR_BLOCK", -10) - llr_blocks) <= 1
    ok &= same
    print(f"monitor CNT_LLR_BLOCK: {seen.get('CNT_LLR_BLOCK')} ({llr_blocks} blocks seen)" +
          ("" if same else " DIFFER"))
    same = seen.get("CNT_SWAP_BLIND") == seen.get("CNT_MIMO_SWAP")
    ok &= same
    print(f"monitor CNT_SWAP_BLIND {seen.get('CNT_SWAP_BLIND')}, CNT_MIMO_SWAP {seen.get('CNT_MIMO_SWAP')}" +
          ("" if same else " DIFFER"))
    locked = [row["lock"] for row in rows[:llr_blocks + 2]]
    sticky = (seen.get("STATUS", 0) >> 8) & 1
    same = sticky == int(any(locked)) or (sticky and any(row["lock"] for row in rows[:llr_blocks + 3]))
    ok &= bool(same)
    print(f"monitor STATUS.CPR_LOCK {sticky} (model {int(any(locked))})" + ("" if same else " DIFFER"))

    # The noise window measures the equalized stream, so the chain's own loss is part of the tolerance
    for name in ("MON_SNR_X", "MON_SNR_Y"):
        value = seen.get(name, 0)
        estimate = 10 * np.log10(value / 256) if value else float("-inf")
        error = estimate - config.esn0_db
        same = abs(error) <= SNR_TOLERANCE_DB
        ok &= same
        print(f"monitor {name}: Es/N0 {estimate:.2f} dB against the channel's {config.esn0_db:.2f} dB, "
              f"{error:+.2f} dB (bound {SNR_TOLERANCE_DB} dB)" + ("" if same else " OUTSIDE"), flush=True)
    return ok


def compare_taps(out, cd_re, cd_im, lines):
    """Tap readout against the loaded CD banks and the model's weights and tracker matrices."""
    path = out / "taps.txt"
    if not path.exists() or not (out / "model_taps.npz").exists():
        print("taps not compared: taps.txt or model_taps.npz is missing")
        return False
    model = np.load(out / "model_taps.npz")
    weights, trk, trk_tags = model["weights"], model["trk"], model["trk_tags"]
    banks = {0: gen.cd_words(*gen.rotate_j(cd_re, cd_im)), 1: gen.cd_words(cd_re, cd_im)}
    ok = True
    cd_bad = 0
    trk_words = {}
    entries = {}
    batches = []
    trk_read = None
    for line in path.read_text().split("\n"):
        fields = line.split()
        if not fields:
            continue
        if fields[0] == "cd":
            bank, index = int(fields[1]), int(fields[2])
            cd_bad += int(fields[3]) != int(banks[bank][index], 16)
        elif fields[0] == "trk":
            trk_words[int(fields[1])] = int(fields[2], 16)
        elif fields[0] == "trk_tag":
            trk_read = (int(fields[1]), int(fields[2]))
        elif fields[0] == "w":
            entries[int(fields[1])] = int(fields[2], 16)
        elif fields[0] == "gen":
            batches.append(tuple(int(value) for value in fields[1:]))
        else:
            print(f"taps.txt: unparsed line {line[:60]}")
            return False
    print(f"taps: {cd_bad} of 512 CD coefficients differ from the loaded banks", flush=True)
    ok &= cd_bad == 0

    def word(re_value, im_value):
        return (int(re_value) & 0x3FFF) | ((int(im_value) & 0x3FFF) << 16)

    # The tracker matrix of the captured tag, at the model block nearest to the read
    if trk_read is None or len(trk_words) != 4:
        print("taps: tracker readout incomplete")
        ok = False
    else:
        tag, near = trk_read
        candidates = [index for index in range(len(trk)) if trk_tags[index] == tag]
        index = min(candidates, key=lambda i: abs(i - near)) if candidates else None
        if index is None:
            print(f"taps: no model block has tag {tag}")
            ok = False
        else:
            want = [word(trk[index][0][entry], trk[index][1][entry]) for entry in range(4)]
            got = [trk_words[entry] for entry in range(4)]
            same = want == got
            ok &= same
            print(f"taps: tracker of block {index} (tag {tag}) " + ("equal to the model" if same else
                  f"DIFFERS: {[hex(v) for v in got]} against {[hex(v) for v in want]}"), flush=True)

    # Every weight against the model's bank of a generation seen around its batch
    if len(entries) != 1024 or len(batches) != 64:
        print(f"taps: {len(entries)} weights in {len(batches)} batches, 1024 in 64 expected")
        return False
    offset = 0
    previous = None
    bad = 0
    met_batches = 0
    unwrapped = []
    for batch, before, after, _ in batches:
        low = before + offset
        if previous is not None and low < previous:
            offset += 256
            low += 256
        high = after + offset
        if high < low:
            offset += 256
            high += 256
        previous = high
        unwrapped.append((low, high))
        met_batches += high != low
        for entry_index in range(batch * 16, batch * 16 + 16):
            entry, bin_index = entry_index >> 8, entry_index & 0xFF
            options = [word(weights[g][0][entry][bin_index], weights[g][1][entry][bin_index])
                       for g in range(low, high + 1) if g < len(weights)]
            bad += entries[entry_index] not in options
    met = batches[-1][3]
    spanned = unwrapped[-1][1] > unwrapped[0][0] + 1
    print(f"taps: {bad} of 1024 weights match no model bank of their generations {unwrapped[0][0]} to "
          f"{unwrapped[-1][1]}, {met_batches} batches met a swap, TAP_STAT.MET {met}", flush=True)
    ok &= bad == 0
    if spanned and not met:
        print("taps: the readout spanned several swaps but TAP_STAT.MET is clear")
        ok = False
    if met_batches == 0:
        print("taps: no weight swap met the readout, so that case was not driven")
        ok = False
    return ok


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="awgn_16qam")
    args = parser.parse_args()
    out = Path(args.out)

    plan = gen.case_plan(args.case)
    plan["case"] = args.case
    config = gen.case_channel(args.case)
    if (out / "frame_offset.txt").exists():
        config = replace(config, frame_offset=int((out / "frame_offset.txt").read_text()))
    for name in ("llr.hex", "expect.hex", "events.txt", "channel.npz", "cd_table.hex", "model_tr.txt"):
        if not (out / name).exists():
            print(f"missing {name} in {out}")
            return 1
    beats = read_beats(out / "llr.hex", args.block_beats)
    segments = read_dump(out / "llr.hex", args.block_beats)
    lines, commands = read_events(out / "events.txt")
    ok = True

    # Every segment in full: the model as generated, or rerun with the tags that the hardware gave
    count = SEGMENTS.get(args.case, 1)
    if sorted(beats) != list(range(count)):
        print(f"segments {sorted(beats)} in llr.hex, {count} expected")
        ok = False
    generated = expected_beats((out / "expect.hex").read_text().split("\n"))
    model_tr = [tuple(int(v) for v in line.split()) for line in (out / "model_tr.txt").read_text().split("\n")
                if line.strip()]
    status = model_tr
    data = np.load(out / "channel.npz")
    cd_re, cd_im = channel.cd_table(config.cd_memory, rolloff=config.rolloff, pulse=config.pulse)
    controls = gen.bring_up_controls(plan, cd_re, cd_im)
    for segment in range(count):
        seen = beats.get(segment, [])
        matches = [match for match in commands if int(match.group(2)) == segment]
        label = f"segment {segment}"
        want = generated
        status = model_tr
        if matches:
            events = [event for match in matches for event in command_events(match, plan, cd_re, cd_im)]
            names = " and ".join(f"{match.group(1)} at block {match.group(4)}" for match in matches)
            print(f"model rerun of segment {segment} with {names}", flush=True)
            blocks = gen.model_blocks(data["adc"], controls, events)
            want = expected_beats(gen.expect_lines(blocks, args.block_beats))
            status = [(int(s["stuff_event"]), int(s["tr_slip_event"])) for s in gen.model_blocks.status]
            label += f" after {names}"
        ok &= compare_beats(seen, want, args.block_beats, label)
        needed = plan["blocks"] if segment == count - 1 else plan["event_block"]
        if len(seen) < needed * args.block_beats:
            print(f"{label}: {len(seen) // args.block_beats} blocks seen, the plan asks for {needed}")
            ok = False

    # Counters run from the last reset or CNT_CLEAR, which starts the last segment
    ok &= compare_counters(lines, status)

    # Monitor and tap readout
    if args.case in MONITOR_CASES:
        llr_blocks = len(beats.get(count - 1, [])) // args.block_beats
        ok &= compare_monitor(lines, out, config, llr_blocks)
    if plan["tap_read"]:
        ok &= compare_taps(out, cd_re, cd_im, lines)

    # Bit-identical builds
    if args.case == "full_width":
        other = out.parent / "16" / "llr.hex"
        if other.exists():
            reduced = read_dump(other, 4)
            ok &= compare(segments.get(0, []), reduced.get(0, []), "full width against reduced width")
        else:
            print(f"no reduced-width run of {args.case} at {other}, builds not compared")

    last = max(segments) if segments else None
    if last is None or not segments[last]:
        print("no LLR block was dumped")
        return 1
    if config.switch_symbol is None:
        report_ber(out, segments[last], plan, config)
    else:
        print("BER not measured: the modulation changes within the run")
    print(run_time(out))
    print("check " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
