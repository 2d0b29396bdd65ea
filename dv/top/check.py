#!/usr/bin/env python3
"""Check an rk_rx top-level run against the model and report BER"""
import argparse
import json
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
import rk_ideal  # noqa: E402
from rk_model import hest  # noqa: E402

MAX_REPORTS = 10
COMMAND = re.compile(r"command (\w+) segment (\d+) tags ([0-9a-f]{6,8}) block (\d+) seen (\d+) at (\d+)")
LIMIT = re.compile(r"compare limit segment (\d+) block (\d+)")
ACQUISITION = re.compile(r"acquisition segment (\d+) lanes (\d+) frame_lock (cycle \d+|never) eq_lock (cycle \d+|never)")
LOCK_EDGE = re.compile(r"lock segment (\d+) frame (rise|fall) cycle (\d+)")
LOS = re.compile(r"los segment (\d+) start (cycle \d+|never) end (cycle \d+|never) "
                 r"frame_relock (cycle \d+|never) eq_relock (cycle \d+|never)")

# Acquisition target in blocks, and the full-width pipeline from the ADC to the rk_sync input
# (doc/specification.rst). The reduced build compresses it to about 10 blocks, which stay in a
# reduced-build count as margin when the full figure is added.
ACQUISITION_BLOCKS = 4 * channel.FRAME_BLOCKS
FULL_WIDTH_LATENCY_BLOCKS = 74
# DP-16QAM equalizer lock is judged at rk_cpr's output, which adds its pipeline of 39 cycles and one beat
# and the 18 cycles from the monitor input to the status port. The reduced build already holds the 28-block
# delay line of rk_cpr, and its own share of both pipelines stays in the count as margin.
FULL_WIDTH_DECISION_LOCK_BLOCKS = 58
FULL_WIDTH_LANES = 160

# Bound on the intersymbol interference of the end-to-end response, dB under the main tap
RESPONSE_BOUND_DB = -25.0

# Symbol taps on each side of the main tap in the fit of the end-to-end response. The fit waits for the
# last update measured before the freeze of the weight read to swap in (RK_EP_UPD and margin).
RESPONSE_TAPS = 16
RESPONSE_BLOCKS = 512
RESPONSE_SETTLE_BLOCKS = 192
# A polarization that leaves on the other output has a BER near one half
POLARIZATION_BER_LIMIT = 0.25

# Quarter turns after frame lock: rk_cpr's slip delay line, the blocks from a confirming detection to the
# frame outputs (24 and margin), the blocks that one counted slip may leave in a wrong quarter turn
# (doc/cpr.rst) and the reach of a located start ahead of its decision
SLIP_LINE_BLOCKS = 28
LOCK_APPLY_BLOCKS = 32
DAMAGE_PER_SLIP = 2
SLIP_REACH_BLOCKS = 16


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


def command_events(match, plan, cd_re, cd_im, alternate=None):
    """Chain events for one logged command, with the tag that the hardware gave."""
    name = match.group(1)
    tags = int(match.group(3), 16)
    at = int(match.group(6))
    alt_re, alt_im = gen.rotate_j(cd_re, cd_im) if alternate is None else alternate
    bins = np.arange(256)
    weight_re = np.full(256, plan.get("swap_weight_re", gen.SWAP_WEIGHT[0]))
    weight_im = np.full(256, plan.get("swap_weight_im", gen.SWAP_WEIGHT[1]))
    zeros = np.zeros(256, dtype=np.int64)
    cross = np.full(256, plan.get("swap_cross", 0))
    weights = [dict(at=at, kind="w_write", entry=entry, bins=bins,
                    re=weight_re if entry in (0, 3) else (cross if entry == 1 else -cross),
                    im=weight_im if entry in (0, 3) else zeros)
               for entry in range(4)]
    cd_load = dict(at=at, kind="cd_load", bank=0, re=alt_re, im=alt_im)
    if name == "cd_swap":
        return [cd_load, dict(at=at, kind="cd_swap", tag=tags & 0xFF)]
    if name == "mimo_swap":
        return weights + [dict(at=at, kind="mimo_swap", tag=(tags >> 8) & 0xFF)]
    if name == "joint_swap":
        return weights + [cd_load, dict(at=at, kind="cd_swap", tag=tags & 0xFF),
                          dict(at=at, kind="mimo_swap", tag=tags & 0xFF)]
    if name in ("freeze", "unfreeze"):
        return [dict(at=at, kind="freeze", tag=(tags >> 24) & 0xFF, value=int(name == "freeze"))]
    if name == "commit":
        values = {"fft_scale_cd_fwd": plan["fft_scale_new"] & 0xFF, "fft_scale_mimo_inv": plan["fft_scale_new"] >> 8}
        if config_switches(plan):
            values["mode_qam16"] = 1
        if plan.get("err_mode_new", 0) != plan.get("err_mode", 0):
            values["upd_cfg_err_mode"] = plan["err_mode_new"]
        return [dict(at=at, kind="commit", tag=(tags >> 16) & 0xFF, values=values)]
    raise SystemExit(f"unknown command {name} in events.txt")


def to_blocks(field, lanes):
    """Blocks of 160 ADC samples per lane in a 'cycle N' field, None for 'never'."""
    if field == "never":
        return None
    return int(field.split()[1]) * lanes / 160.0


def lock_line(name, blocks, since, lanes, extra=0):
    if blocks is None:
        print(f"{name}: not reached {since}, target {ACQUISITION_BLOCKS} blocks")
        return False
    if lanes == FULL_WIDTH_LANES:
        met = blocks <= ACQUISITION_BLOCKS
        print(f"{name}: {blocks:.1f} blocks ({blocks / channel.FRAME_BLOCKS:.2f} frames) {since}, "
              f"target {ACQUISITION_BLOCKS} " + ("met" if met else "MISSED"), flush=True)
        return met
    latency = FULL_WIDTH_LATENCY_BLOCKS + extra
    total = blocks + latency
    met = total <= ACQUISITION_BLOCKS
    print(f"{name}: {blocks:.1f} blocks {since}, {total:.1f} blocks ({total / channel.FRAME_BLOCKS:.2f} frames) "
          f"with the full-width latency of {latency} added, target {ACQUISITION_BLOCKS} "
          + ("met" if met else "MISSED"), flush=True)
    return met


def confirmed_rise(events):
    """Number of the model's first frame lock that holds a confirmation, counted from 0, None without one.

    A lock taken at a first detection and withdrawn before its confirmation does not count.
    """
    lock = events["block"]["frame_lock"].astype(bool)
    confirms = np.flatnonzero(events["block"]["frame_event"])
    rises = np.flatnonzero(lock & ~np.concatenate([[False], lock[:-1]]))
    for number, rise in enumerate(rises):
        falls = np.flatnonzero(~lock[rise:])
        end = rise + falls[0] if falls.size else lock.size
        if np.any((confirms >= rise - gen.LOCK_APPLY_BLOCKS - 1) & (confirms < end)):
            return number
    return None


def report_acquisition(lines, plan, out_dir, config, events=None):
    """Blocks from the datapath enable (or the end of loss of signal) to frame and equalizer lock."""
    text = "\n".join(lines)
    matches = ACQUISITION.findall(text)
    if not matches:
        print("acquisition: events.txt lacks the acquisition line")
        return False
    segment, lanes, frame_lock, eq_lock = matches[-1]
    lanes = int(lanes)

    # Time frame lock at the rise of the first lock that the model confirms
    number = confirmed_rise(events) if events is not None else 0
    rises = [int(cycle) for found, kind, cycle in LOCK_EDGE.findall(text) if found == segment and kind == "rise"]
    if number is None:
        print("acquisition: the model confirms no frame lock")
        frame_lock = "never"
    elif number > 0:
        print(f"acquisition: the model withdraws its first {number} frame locks before a confirmation, so frame "
              f"lock is timed at rise {number + 1} of the status port ({len(rises)} seen)", flush=True)
        frame_lock = f"cycle {rises[number]}" if number < len(rises) else "never"
    ok = True
    model = out_dir / "model_lock.txt"
    if model.exists():
        print("model, from ADC sample 0 of the first segment: " + ", ".join(
            line.replace("_", " ") for line in model.read_text().split("\n") if line.strip()) + " (blocks)")
    since = f"from the datapath enable of segment {segment}"
    extra = FULL_WIDTH_DECISION_LOCK_BLOCKS if plan.get("qam16", 1) else 0
    if gen.CASES[plan["case"]].get("ber"):
        # Judge a BER point on locks reached before its count starts, and print the acquisition figures only
        for name, cycle, added in (("frame lock", frame_lock, 0), ("equalizer lock", eq_lock, extra)):
            blocks = to_blocks(cycle, lanes)
            met = blocks is not None and blocks <= gen.BER_COUNT_BLOCK
            lock_line(name, blocks, since, lanes, added)
            print(f"{name}: reached before the count starts at block {gen.BER_COUNT_BLOCK} "
                  + ("met" if met else "MISSED"), flush=True)
            ok &= met
    else:
        ok &= lock_line("frame lock", to_blocks(frame_lock, lanes), since, lanes)
        ok &= lock_line("equalizer lock", to_blocks(eq_lock, lanes), since, lanes, extra)
    if config.los:
        found = LOS.findall(text)
        if not found:
            print("loss of signal: the channel has a stretch but st_los never rose")
            return False
        _, start, end, frame_relock, eq_relock = found[-1]
        start_blocks, end_blocks = to_blocks(start, lanes), to_blocks(end, lanes)
        print(f"loss of signal: st_los from block {start_blocks} to block {end_blocks} of the segment")
        if end_blocks is None:
            print("loss of signal: st_los never fell")
            return False
        since = "after st_los fell"
        for name, field, added in (("frame relock", frame_relock, 0), ("equalizer relock", eq_relock, extra)):
            blocks = to_blocks(field, lanes)
            ok &= lock_line(name, None if blocks is None else blocks - end_blocks, since, lanes, added)
    return ok


def turn_tables(modulation):
    """Symbol codes (bit n of the code is channel bit n) and the code of each symbol turned by k quarter turns."""
    width = channel.bits_per_symbol(modulation)
    codes = np.arange(2 ** width)
    points = channel.map_symbols((codes[:, None] >> np.arange(width)) & 1, modulation)
    turned = np.stack([np.argmin(np.abs(points[:, None] * 1j ** k - points[None, :]), axis=1) for k in range(4)])
    ones = np.array([bin(code).count("1") for code in codes])
    return turned, ones


def polarization_ber(blocks, tx, config):
    """BER of each output (rows X, Y) against each sent polarization (columns X, Y) and the blocks judged.

    Every block is read at the quarter turn of its decided symbols that fits the polarization best, and the
    frame alignment is the one that fits either polarization best.
    """
    starts = frame_starts(blocks)
    if not starts:
        return None
    width = channel.bits_per_symbol(config.modulation)
    turned, ones = turn_tables(config.modulation)
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    decided = np.sum((llrs < 0).astype(np.int64) << np.arange(width), axis=-1)
    sent_codes = np.sum(tx.bits[..., :width].astype(np.int64) << np.arange(width), axis=-1)
    count = len(blocks)
    stream = np.arange(count * channel.BLOCK_SYMBOLS).reshape(count, channel.BLOCK_SYMBOLS)
    best = None
    origin = settled_start(starts)
    for frame_start in np.flatnonzero(tx.frame_index == 0):
        index = stream - origin + frame_start
        valid = (stream >= origin) & (index >= 0) & (index < tx.bits.shape[1])
        index = np.clip(index, 0, tx.bits.shape[1] - 1)
        valid &= tx.payload[index]

        # Judge blocks with enough payload, as the quadrant check does
        judged = valid.sum(axis=1) >= channel.BLOCK_SYMBOLS // 4
        valid &= judged[:, None]
        if not judged.any():
            continue
        bits = np.count_nonzero(valid) * width

        # Count the errors of every block at its best quarter turn
        rates = np.zeros((2, 2))
        for output in range(2):
            symbols = decided[output].reshape(count, -1)
            for pol in range(2):
                sent = sent_codes[pol][index]
                errors = [np.sum(np.where(valid, ones[turned[k][symbols] ^ sent], 0), axis=1) for k in range(4)]
                rates[output, pol] = np.min(errors, axis=0).sum() / bits

        fit = rates.min(axis=1).sum()
        if best is None or fit < best[0]:
            best = (fit, rates, int(np.count_nonzero(judged)))
    return None if best is None else best[1:]


def check_polarizations(blocks, out, config):
    tx = load_channel(out, config)
    measured = polarization_ber(blocks, tx, config)
    if measured is None:
        print("polarizations: no frame start in the LLR stream, or no block with payload after it")
        return False
    rates, judged = measured
    ok = True
    for output in range(2):
        own, other = rates[output, output], rates[output, 1 - output]
        met = bool(own < POLARIZATION_BER_LIMIT and own < other)
        ok &= met
        name, other_name = "XY"[output], "YX"[output]
        verdict = "met" if met else ("MISSED (nearer the other polarization)" if own >= other else "MISSED")
        print(f"polarizations: output {name}, BER {own:.3e} against {name} and {other:.3e} against {other_name} "
              f"over {judged} blocks at their best quarter turn, limit {POLARIZATION_BER_LIMIT} " + verdict,
              flush=True)
    return ok


def read_weights(path):
    """Active weights (256, 2, 2) from the W_DATA reads of the testbench, entries xx xy yx yy."""
    weights = np.zeros((256, 2, 2), dtype=complex)
    seen = np.zeros((4, 256), dtype=bool)
    for line in path.read_text().split("\n"):
        if not line.strip():
            continue
        entry, index, word = line.split()
        entry, index, word = int(entry), int(index), int(word, 16)
        re_part = ((word & 0x3FFF) ^ 0x2000) - 0x2000
        im_part = (((word >> 16) & 0x3FFF) ^ 0x2000) - 0x2000
        weights[index, entry // 2, entry % 2] = (re_part + 1j * im_part) / 4096.0
        seen[entry, index] = True
    if not seen.all():
        raise SystemExit(f"{path.name}: {np.count_nonzero(~seen)} weights missing")
    return weights


def response_error(weights, config, plan):
    """Error of the folded equalizer response against a common 2x2 matrix and delay, dB under its power.

    The equalized response of an output bin is the sum over its fold pair of W(k) Hcd(k) H(k), with H the
    channel generator's true response and Hcd the CD table. The timing loop and the tracker may hold any
    delay and any unitary matrix, so both are fitted before the error is taken. Only output bins whose
    channel power is within 10 dB of the peak count.
    """
    bins = np.fft.fftfreq(256, 1.0 / 256)
    table_re, table_im = gen.cd_bank(config, plan)
    table = (table_re + 1j * table_im) / 4096.0
    combined = weights @ (table[:, None, None] * channel.true_response(config, bins))
    output = np.fft.fftfreq(192, 1.0 / 192).astype(int)
    folded = np.zeros((192, 2, 2), dtype=complex)
    power = np.zeros(192)
    for index, k in enumerate(bins.astype(int)):
        target = int(np.flatnonzero(output == ((k + 96) % 192) - 96)[0])
        folded[target] += combined[index]
        power[target] += np.sum(np.abs(channel.true_response(config, [k])[0]) ** 2)
    usable = power > power.max() / 10
    best = None
    for delay in np.arange(-8.0, 8.0, 0.05):
        phase = np.exp(-2j * np.pi * output * delay / 192)
        aligned = folded[usable] * phase[usable, None, None]
        matrix = aligned.mean(axis=0)
        error = np.mean(np.sum(np.abs(aligned - matrix) ** 2, axis=(1, 2))) / np.sum(np.abs(matrix) ** 2)
        if best is None or error < best[0]:
            best = (error, delay, matrix)
    error, delay, matrix = best
    return 10 * np.log10(error), delay, matrix, int(np.count_nonzero(usable))


def unpack_words(word, count, width):
    value = int(word, 16)
    mask = (1 << width) - 1
    fields = np.array([(value >> (index * width)) & mask for index in range(count)], dtype=np.int64)
    return np.where(fields >> (width - 1), fields - (1 << width), fields)


def read_unit_blocks(path, block_beats, symbols=False):
    """Blocks of rk_mimo's output (eq) and rk_cpr's output (cp) from the unit dump, in the order they left.

    An eq block holds its equalizer lock and tracker matrix, a cp block its frame lock, slip flag and, with
    symbols set, its corrected symbols of X and Y. A block cut short by the end of the run is dropped.
    """
    per_beat = channel.BLOCK_SYMBOLS // block_beats
    eq, cp = [], []
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0] not in ("eq", "cp"):
                continue
            beat = int(parts[2])
            if parts[0] == "eq":
                if beat == 0:
                    words = [unpack_words(parts[index], 4, 14) / 4096.0 for index in (9, 10)]
                    eq.append(dict(tag=int(parts[1]), lock=int(parts[4]), beats=0,
                                   trk=(words[0] + 1j * words[1]).reshape(2, 2)))
                if eq:
                    eq[-1]["beats"] += 1
                continue
            if beat == 0:
                cp.append(dict(tag=int(parts[1]), lock=int(parts[3]), slip=0, beats=0, data=[]))
            if not cp:
                continue
            block = cp[-1]
            block["beats"] += 1
            block["slip"] |= int(parts[6]) != 0
            if symbols:
                block["data"].append([unpack_words(parts[7 + index], per_beat, 12) for index in range(4)])
    eq = [block for block in eq if block["beats"] == block_beats]
    cp = [block for block in cp if block["beats"] == block_beats]
    for block in cp:
        if symbols:
            data = np.concatenate(np.array(block["data"]), axis=1)
            block["symbols"] = np.stack([data[0] + 1j * data[1], data[2] + 1j * data[3]])
        del block["data"]
    return eq, cp


def align_blocks(outputs, sent, first_symbol, search=600, track=3):
    """Channel symbol of the first output symbol of every block, by correlation with the sent symbols.

    The first block is searched over a wide range, and each later block near the one before, because a
    timing stuff moves the stream by a symbol.
    """
    offsets = []
    centre, reach = first_symbol, search
    for number, block in enumerate(outputs):
        best = None
        for start in range(centre - reach, centre + reach + 1):
            if start < 0 or start + channel.BLOCK_SYMBOLS > sent.shape[1]:
                continue
            window = sent[:, start:start + channel.BLOCK_SYMBOLS]
            score = np.sum(np.abs(np.conj(window) @ block.T))
            if best is None or score > best[0]:
                best = (score, start)
        if best is None:
            return None
        offsets.append(best[1])
        centre, reach = best[1] + channel.BLOCK_SYMBOLS, track
    return offsets


def output_response(outputs, sent, offsets):
    """Intersymbol interference of the end-to-end response, dB of every tap but the main one under the main tap.

    A symbol-spaced 2 x 2 response over the lags -RESPONSE_TAPS to +RESPONSE_TAPS is fitted by least squares
    from the sent symbols to the output blocks. Each block and output is first turned by the quarter turn that
    brings it to the first block, so that a carrier slip does not enter the fit.
    """
    lags = np.arange(-RESPONSE_TAPS, RESPONSE_TAPS + 1)
    reference = None
    rows, targets = [], []
    for block, start in zip(outputs, offsets):
        index = start + np.arange(channel.BLOCK_SYMBOLS)
        if index[0] - RESPONSE_TAPS < 0 or index[-1] + RESPONSE_TAPS >= sent.shape[1]:
            continue
        main = np.conj(sent[:, index]) @ block.T
        phase = np.angle(np.array([main[np.argmax(np.abs(main[:, pol])), pol] for pol in range(2)]))
        if reference is None:
            reference = phase
        turns = np.round((phase - reference) / (np.pi / 2))
        rows.append(np.concatenate([sent[:, index - lag].T for lag in lags], axis=1))
        targets.append(block.T * np.exp(-0.5j * np.pi * turns))
    if not rows:
        return None
    system, wanted = np.concatenate(rows), np.concatenate(targets)
    taps = np.linalg.lstsq(system, wanted, rcond=None)[0]
    power = np.sum(np.abs(taps.reshape(lags.size, 2, 2)) ** 2, axis=(1, 2))
    main = int(np.argmax(power))

    # Remove the power that the noise leaves on the fitted taps, which grows with the number of lags
    noise = np.mean(np.abs(wanted - system @ taps) ** 2, axis=0).sum()
    spread = np.real(np.diag(np.linalg.inv(system.conj().T @ system))).reshape(lags.size, 2)
    bias = noise * (spread.sum() - spread[main].sum())
    return 10 * np.log10(max(power.sum() - power[main] - bias, 1e-12) / power[main]), int(lags[main])


def check_response(out, config, plan, lines, block_beats):
    """End-to-end response at rk_cpr's output with the weights frozen for their read, against the bound."""
    limit = re.search(r"compare limit segment \d+ block (\d+)", "\n".join(lines))
    path = out / "units.txt"
    if limit is None or not path.exists():
        print("response: events.txt lacks the compare limit or units.txt is missing")
        return False

    # Corrected blocks while the weights stay frozen
    begin = int(limit.group(1)) + RESPONSE_SETTLE_BLOCKS
    _, cp = read_unit_blocks(path, block_beats, symbols=True)
    outputs = [block["symbols"] for block in cp[begin:begin + RESPONSE_BLOCKS]]
    if len(outputs) < RESPONSE_BLOCKS:
        print(f"response: {len(outputs)} rk_cpr blocks from block {begin} in units.txt, "
              f"{RESPONSE_BLOCKS} needed")
        return False
    sent, _, _, _ = channel.transmit(config, np.random.default_rng(config.seed))
    offsets = align_blocks(outputs, sent, begin * channel.BLOCK_SYMBOLS - gen.LLR_DELAY)
    fitted = None if offsets is None else output_response(outputs, sent, offsets)
    if fitted is None:
        print("response: the rk_cpr blocks could not be aligned with the sent symbols")
        return False
    error_db, lag = fitted
    ok = error_db < RESPONSE_BOUND_DB
    print(f"response at {config.freq_offset / 1e9:g} GHz: intersymbol interference {error_db:.1f} dB at rk_cpr's "
          f"output over blocks {begin} to {begin + len(outputs) - 1}, main tap at lag {lag}, "
          f"{offsets[-1] - offsets[0] - (len(outputs) - 1) * channel.BLOCK_SYMBOLS:+d} symbols of drift, bound "
          f"{RESPONSE_BOUND_DB} dB " + ("met" if ok else "MISSED"), flush=True)

    # The weights alone, printed only
    weights = out / "weights.txt"
    if weights.exists():
        weight_db, delay, _, count = response_error(read_weights(weights), config, plan)
        print(f"response of the weights against the channel at the generator's time origin: {weight_db:.1f} dB over "
              f"{count} output bins after a delay of {delay:.2f} symbols, printed only because it leaves out the "
              f"timing phase of rk_tr", flush=True)
    return ok


def config_switches(plan):
    return gen.CASES[plan["case"]].get("channel", {}).get("switch_symbol") is not None


def hardware_llrs(blocks, qam16):
    llr_x = np.concatenate([block["llr_x"] for block in blocks])
    llr_y = np.concatenate([block["llr_y"] for block in blocks])
    width = 4 if qam16 else 2
    return np.stack([llr_x[:, :width], llr_y[:, :width]])


def hardware_ber(blocks, tx, config, begin=0):
    """Payload BER of the LLR stream from output block begin, aligned on its first frame start.

    None when the stream has no frame start, or none before block begin when begin is given.
    """
    starts = [index * 120 + block["sof_pos"] for index, block in enumerate(blocks) if block["sof"]]
    if not starts or (begin and starts[0] >= begin * channel.BLOCK_SYMBOLS):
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
        valid = (stream >= max(starts[0], begin * channel.BLOCK_SYMBOLS)) & (index >= 0) & (index < tx.bits.shape[1])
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


def load_channel(out, config):
    data = np.load(out / "channel.npz")
    return channel.ChannelOutput(config=config, adc=data["adc"], field=None, symbols=None, bits=data["bits"],
                                 payload=data["payload"], frame_index=data["frame_index"], scale=1.0, clipped=0)


class MatchedSwap:
    """Firmware step of the BER points in the floating-point chain.

    FREQ is read on the first block with frame lock, and the moved table is swapped in on the tag of the
    block where the hardware swapped.
    """

    def __init__(self, config, plan, swap_block):
        self.config = config
        self.plan = plan
        self.swap_block = swap_block
        self.block = 0
        self.read_block = None
        self.word = None

    def __call__(self, chain, tag, status):
        if self.word is None and status["frame_lock"]:
            if self.block >= self.swap_block:
                raise SystemExit(f"float model: frame lock at block {self.block}, after the swap at block "
                                 f"{self.swap_block}")
            self.read_block = self.block
            self.word = chain.freq_register
            chain.swap_cd(gen.matched_table(self.config, self.plan, self.word), tag + self.swap_block - self.block)
        self.block += 1


def swap_block(commands):
    """Block of the last CD swap that the testbench logged, or None."""
    blocks = [int(match.group(4)) for match in commands if match.group(1) == "cd_swap"]
    return blocks[-1] if blocks else None


def float_ber(tx, plan, config, blocks=None, begin=0, swapped=None):
    """Payload BER of the floating-point model on the same ADC codes, counted as for the hardware.

    With the matched-filter swap in the plan, swapped is the block of the hardware's swap.
    """
    table = gen.cd_bank(config, plan)
    cfg = {"mode_qam16": plan["qam16"], "noise_scale_value": plan["noise_scale"]}
    cfg.update(gen.target_registers(plan))
    firmware = None
    if plan["flow"] == gen.FLOW_MATCHED_SWAP:
        if swapped is None:
            raise SystemExit("float model: the plan holds the matched-filter swap but the run logged no CD swap")
        firmware = MatchedSwap(config, plan, swapped)
    records = rk_float.Chain(table, cfg, firmware=firmware).run(*tx.adc)
    if firmware is not None:
        print(f"float model: FREQ read at block {firmware.read_block} gives {firmware.word}, swap at block "
              f"{swapped}", flush=True)
    return hardware_ber(records["llr"][:blocks], tx, config, begin)


def report_ber(out, blocks, plan, config):
    tx = load_channel(out, config)
    theory = float(rk_ber.theory(config.modulation, config.esn0_db))
    print(f"theory {config.modulation} at Es/N0 {config.esn0_db} dB: BER {theory:.3e}", flush=True)

    # Count from the confirming frame start and the slip delay line after it, because the pilots correct the
    # quarter turn only under the confirmed lock
    starts = frame_starts(blocks)
    begin = starts[1] // channel.BLOCK_SYMBOLS + SLIP_LINE_BLOCKS if len(starts) > 1 else 0
    print(f"BER counted from block {begin}", flush=True)

    # Floating-point model of the same algorithms, and the idealized receiver
    reference = float_ber(tx, plan, config, begin=begin)
    float_rate = reference[0] / reference[1] if reference else float("nan")
    if reference:
        print(f"float model: BER {float_rate:.3e} ({reference[0]:g}/{reference[1]}), penalty "
              f"{rk_ber.penalty_db(config.modulation, float_rate, config.esn0_db):.2f} dB against theory", flush=True)
    else:
        print("float model: no frame start, BER not measured", flush=True)
    ideal = rk_ideal.receive(tx.adc, config)
    errors, total = rk_ideal.payload_ber(ideal, tx, skip=2 * channel.FRAME_SYMBOLS)
    print(f"idealized receiver: BER {errors / total:.3e} ({errors}/{total})", flush=True)

    measured = hardware_ber(blocks, tx, config, begin)
    if measured is None:
        print("hardware: no frame start in the LLR stream, BER not measured")
        return None
    errors, total = measured
    ber = errors / total if total else float("nan")
    penalty = rk_ber.penalty_db(config.modulation, ber, config.esn0_db)
    float_penalty = rk_ber.penalty_db(config.modulation, float_rate, config.esn0_db)
    print(f"hardware: BER {ber:.3e} ({errors:g}/{total}), penalty {penalty:.2f} dB against theory, "
          f"{penalty - float_penalty:.2f} dB against the float model")
    return errors, total


# Segments of each case: a reset in the run starts a second one
SEGMENTS = {"rst_mid": 2, "dprst_mid": 2, "dprst_wide": 2, "pdl_dprst": 2, "dprst_detect": 2}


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

    # CNT_BLOCK counts a block at its beat 0, but its stuff or slip pulses with a later beat, so a stop
    # inside the last counted block may leave that block's move uncounted
    last_stuff, last_slip = status[blocks - 1][:2] if blocks else (0, 0)
    allowed = {(stuff, slip), (stuff - last_stuff, slip - last_slip)}
    same = (counted["stuff"], counted["tr_slip"]) in allowed
    note = "" if (last_stuff, last_slip) == (0, 0) else f", {stuff - last_stuff} and {slip - last_slip} without the " \
        f"move of the last counted block"
    print(f"counters over {blocks} blocks: stuff {counted['stuff']} (model {stuff}), "
          f"tr_slip {counted['tr_slip']} (model {slip}{note})" + ("" if same else " DIFFER"), flush=True)
    return same


# Counters and the model events they count, per block and per rk_ingest group
BLOCK_COUNTERS = {"cycle_slip": "cycle_slip", "cd_swap": "cd_swap_done", "mimo_swap": "mimo_swap_done",
                  "frame": "frame_event", "frame_miss": "frame_miss_event", "update": "update_event",
                  "frame_loss": "frame_loss_event", "tr_repeat": "tr_repeat_event"}
GROUP_COUNTERS = {"clip_xi": "clip_xi", "clip_xq": "clip_xq", "clip_yi": "clip_yi", "clip_yq": "clip_yq",
                  "los": "los_event"}
# STATUS bits set by a model event (bit, stream, event), the locks and clip status on their rising edge
STATUS_EVENTS = ((0, "block", "frame_lock"), (1, "block", "eq_lock"), (2, "block", "cycle_slip"),
                 (3, "group", "clip_status"), (4, "group", "los_event"), (5, "block", "ovf_event"),
                 (7, "block", "frame_loss_event"))
# Cycles between the last ADC beat that rk_ingest takes and the datapath stop that the testbench notes
STOP_CYCLES = 64


def read_model_events(lines):
    """Block and group event columns from model_events.txt or gen.event_lines."""
    names = {}
    rows = {"block": [], "group": []}
    for line in lines:
        fields = line.split()
        if not fields:
            continue
        if fields[0] in rows:
            names[fields[0]] = fields[1:]
        elif fields[0] in ("b", "g"):
            rows["block" if fields[0] == "b" else "group"].append([int(value) for value in fields[1:]])
        else:
            raise SystemExit(f"model events: unparsed line {line[:60]}")
    out = {}
    for kind, table in rows.items():
        if kind not in names:
            raise SystemExit(f"model events: no {kind} header")
        columns = np.array(table, dtype=np.int64).reshape(-1, len(names[kind]))
        out[kind] = {name: columns[:, index] for index, name in enumerate(names[kind])}
    return out


def possible_counts(events, low, high):
    """Event counts over the first n entries, for every n from low to high."""
    sums = np.concatenate([[0], np.cumsum(events)])
    return sorted(set(sums[low:high + 1].tolist()))


def compare_events(lines, events, llr_blocks, lanes, sticky, limit=None):
    """Event counters (and, on one segment, the sticky STATUS bits) against the model at the datapath stop.

    The stop catches blocks inside the pipeline, so a counter may hold the events of any number of blocks
    from those that left as LLRs to those that left rk_tr, and of groups up to those taken before the stop.
    After a compare limit the model no longer follows the blocks, so the model's count at the limit is only
    a lower bound for the block events.
    """
    text = "\n".join(lines)
    counted = {name: int(value) for name, value in re.findall(r"counter (\w+) (\d+)", text)}
    starts = re.findall(r"segment \d+ dp_start cycle (\d+)", text)
    stop = re.search(r"datapath stopped cycle (\d+)", text)
    status = re.findall(r"^status ([0-9a-f]+)$", text, re.MULTILINE)
    port = re.search(r"status port: (\d+) slips", text)
    needed = set(BLOCK_COUNTERS) | set(GROUP_COUNTERS) | {"block", "eq_loss"}
    if not needed <= set(counted) or not starts or stop is None or not status or port is None:
        print(f"event counters not compared: events.txt lacks {sorted(needed - set(counted))} or the "
              f"dp_start, stop, STATUS or status port lines")
        return False
    blocks, groups = dict(events["block"]), events["group"]

    # The model loads the CD bank with a swap at tag 0 of every segment, but after a soft reset the hardware
    # keeps its bank and makes no swap
    if "counters cleared" in text:
        blocks["cd_swap_done"] = np.concatenate([[0], blocks["cd_swap_done"][1:]])
    block_range = (llr_blocks, min(counted["block"], len(blocks["cycle_slip"])))
    if limit is not None:
        block_range = (limit, limit)
    fed = (int(stop.group(1)) - int(starts[-1])) * lanes // 160
    group_range = (max(0, fed - STOP_CYCLES * lanes // 160 - 2), min(fed, len(groups["los_event"])))
    table = [(name, counted[name], possible_counts(blocks[event], *block_range))
             for name, event in BLOCK_COUNTERS.items()]

    # The datapath stop drops an equalizer lock that is still held, and that falling edge counts as well
    eq_lock = blocks["eq_lock"]
    falls = np.cumsum(np.concatenate([[0, 0], (eq_lock[:-1] == 1) & (eq_lock[1:] == 0)]))
    held = np.concatenate([[0], eq_lock])
    # A DP-16QAM lock judged on the last LLR block reaches the status port cycles after that block leaves
    # rk_demap, so the stop can come between them
    first = max(block_range[0] - 1, 0)
    losses = sorted(set((falls + (held if limit is None else 0))[first:block_range[1] + 1].tolist()))
    table.append(("eq_loss", counted["eq_loss"], losses))
    table.append(("st_slip", int(port.group(1)), possible_counts(blocks["cycle_slip"], *block_range)))
    table += [(name, counted[name], possible_counts(groups[event], *group_range))
              for name, event in GROUP_COUNTERS.items()]
    ok = True
    for name, seen, possible in table:
        bound = limit is not None and name not in GROUP_COUNTERS
        same = seen >= possible[0] if bound else seen in possible
        ok &= same
        print(f"counter {name}: {seen} (model " + ("at least " if bound else "") + f"{possible[0]}"
              + (f" to {possible[-1]})" if len(possible) > 1 else ")") + ("" if same else " DIFFER"))
    print(f"event counters over blocks {block_range[0]} to {block_range[1]} and groups {group_range[0]} to "
          f"{group_range[1]} of the model", flush=True)
    if not sticky:
        print("STATUS bits not compared: a datapath reset keeps them from the earlier segment")
        return ok

    value = int(status[-1], 16)
    for bit, kind, event in STATUS_EVENTS:
        low, high = block_range if kind == "block" else group_range
        stream = (blocks if kind == "block" else groups)[event]
        possible = sorted({int(np.any(stream[:count])) for count in (low, high)})
        if kind == "block" and limit is not None and possible == [0]:
            possible = [0, 1]
        seen = (value >> bit) & 1
        same = seen in possible
        ok &= same
        print(f"STATUS bit {bit} ({event}): {seen} (model {' or '.join(str(v) for v in possible)})"
              + ("" if same else " DIFFER"))
    return ok


# Timing recovery holds delta at 0 until the preset of the reset TR_CFG.ACQ_LOG2 takes effect (doc/tr.rst)
PRESET_BLOCKS = 2 ** 5 + 50
# STATUS bits
STATUS_ELASTIC_OVF = 5


def frame_alignment(llrs, start, tx):
    """Channel symbol of the training that starts at LLR symbol start, chosen by the lowest BER of its frame."""
    width = llrs.shape[2]
    stream = np.arange(start, min(start + channel.FRAME_SYMBOLS, llrs.shape[1]))
    best = None
    for frame_start in np.flatnonzero(tx.frame_index == 0):
        index = stream - start + frame_start
        valid = (index < tx.bits.shape[1]) & tx.payload[np.clip(index, 0, tx.payload.size - 1)]
        if not valid.any():
            continue
        wrong = np.mean(tx.bits[:, index[valid], :width].astype(bool) != (llrs[:, stream[valid]] < 0))
        if best is None or wrong < best[0]:
            best = (wrong, int(frame_start))
    return None if best is None else best[1]


def frame_starts(blocks):
    return [index * channel.BLOCK_SYMBOLS + int(block["sof_pos"]) for index, block in enumerate(blocks)
            if block["sof"]]


def settled_start(starts):
    """First frame start of the last run of starts on one alignment.

    Frame lock is taken at the first detection, so a false detection puts frame starts on another alignment
    until its confirmation fails, and those starts must not align the stream with the channel.
    """
    first = 0
    for index in range(1, len(starts)):
        if (starts[index] - starts[index - 1]) % channel.FRAME_SYMBOLS:
            first = index
    return starts[first]


def check_accounting(lines, blocks, out, config):
    """Dropped samples, and the LLR symbol count against the symbols that the channel sent."""
    text = "\n".join(lines)
    counted = {name: int(value) for name, value in re.findall(r"counter (\w+) (\d+)", text)}
    status = [int(value, 16) for value in re.findall(r"^status ([0-9a-f]+)$", text, re.MULTILINE)]
    if not {"block", "stuff", "tr_slip", "ovf"} <= set(counted) or not status:
        print("accounting: events.txt lacks the counter or STATUS reads")
        return False
    ok = True

    # Overflow counter and sticky bit
    overflow = (status[-1] >> STATUS_ELASTIC_OVF) & 1
    same = counted["ovf"] == 0 and overflow == 0
    ok &= same
    print(f"accounting: CNT_OVF {counted['ovf']}, STATUS.ELASTIC_OVF {overflow}" + ("" if same else " DIFFER"),
          flush=True)

    # Samples consumed by the rk_tr blocks against the symbols that the channel sent in them
    line_baud = config.baud * (1 + config.ppm * 1e-6)
    slow = 1 - line_baud * 4 / 3 / config.adc_rate
    count = counted["block"]
    consumed = 160 * count + counted["stuff"] - counted["tr_slip"]
    sent = consumed * line_baud / config.adc_rate
    made = channel.BLOCK_SYMBOLS * count
    bound = 0.75 * 160 * abs(slow) * PRESET_BLOCKS + 2
    same = abs(made - sent) <= bound
    ok &= same
    print(f"accounting: {count} blocks out of timing recovery consumed {consumed} samples, which carry "
          f"{sent:.1f} symbols of the line ({config.ppm:+g} ppm, symbol clock {slow * 1e6:.1f} ppm slower than "
          f"delta 0), against {made} symbols made, {made - sent:+.1f} (bound {bound:.1f})"
          + ("" if same else " OUTSIDE"), flush=True)

    # One frame start per frame from the first to the end, on one alignment with the channel
    starts = frame_starts(blocks)
    if not starts:
        print("accounting: no frame start in the LLR stream")
        return False
    total = len(blocks) * channel.BLOCK_SYMBOLS
    gaps = np.diff(starts)
    regular = bool(np.all(gaps == channel.FRAME_SYMBOLS)) and total - starts[-1] <= channel.FRAME_SYMBOLS
    ok &= regular
    print(f"accounting: {len(starts)} frame starts from LLR symbol {starts[0]}, "
          + ("each one frame after the one before" if regular else
             f"gaps {sorted(set(gaps.tolist()))} and {total - starts[-1]} symbols after the last, NOT one frame"),
          flush=True)
    tx = load_channel(out, config)
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    first = frame_alignment(llrs, starts[0], tx)
    if first is None:
        print("accounting: no channel frame matches the first frame start")
        return False
    width = llrs.shape[2]
    worst = 0.0
    for begin in starts:
        stream = np.arange(begin, min(begin + channel.FRAME_SYMBOLS, total))
        index = stream - starts[0] + first
        valid = (index < tx.bits.shape[1]) & tx.payload[np.clip(index, 0, tx.payload.size - 1)]
        wrong = np.mean(tx.bits[:, index[valid], :width].astype(bool) != (llrs[:, stream[valid]] < 0))
        worst = max(worst, float(wrong))
    span = total - starts[0]
    same = worst < POLARIZATION_BER_LIMIT
    ok &= same
    print(f"accounting: {span} LLR symbols per polarization from the first frame start to the end of the stream "
          f"on channel symbols {first} to {first + span - 1}, worst frame BER {worst:.3e} (limit "
          f"{POLARIZATION_BER_LIMIT})" + ("" if same else " MISSED, the stream left its alignment"), flush=True)
    return ok


def quadrants(symbols, sent, valid):
    """Quarter turns from the sent symbol to the received one, per block, or -1 where too few symbols count."""
    turns = np.stack([np.sum(np.where(valid, (symbols * np.conj(sent * 1j ** k)).real, 0.0), axis=-1)
                      for k in range(4)])
    out = np.argmax(turns, axis=0)
    return np.where(valid.sum(axis=-1) >= channel.BLOCK_SYMBOLS // 4, out, -1)


def count_changes(sequence):
    known = sequence[sequence >= 0]
    return int(np.count_nonzero(np.diff(known) != 0))


def check_slips(lines, blocks, out, config, model_tr):
    """Carrier slips per 10^6 symbols from the phase of the model against the symbols sent, and from st_slip.

    The span starts at the first block with CPR lock in the model, because until the frequency word of the
    confirmed frame takes effect the carrier turns through every quadrant.
    """
    text = "\n".join(lines)
    port = re.search(r"status port: (\d+) slips", text)
    counted = re.search(r"counter block (\d+)", text)
    path = out / "model_cpr.npz"
    if port is None or counted is None or not path.exists() or not (out / "model_mon.txt").exists():
        print("slips: events.txt lacks the status port or CNT_BLOCK line, or model_cpr.npz or model_mon.txt "
              "is missing")
        return False

    # st_slip against the model, which decides a slip some blocks before its block leaves as LLRs
    seen = int(port.group(1))
    sums = np.cumsum([0] + [entry[2] for entry in model_tr])
    low, high = len(blocks), min(int(counted.group(1)), len(model_tr))
    possible = sorted(set(sums[low:high + 1].tolist()))
    ok = seen in possible
    print(f"slips: st_slip pulsed {seen} times (model " +
          (f"{possible[0]} to {possible[-1]}" if possible else "none") + f" over blocks {low} to {high})"
          + ("" if ok else " DIFFER"), flush=True)

    starts = frame_starts(blocks)
    locked = [index for index, row in enumerate(model_monitor(out / "model_mon.txt")[:len(blocks)]) if row["lock"]]
    if not starts or not locked:
        print("slips: rate not measured, because the LLR stream has no frame start or the model no CPR lock")
        return False

    # Quarter turns of the model's corrected symbols against the sent ones, before and after the pilot correction
    tx = load_channel(out, config)
    first = frame_alignment(hardware_llrs(blocks, config.modulation == "16qam"), starts[0], tx)
    model = np.load(path)
    symbols = model["symbols"][:len(blocks)]
    begin = locked[0]
    stream = np.arange(len(blocks) * channel.BLOCK_SYMBOLS).reshape(len(blocks), channel.BLOCK_SYMBOLS)
    index = stream - starts[0] + first
    valid = (stream >= begin * channel.BLOCK_SYMBOLS) & (index >= 0) & (index < tx.bits.shape[1])
    index = np.clip(index, 0, tx.bits.shape[1] - 1)
    valid &= tx.payload[index]
    width = channel.bits_per_symbol(config.modulation)
    span = (len(blocks) - begin) * channel.BLOCK_SYMBOLS
    window = slice(begin, len(blocks))
    true_slips = 0
    counter_slips = int(sums[len(blocks)] - sums[begin])
    for pol in range(2):
        sent = channel.map_symbols(tx.bits[pol][index, :width], config.modulation)
        after = quadrants(symbols[:, pol], sent, valid)
        before = np.where(after >= 0, (after + model["offsets"][:len(blocks), pol]
                                       + model["turns"][:len(blocks), pol]) % 4, -1)
        slips = count_changes(before[window])
        known = after[window][after[window] >= 0]
        wrong = int(np.count_nonzero(known != np.bincount(known, minlength=4).argmax())) if known.size else 0
        true_slips += slips
        print(f"slips: polarization {'XY'[pol]} {slips} quarter turns of the carrier estimate against the sent "
              f"symbols, {wrong} output blocks off the main quarter turn after the pilot correction", flush=True)
    rate = 1e6 / (2 * span)
    print(f"slips from block {begin} (first CPR lock in the model) to block {len(blocks)}, {span} symbols per "
          f"polarization: {true_slips * rate:.1f} per 10^6 symbols of both polarizations from the phase against "
          f"the sent symbols, {counter_slips * rate:.1f} from the slip decisions that the model counts "
          f"({true_slips} and {counter_slips} slips)", flush=True)
    return ok


def block_errors(blocks, tx, config):
    """Bit errors (a zero LLR counts half) and payload bits of every output block, aligned on the first frame
    start. None when the stream has no frame start."""
    starts = frame_starts(blocks)
    if not starts:
        return None
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    first = frame_alignment(llrs, starts[0], tx)
    width = llrs.shape[2]
    count = len(blocks)
    stream = np.arange(count * channel.BLOCK_SYMBOLS)
    index = stream - starts[0] + first
    valid = (stream >= starts[0]) & (index >= 0) & (index < tx.bits.shape[1])
    valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
    sent = tx.bits[:, np.clip(index, 0, tx.bits.shape[1] - 1), :width].astype(bool)
    zero = llrs == 0
    wrong = ((sent != (llrs < 0)) & ~zero) + 0.5 * zero
    errors = np.sum(np.where(valid[None, :, None], wrong, 0.0), axis=(0, 2)).reshape(count, -1).sum(axis=1)
    bits = (2 * width * valid).reshape(count, -1).sum(axis=1)
    return errors, bits


def tracker_text(matrix):
    gains = np.linalg.svd(matrix, compute_uv=False)
    turn = np.degrees(np.arctan2(np.abs(matrix[0, 1]), np.abs(matrix[0, 0])))
    return f"tracker gains {gains[0]:.3f} and {gains[1]:.3f}, turn {turn:.1f} deg"


def check_long_run(blocks, out, config, entry, block_beats):
    """BER of every window of a long run against the BER over the span of its BER point.

    The reference counts blocks BER_COUNT_BLOCK to reference_blocks, and each window of SLIP_WINDOW_BLOCKS from
    BER_COUNT_BLOCK on must stay within SLIP_BER_FACTOR times it. Frame and equalizer lock, slips and the tracker
    matrix come from the unit dump, and CPR lock from the model's monitor, because rk_ctl is not read here.
    """
    path = out / "units.txt"
    if not path.exists() or not (out / "model_mon.txt").exists():
        print("long run: units.txt or model_mon.txt is missing")
        return False
    counted = block_errors(blocks, load_channel(out, config), config)
    if counted is None:
        print("long run: no frame start in the LLR stream")
        return False
    errors, bits = counted
    eq, cp = read_unit_blocks(path, block_beats)
    cpr_lock = [row["lock"] for row in model_monitor(out / "model_mon.txt")]
    begin, reference_end = gen.BER_COUNT_BLOCK, entry["reference_blocks"]
    if min(len(eq), len(cp)) < len(blocks):
        print(f"long run: units.txt holds {len(eq)} rk_mimo and {len(cp)} rk_cpr blocks, {len(blocks)} needed")
        return False

    # Reference BER over the span of the BER point
    reference_bits = bits[begin:reference_end].sum()
    if reference_bits == 0:
        print("long run: no payload in the reference span")
        return False
    reference = errors[begin:reference_end].sum() / reference_bits
    limit = gen.SLIP_BER_FACTOR * reference
    print(f"long run: reference BER {reference:.3e} over blocks {begin} to {reference_end - 1}, theory "
          f"{float(rk_ber.theory(config.modulation, config.esn0_db)):.3e}, window limit {limit:.3e} "
          f"({gen.SLIP_BER_FACTOR:g} times)", flush=True)

    # Every window after the count starts
    ok = True
    for start in range(begin, len(blocks), gen.SLIP_WINDOW_BLOCKS):
        end = min(start + gen.SLIP_WINDOW_BLOCKS, len(blocks))
        span = range(start, end)
        window_bits = bits[start:end].sum()
        rate = errors[start:end].sum() / window_bits if window_bits else float("nan")
        held = window_bits > 0 and rate <= limit
        ok &= bool(held)
        locks = (f"frame lock {sum(cp[index]['lock'] for index in span)}, equalizer lock "
                 f"{sum(eq[index]['lock'] for index in span)}, CPR lock (model) "
                 f"{sum(cpr_lock[index] for index in span if index < len(cpr_lock))} of {len(span)} blocks")
        print(f"long run: blocks {start} to {end - 1}, BER {rate:.3e}, {locks}, "
              f"{sum(cp[index]['slip'] for index in span)} slips, {tracker_text(eq[end - 1]['trk'])}"
              + ("" if held else " EXCEEDS the limit"), flush=True)
    print(f"long run: every window within {gen.SLIP_BER_FACTOR:g} times the reference BER "
          + ("met" if ok else "MISSED"), flush=True)
    return ok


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
            cd_bad += int(fields[3], 16) != int(banks[bank][index], 16)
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


def first_block(flags, start=0):
    hits = np.flatnonzero(np.asarray(flags[start:]) != 0)
    return None if hits.size == 0 else int(hits[0]) + start


def noise_windows(out):
    """(last block, MON_NOISE_X + MON_NOISE_Y) of every noise window that the model closed."""
    windows = []
    count = 0
    for index, row in enumerate(model_monitor(out / "model_mon.txt")):
        done = row["registers"]["MON_WIN"] & 0xFFFF
        if done != count:
            count = done
            windows.append((index, row["registers"]["MON_NOISE_X"] + row["registers"]["MON_NOISE_Y"]))
    return windows


def check_hest_swap(out, events, swap=None):
    """Equalizer lock held through the training-derived swap, and no more error power after it than before.

    Lock and error power are those of the model, which the hardware follows in every LLR and counter. The swap
    is that of the last estimate unless the caller names one.
    """
    path = out / "model_hest.npz"
    if not path.exists() or not (out / "model_mon.txt").exists():
        print("training swap: model_hest.npz or model_mon.txt is missing")
        return False
    if swap is None:
        swap = int(np.load(path)["swap_block"])
    if swap < 0:
        print("training swap: the model made no training-derived swap in the run")
        return False
    eq_lock = events["block"]["eq_lock"]
    held = bool(eq_lock[swap - 1]) and bool(np.all(eq_lock[swap:] == 1))
    fall = first_block(eq_lock[swap:] == 0)
    print(f"training swap at block {swap}: equalizer lock " + ("held from the block before it to the end of the run"
          if held else ("not held before it" if not eq_lock[swap - 1] else f"lost {fall} blocks after it")),
          flush=True)
    windows = noise_windows(out)
    before = [power for end, power in windows if end < swap]
    after = [power for end, power in windows if end - 63 >= swap]
    if not before or not after:
        print(f"training swap: no whole noise window on {'both sides' if not before and not after else 'one side'}")
        return False
    lower = after[0] <= before[-1]
    print(f"training swap: decision error power {before[-1]} in the last window before it and {after[0]} in the "
          f"first window after it (MON_NOISE_X + MON_NOISE_Y of the model), " + ("no higher" if lower else "HIGHER"),
          flush=True)
    return held and lower


# Windows of the swap judgment in LLR blocks, the windows before it that set the reference, and the Poisson
# bound on the error count of a window after it
SWAP_WINDOW = 64
SWAP_REFERENCE_WINDOWS = 2
SWAP_SIGMA = 3.0
SWAP_POWER_MARGIN = 1.03


def check_swap_windows(lines, blocks, out, config, events, entry):
    """BER, error power and locks from the write block of the first training-derived estimate to the end of the run.

    The estimate is either swapped in or refused, and a refusal can come at any block from its report to its
    write block, so the judgment starts at the write block r + P_H - 8 of the estimate in every case. From that
    block on, every window must stay within SWAP_SIGMA Poisson deviations (plus SWAP_SIGMA errors) of the BER of
    the reference windows before it, on each output, and every noise window may exceed the last one before it by
    SWAP_POWER_MARGIN, the spread of a 64-block estimate. Frame and equalizer lock of the model, which the hardware
    follows in every counter, must hold from the block before it to the end of the compared run, and
    CNT_SWAP_TRAIN must count the swaps that the model took in that run.
    """
    path = out / "model_hest.npz"
    if not path.exists():
        print("swap windows: model_hest.npz is missing")
        return False
    model = np.load(path)
    end = len(blocks) + int(model["llr_delay"])
    swaps = [int(block) for block in model["all_swaps"] if 0 <= block < end] if "all_swaps" in model else []
    refused = [int(block) for block in model["refused"]] if "refused" in model else []
    training = first_estimate(events)
    if training is None:
        print("swap windows: the model started no training-derived estimate")
        return False
    swap = training + hest.EP_HEST - 8
    taken = len(swaps)
    if swaps:
        print(f"swap windows: estimate of training block {training}, write block {swap}, training-derived swap "
              f"TAKEN at block {swaps[0]}" + (f", then at {swaps[1:]}" if swaps[1:] else ""), flush=True)
    else:
        print(f"swap windows: estimate of training block {training}, write block {swap}, no training-derived swap "
              f"taken, estimates refused at blocks {refused} (model)", flush=True)
    llr_swap = swap - int(model["llr_delay"])
    tx = load_channel(out, config)
    ok = True

    # Count the BER of every window
    first = llr_swap - SWAP_REFERENCE_WINDOWS * SWAP_WINDOW
    if first < 0:
        print(f"swap windows: block {swap} (LLR block {llr_swap}) leaves no reference windows")
        return False
    rates = []
    for begin in range(first, len(blocks) - SWAP_WINDOW + 1, SWAP_WINDOW):
        rate = span_ber(blocks, tx, config, begin, begin + SWAP_WINDOW)
        rates.append((begin, rate))
        text = "no payload" if rate is None else f"{rate[0]:.2e} {rate[1]:.2e}"
        print(f"swap windows: LLR blocks {begin} to {begin + SWAP_WINDOW - 1}, BER X Y {text}", flush=True)
    reference = [rate for begin, rate in rates if begin < llr_swap]
    after = [(begin, rate) for begin, rate in rates if begin >= llr_swap]
    if any(rate is None for rate in reference) or not after:
        print("swap windows: a reference window holds no payload, or no window follows the block")
        return False

    # Judge each window after the block against the reference
    bits = SWAP_WINDOW * channel.BLOCK_SYMBOLS * channel.bits_per_symbol(config.modulation)
    base = np.mean(reference, axis=0)
    expected = base * bits
    limit = (expected + SWAP_SIGMA * np.sqrt(expected) + SWAP_SIGMA) / bits
    worse = [begin for begin, rate in after if rate is None or np.any(rate > limit)]
    ok &= not worse
    print(f"swap windows: block {swap} (LLR block {llr_swap}), reference BER X Y {base[0]:.2e} "
          f"{base[1]:.2e}, limit {limit[0]:.2e} {limit[1]:.2e}, " +
          (f"{len(worse)} of {len(after)} windows after it ABOVE, the first from LLR block {worse[0]}" if worse
           else f"all {len(after)} windows after it within"), flush=True)

    # Compare every noise window after the block with the last one before it
    windows = noise_windows(out)
    before = [power for end, power in windows if end < swap]
    later = [power for end, power in windows if end - 63 >= swap]
    if not before or not later:
        print("swap windows: no whole noise window on one side of the block")
        return False
    ratios = [power / before[-1] for power in later]
    high = [ratio for ratio in ratios if ratio > SWAP_POWER_MARGIN]
    ok &= not high
    print(f"swap windows: decision error power {before[-1]} before the block and {later[0]} to {later[-1]} in the "
          f"{len(later)} windows after it (model), ratios {min(ratios):.3f} to {max(ratios):.3f}, limit "
          f"{SWAP_POWER_MARGIN}" + (f", {len(high)} EXCEEDED" if high else ""), flush=True)

    # Check that no lock falls from the block on
    for name in ("frame_lock", "eq_lock"):
        held = events["block"][name][swap - 1:end]
        fall = first_block(held == 0)
        ok &= bool(np.all(held == 1))
        print(f"swap windows: {name} of the model " + ("held from the block before it to the end of the run"
              if np.all(held == 1) else f"NOT HELD, first low {fall - 1} blocks after it"), flush=True)

    # Check the training swap counter, and print the loss counters, which the event counters judge
    text = "\n".join(lines)
    seen = {name: int(value) for name, value in re.findall(r"(?:counter|monitor) (\w+) (\d+)", text)}
    value = seen.get("CNT_SWAP_TRAIN")
    ok &= value == taken
    print(f"swap windows: CNT_SWAP_TRAIN {value}, {taken} wanted (model)" + ("" if value == taken else " DIFFER") +
          f", CNT_FRAME_LOSS {seen.get('frame_loss')}, CNT_EQ_LOSS {seen.get('eq_loss')} (the datapath stop at "
          f"the end of the run drops a held equalizer lock)", flush=True)
    if "train_swaps" in entry:
        wanted = entry["train_swaps"]
        ok &= taken == wanted
        print(f"swap windows: {taken} training-derived swaps in the model, the case needs {wanted}"
              + ("" if taken == wanted else " DIFFER"), flush=True)
    if "frame_losses" in entry:
        ok &= check_planned_losses(events, seen.get("frame_loss"), entry["frame_losses"], end)
    return ok


def estimate_ends(events):
    """(training block, report block, end block, how it ended) of every estimate that the model started.

    The end block is None for an estimate still in flight at the end of the run. A det_drop abandons the
    estimate at once, and the hest_drop pulse that follows in the next block belongs to it. The cause of a refusal
    or drop follows in parentheses where the model gives it (gen.HEST_REASONS).
    """
    block = events["block"]
    if any(name not in block for name in ("hest_start", "hest_drop", "hest_refuse", "det_drop")):
        return None
    ends = []
    current = None
    echo = None
    reasons = block.get("hest_reason")
    for index in range(len(block["hest_start"])):
        live = current is not None and current[2] is None
        if live and block["hest_drop"][index] and index != echo:
            how = "refused" if block["hest_refuse"][index] else "dropped"
            if reasons is not None and reasons[index]:
                how += f" ({gen.HEST_REASONS[reasons[index]]})"
            current[2:] = [index, how]
        elif live and block["mimo_swap_done"][index] and index == current[0] + hest.EP_HEST:
            current[2:] = [index, "swapped in"]
        if block["det_drop"][index] and current is not None and current[2] is None:
            current[2:] = [index, "abandoned on det_drop"]
            echo = index + 1
        if block["hest_start"][index]:
            training = index - (index - int(block["det_tag"][index])) % 256
            current = [training, index, None, "in flight at the end of the run"]
            ends.append(current)
    return ends


def print_estimates(events, end):
    """Print how every estimate of the model ended, up to block end."""
    ends = estimate_ends(events)
    if ends is None:
        print("estimates: model_events.txt lacks the H path columns")
        return
    if not ends:
        print("estimates: the model started none")
    for training, report, finish, how in ends:
        if report >= end:
            continue
        where = "" if finish is None else f" at block {finish} (r + {finish - training})"
        print(f"estimate of training block {training}, report at block {report}: {how}{where} (model)", flush=True)


def first_estimate(events):
    """Training block of the first estimate that the model started, from its report and the tag of that block."""
    starts = np.flatnonzero(events["block"]["hest_start"])
    if not starts.size:
        return None
    start = int(starts[0])
    return start - (start - int(events["block"]["det_tag"][start])) % 256


def check_planned_losses(events, counted, planned, end):
    """Exactly the planned frame losses, and frame lock held from its return after the last of them to the end."""
    block = events["block"]
    losses = np.flatnonzero(block["frame_loss_event"][:end])
    ok = counted == planned and losses.size == planned
    print(f"planned losses: CNT_FRAME_LOSS {counted}, model frame losses at blocks {losses.tolist()}, {planned} "
          f"planned" + ("" if ok else " DIFFER"), flush=True)
    if not losses.size:
        return False
    # Find the return of frame lock after the fall that the last planned loss brings
    lock = block["frame_lock"][:end]
    last = first_block(lock == 0, int(losses[min(planned, losses.size) - 1]))
    back = None if last is None else first_block(lock, last)
    held = back is not None and bool(np.all(lock[back:] == 1))
    fall = None if back is None else first_block(lock == 0, back)
    print(f"planned losses: frame lock of the model " + ("never back after the last planned loss" if back is None
          else f"back at block {back} and " + ("held to the end of the run" if held else f"LOST AGAIN at block "
                                                                                   f"{fall}")), flush=True)
    return ok and held


# Judgment against the model run of the same samples with UPD_CFG.HEST_EN = 0, from the write block of the first
# estimate on. The payload BER of both outputs over each window of 32 LLR blocks may be at most twice that of the
# same window of that run plus 1e-3. Such a run gives 1e-4 to 3e-2 on the lines of these cases, and a swap that
# breaks the link gives 0.18 to 0.5.
REFERENCE_WINDOW = 32
REFERENCE_BER_FACTOR = 2.0
REFERENCE_BER_MARGIN = 1e-3


def lock_edges(values):
    """Rises and falls of a lock as text, block numbers of the model."""
    edges = np.flatnonzero(np.diff(np.concatenate([[0], np.asarray(values)])))
    if not edges.size:
        return "never held"
    return ", ".join(f"{'rise' if values[edge] else 'fall'} {edge}" for edge in edges[:12]) + \
        (f" and {edges.size - 12} more" if edges.size > 12 else "")


def aligned_ber(llrs, tx, anchor, begin, end):
    """Payload BER per output of LLR blocks begin to end - 1, with LLR symbol anchor[0] on channel symbol anchor[1]."""
    stream = np.arange(begin * channel.BLOCK_SYMBOLS, min(end * channel.BLOCK_SYMBOLS, llrs.shape[1]))
    index = stream - anchor[0] + anchor[1]
    valid = (index >= 0) & (index < tx.bits.shape[1])
    valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
    if not valid.any():
        return None
    sent = tx.bits[:, index[valid], :llrs.shape[2]].astype(bool)
    return (sent != (llrs[:, stream[valid]] < 0)).reshape(2, -1).mean(axis=1)


def check_hest_reference(lines, blocks, out, config, events, llr_blocks, lanes):
    """Locks, loss counters and payload BER from the write block of the first estimate on, against the run of the
    same samples with HEST_EN = 0.

    Wherever that run holds frame or equalizer lock, the model with HEST_EN = 1, which the hardware follows in
    every LLR and counter, must hold it too. CNT_FRAME_LOSS and CNT_EQ_LOSS may not exceed the counts of that run
    at the datapath stop, and every BER window is bounded as stated above.
    """
    path = out / "model_hest_off.npz"
    if not path.exists():
        print("reference: model_hest_off.npz is missing")
        return False
    plain = np.load(path)

    # Start at the write block of the first estimate that rk_sync did not withdraw before it
    ends = estimate_ends(events)
    kept = [end for end in ends or () if end[3] != "abandoned on det_drop"]
    if not kept:
        print("reference: the model started no training-derived estimate that reached its write block")
        return False
    training = kept[0][0]
    write = training + hest.EP_HEST - 8
    delay = int(plain["llr_delay"])
    end = min(len(blocks) + delay, plain["frame_lock"].size, events["block"]["frame_lock"].size)
    ok = True
    for name in ("frame_lock", "eq_lock"):
        print(f"reference: {name} with HEST_EN = 1 {lock_edges(events['block'][name][:end])}, with HEST_EN = 0 "
              f"{lock_edges(plain[name][:end])} (model blocks)", flush=True)

    # Print the frame lock edges that the status port showed
    text = "\n".join(lines)
    edges = [(kind, int(cycle) * lanes / 160.0) for _, kind, cycle in LOCK_EDGE.findall(text)]
    print("reference: frame lock at the status port " + (", ".join(f"{kind} {value:.1f}" for kind, value in edges)
                                                          if edges else "never held") +
          " (blocks from the datapath enable)", flush=True)

    # Check the locks from the write block to the end of the compared run
    for name in ("frame_lock", "eq_lock"):
        wanted = plain[name][write:end] == 1
        held = events["block"][name][write:end] == 1
        lost = np.flatnonzero(wanted & ~held) + write
        ok &= not lost.size
        print(f"reference: {name} held with HEST_EN = 0 in {np.count_nonzero(wanted)} of the blocks {write} (write "
              f"block of training block {training}) to {end - 1}, " +
              (f"LOST with HEST_EN = 1 in {lost.size} of them ({block_runs(lost)})" if lost.size
               else "held in all of them with HEST_EN = 1"), flush=True)

    # Bound the loss counters by those of the run without the H path at the same stop
    counted = {name: int(value) for name, value in re.findall(r"counter (\w+) (\d+)", text)}
    if not {"block", "frame_loss", "eq_loss"} <= set(counted):
        print("reference: events.txt lacks the counter reads")
        return False
    last = min(counted["block"], plain["frame_lock"].size)
    frame_bound = max(possible_counts(plain["frame_loss_event"], min(llr_blocks, last), last))

    # The datapath stop drops an equalizer lock that is still held, as in compare_events
    eq_lock = plain["eq_lock"]
    falls = np.cumsum(np.concatenate([[0, 0], (eq_lock[:-1] == 1) & (eq_lock[1:] == 0)]))
    held = np.concatenate([[0], eq_lock])
    eq_bound = int(np.max((falls + held)[max(min(llr_blocks, last) - 1, 0):last + 1]))
    for name, bound in (("frame_loss", frame_bound), ("eq_loss", eq_bound)):
        within = counted[name] <= bound
        ok &= within
        print(f"reference: CNT_{name.upper()} {counted[name]}, at most {bound} with HEST_EN = 0"
              + ("" if within else " EXCEEDED"), flush=True)

    # Align both streams on the last whole frame of the run without the H path, where its outputs have converged
    tx = load_channel(out, config)
    plain_blocks = [dict(llr_x=x, llr_y=y, sof=int(sof), sof_pos=int(position)) for x, y, sof, position
                    in zip(plain["llr_x"], plain["llr_y"], plain["sof"], plain["sof_pos"])][:len(blocks)]
    plain_llrs = hardware_llrs(plain_blocks, config.modulation == "16qam")
    starts = frame_starts(plain_blocks)
    if not starts:
        print("reference: the run with HEST_EN = 0 has no frame start")
        return False
    settled = [value for value in starts if value >= settled_start(starts)]
    whole = [value for value in settled if value + channel.FRAME_SYMBOLS <= plain_llrs.shape[1]]
    start = whole[-1] if whole else settled[-1]
    anchor = (start, frame_alignment(plain_llrs, start, tx))
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    print(f"reference: BER aligned on the frame start at LLR symbol {anchor[0]} of the run with HEST_EN = 0, channel "
          f"symbol {anchor[1]}", flush=True)

    # Compare the payload BER of every window from the write block on
    first = write - delay
    if first < 0 or first + REFERENCE_WINDOW > len(blocks):
        print(f"reference: write block {write} (LLR block {first}) leaves no whole window in the run")
        return False
    above = []
    for begin in range(first, len(blocks) - REFERENCE_WINDOW + 1, REFERENCE_WINDOW):
        seen = aligned_ber(llrs, tx, anchor, begin, begin + REFERENCE_WINDOW)
        want = aligned_ber(plain_llrs, tx, anchor, begin, begin + REFERENCE_WINDOW)
        if seen is None or want is None:
            print(f"reference: LLR blocks {begin} to {begin + REFERENCE_WINDOW - 1} hold no payload in "
                  + ("either run" if seen is None and want is None else "one run"))
            ok = False
            continue
        rate, base = float(np.mean(seen)), float(np.mean(want))
        limit = REFERENCE_BER_FACTOR * base + REFERENCE_BER_MARGIN
        if rate > limit:
            above.append(begin)
        print(f"reference: LLR blocks {begin} to {begin + REFERENCE_WINDOW - 1}, BER {rate:.2e} (X {seen[0]:.2e}, "
              f"Y {seen[1]:.2e}), HEST_EN = 0 {base:.2e}, limit {limit:.2e}" + (" ABOVE" if rate > limit else ""),
              flush=True)
    ok &= not above
    print(f"reference: {len(above)} BER windows above the limit of {REFERENCE_BER_FACTOR:g} times the run with "
          f"HEST_EN = 0 plus {REFERENCE_BER_MARGIN:g}, from LLR block {first} (write block {write})"
          + (f", the first at LLR block {above[0]}" if above else ""), flush=True)
    return ok


def read_update_log(out):
    path = out / "model_upd_rerun.json"
    if not path.exists():
        path = out / "model_upd.json"
    if not path.exists():
        print("update route: model_upd.json is missing")
        return None
    return json.loads(path.read_text())


# Blocks after a carrier snapshot in which the rule takes no tracker snapshot
ROUTE_GAP = 48


def rule_routes(log):
    """(block, tag, route, error) of every snapshot of the model by the rule of the specification.

    The route follows the model's frame lock of the snapshot block, and the error in code 2 follows the update
    lock of the last window that rk_cpr closed ahead of its line before that block.
    """
    locks = log["update_lock"]
    frame_lock = log["frame_lock"]
    rows = []
    position = 0
    update_lock = 0
    last_carrier = None
    for snapshot in log["snapshots"]:
        block = snapshot["index"]
        while position < len(locks) and locks[position][0] <= block:
            update_lock = locks[position][2]
            position += 1
        if frame_lock[block]:
            route = "carrier"
            error = "decision" if snapshot["err_mode"] == 2 and update_lock else "blind"
            last_carrier = block
        elif last_carrier is not None and block - last_carrier <= ROUTE_GAP:
            route, error = "skipped", "none"
        else:
            route, error = "tracker", "blind"
        rows.append((block, snapshot["tag"], route, error))
    return rows


def model_routes(log):
    """(route, error) of every snapshot as the model names them, or None when the model names neither."""
    named = [(snapshot.get("route"), snapshot.get("error")) for snapshot in log["snapshots"]]
    if not named or all(route is None and error is None for route, error in named):
        return None
    return named


def count_text(pairs):
    counts = {}
    for pair in pairs:
        counts[pair] = counts.get(pair, 0) + 1
    return ", ".join(f"{count} {route}/{error}" for (route, error), count in sorted(counts.items()))


def check_update_routes(out, entry):
    """Route and error of every snapshot, from the model and by the rule, and the fall back to the blind error."""
    log = read_update_log(out)
    if log is None:
        return False
    rows = rule_routes(log)
    named = model_routes(log)
    print(f"update route: {len(rows)} snapshots in the model run, by the rule "
          + count_text((route, error) for _, _, route, error in rows), flush=True)
    ok = True
    if named is None:
        print("update route: the model names no route or error per snapshot, so every snapshot takes the tracker "
              "route and code 2 acts as code 0, and the case is judged on the LLRs", flush=True)
    else:
        print("update route: the model took " + count_text(named), flush=True)
        wrong = [(block, tag, rule, model) for (block, tag, *rule), model in zip(rows, named)
                 if tuple(rule) != tuple(model)]
        for block, tag, rule, model in wrong[:6]:
            print(f"update route: snapshot of block {block} (tag {tag}) took {model[0]}/{model[1]}, the rule gives "
                  f"{rule[0]}/{rule[1]}", flush=True)
        if wrong:
            print(f"update route: {len(wrong)} snapshots differ from the rule")
            ok = False
    if not entry.get("los_block"):
        return ok

    # Decision-directed before the loss of signal, blind from the first snapshot of the rule after it
    los = entry["los_block"]
    before = [row for row in rows if row[0] < los and row[3] == "decision"]
    after = [row for row in rows if row[0] >= los]
    back = next((row for row in after if row[3] == "blind"), None)
    skipped = [row[0] for row in after if row[2] == "skipped" and (back is None or row[0] < back[0])]
    again = next((row for row in after if back is not None and row[0] > back[0] and row[3] == "decision"), None)
    if not before or back is None:
        print(f"update route: the rule gives no decision-directed snapshot before the loss of signal at block {los} "
              "or none back on the blind error after it, so the case does not drive the switch MISSED", flush=True)
        return False
    print(f"update route: last decision-directed snapshot before the loss at block {before[-1][0]} (tag "
          f"{before[-1][1]}), snapshots of blocks {skipped} skipped, first blind snapshot at block {back[0]} "
          f"(tag {back[1]}, {back[2]} route), "
          + (f"decision-directed again from block {again[0]}" if again else "no decision-directed snapshot again")
          + " (rule, model's update lock)", flush=True)
    if named is not None:
        index = [row[0] for row in rows].index(back[0])
        if named[index][1] == "decision":
            print(f"update route: the model keeps the decision-directed error at block {back[0]} AGAINST the rule")
            ok = False
    return ok


CONF_WINDOW = 64
CONF_LOCK_DELAY = 80


def check_confirmed_windows(out):
    """No carrier job takes the decision-directed error from a window with a block outside confirmed frame lock.

    The update lock of snapshot s is that of the window of 64 tags that holds block s - 80 (doc/specification.rst),
    and the window counts only when every one of its blocks holds frame_conf. Both records are judged, the model
    run of gen.py and its rerun with the tags that the hardware gave.
    """
    ok = True
    judged = 0
    for name in ("model_upd.json", "model_upd_rerun.json"):
        path = out / name
        if not path.exists():
            if name == "model_upd.json":
                print(f"confirmed windows: {name} is missing")
                ok = False
            continue
        log = json.loads(path.read_text())
        if "carrier" not in log or "frame_conf" not in log:
            print(f"confirmed windows: {name} holds no carrier record or no frame_conf")
            ok = False
            continue
        conf = np.array(log["frame_conf"], dtype=bool)
        lock = np.array(log["frame_lock"], dtype=bool)
        edges = lambda flags: [int(index) for index in np.flatnonzero(flags[1:] != flags[:-1]) + 1]
        print(f"confirmed windows, {name}: frame lock changes at blocks {edges(lock)}, confirmed lock at "
              f"{edges(conf)}", flush=True)
        decided = [job for job in log["carrier"] if job["decision"]]
        wrong = []
        for job in decided:
            start = (job["index"] - CONF_LOCK_DELAY) // CONF_WINDOW * CONF_WINDOW
            window = conf[max(start, 0):start + CONF_WINDOW]
            held = lock[max(start, 0):start + CONF_WINDOW]
            if start < 0 or window.size < CONF_WINDOW or not window.all():
                wrong.append((job["index"], start, int(np.count_nonzero(~window)), int(np.count_nonzero(held))))
        print(f"confirmed windows, {name}: {len(log['carrier'])} carrier jobs, {len(decided)} decision-directed, "
              f"{len(wrong)} from a window without confirmed lock", flush=True)
        for index, start, missing, held in wrong[:6]:
            print(f"confirmed windows: snapshot of block {index} took the decision-directed error from the window "
                  f"of blocks {start} to {start + CONF_WINDOW - 1}, in which {missing} blocks lack confirmed lock "
                  f"({held} hold frame lock) AGAINST the rule", flush=True)
        judged += len(decided)
        ok &= not wrong
    if judged == 0:
        print("confirmed windows: no carrier job took the decision-directed error, so the rule is not exercised")
        ok = False
    return ok


STOP_MARGIN_CYCLES = 16
STATUS_FRAME_LOSS = 7


def check_timing_settle(lines, lanes):
    """Frame lock within the target and held, no repeated preset and no frame loss, from the status and counters."""
    text = "\n".join(lines)
    start = re.search(r"segment 0 dp_start cycle (\d+)", text)
    stop = re.search(r"datapath stopped cycle (\d+)", text)
    counted = {name: int(value) for name, value in re.findall(r"counter (\w+) (\d+)", text)}
    status = re.findall(r"^status ([0-9a-f]{2})$", text, re.M)
    if not start or not stop or not status or not {"tr_repeat", "frame_loss"} <= set(counted):
        print("timing settle: events.txt lacks the segment start, the stop, STATUS or the counters")
        return False
    run_end = int(stop.group(1)) - int(start.group(1)) - STOP_MARGIN_CYCLES
    edges = [(kind, int(cycle)) for found, kind, cycle in LOCK_EDGE.findall(text) if found == "0"]
    rises = [cycle for kind, cycle in edges if kind == "rise"]
    falls = [cycle for kind, cycle in edges if kind == "fall" and cycle < run_end]
    ok = lock_line("frame lock", to_blocks(f"cycle {rises[0]}", lanes) if rises else None,
                   "from the datapath enable", lanes)
    held = not falls
    print(f"timing settle: frame lock falls at blocks {[round(to_blocks(f'cycle {cycle}', lanes), 1) for cycle in falls]} "
          f"of the run, none allowed " + ("met" if held else "MISSED"), flush=True)
    repeats, losses = counted["tr_repeat"], counted["frame_loss"]
    loss_bit = int(status[-1], 16) >> STATUS_FRAME_LOSS & 1
    print(f"timing settle: CNT_TR_REPEAT {repeats}, CNT_FRAME_LOSS {losses}, STATUS.FRAME_LOSS {loss_bit}, all 0 "
          f"required " + ("met" if repeats == losses == loss_bit == 0 else "MISSED"), flush=True)
    return ok and held and repeats == 0 and losses == 0 and loss_bit == 0


def dd_ber(out, blocks, config):
    """Payload BER from the first frame start against theory, printed only."""
    measured = hardware_ber(blocks, load_channel(out, config), config)
    if measured is None:
        print("BER: no frame start in the LLR stream")
        return False
    errors, total = measured
    rate = errors / total if total else float("nan")
    print(f"BER {rate:.3e} ({errors:g}/{total}) at Es/N0 {config.esn0_db} dB, theory "
          f"{float(rk_ber.theory(config.modulation, config.esn0_db)):.3e}, penalty "
          f"{rk_ber.penalty_db(config.modulation, rate, config.esn0_db):.2f} dB. Printed only", flush=True)
    return True


def first_swap(out, compared):
    """Block of the first training-derived swap with a whole noise window after it in the compared blocks."""
    path = out / "model_hest.npz"
    if not path.exists():
        return None
    data = np.load(path)
    if "all_swaps" not in data:
        return int(data["swap_block"])
    swaps = [int(block) for block in data["all_swaps"] if 0 <= block < compared - 64]
    return swaps[0] if swaps else int(data["swap_block"])


def check_hest_stimulus(out, entry, events, swap=None):
    """The outputs at the training of the swapped estimate as the case needs them, and the tracker at the swap."""
    log = read_update_log(out)
    path = out / "model_hest.npz"
    if log is None or not path.exists():
        return False
    if swap is None:
        swap = int(np.load(path)["swap_block"])
    reports = [report for report in log["reports"] if report["started"]]
    swaps = [item for item in log["swaps"] if item["index"] == swap]
    if swap < 0 or not reports or not swaps:
        print("training stimulus: the model started no estimate or made no training-derived swap")
        return False
    report = [item for item in reports if item["index"] < swap][-1]
    at_swap = swaps[0]
    exchanges = [item for item in log["exchanges"] if report["index"] - 140 <= item["index"] < swap]
    captures = [item for item in log["captures"] if report["index"] < item["index"] < swap]
    nco = float(np.sum(log["nco_step"][report["index"]:swap])) * 160 / 2 ** 24
    crossed, phase = report["crossed"], report["phase"]
    preset = at_swap["captured"] == (at_swap["tag"] - 64) % 256 and at_swap["ready"]
    print(f"training stimulus: estimate of training tag {report['tag']} symbol {report['sym']} reported at block "
          f"{report['index']}, outputs " + ("unknown" if crossed is None else
                                            f"{'crossed' if crossed else 'matched'} with output Y at "
                                            f"{phase:+.2f} rad from output X")
          + f", row exchanges requested at blocks {[item['index'] for item in exchanges]}, first detections "
          f"captured after the report at blocks {[item['index'] for item in captures]}, NCO offset from the report "
          f"to the swap {nco:+.2f} interpolants", flush=True)
    print(f"training stimulus: swap at block {swap} (tag {at_swap['tag']}), capture held "
          + (f"for tag {at_swap['captured']}" if at_swap["captured"] >= 0 else "for none")
          + (", tracker preset" if preset else ", tracker set to identity") + " (model)", flush=True)
    kind = entry.get("hest_stimulus")
    if kind is None:
        return True
    if kind == "crossed":
        met = bool(crossed)
    elif kind == "phase":
        met = crossed is False and abs(phase) >= PHASE_APART
    elif kind == "exchange":
        late = [item for item in exchanges if 1 <= (at_swap["tag"] - item["tag"]) % 256 <= EXCHANGE_WINDOW]
        print(f"training stimulus: exchange tags {[item['tag'] for item in exchanges]}, "
              f"{len(late)} within the {EXCHANGE_WINDOW} blocks before the swap", flush=True)
        met = len(late) > 0
    else:
        met = len(captures) > 0
    print(f"training stimulus ({kind}): " + ("met" if met else "MISSED"), flush=True)
    return met


# Phase between the two outputs that hest_phase needs at its training, in rad
PHASE_APART = 0.5

# Blocks before a training-derived swap whose row exchange the turned rate of the preset leaves out
EXCHANGE_WINDOW = 19


def check_training_position(blocks, planned):
    """Symbol of the first frame start within its block against the position that the case plans."""
    starts = frame_starts(blocks)
    if not starts:
        print("training position: no frame start in the LLR stream")
        return False
    block, position = divmod(starts[0], channel.BLOCK_SYMBOLS)
    same = position == planned
    print(f"training position: first frame start at symbol {position} of block {block}, planned {planned}"
          + ("" if same else " DIFFER"), flush=True)
    return same


def check_missed(events, training_block):
    """First detection one frame after the training at training_block, so frame lock comes one frame later."""
    found = first_block(events["block"]["frame_event"])
    if found is None:
        print("missed detection: the model never confirms a detection")
        return False
    # The confirming detection is made in the block of the last training symbol, two blocks after its first
    frames = (found - 2 - training_block) / channel.FRAME_BLOCKS
    missed = round(frames) == 2 and abs(frames - 2) < 0.05
    print(f"missed detection: training from block {training_block}, first confirmation at block {found} "
          f"({frames:.2f} frames later), so the first " + ("training was missed once" if missed else
                                                          "detection did NOT miss exactly one training"),
          flush=True)
    return missed


def check_fold(out, lines, limit):
    """Active weights read after the training-derived swap against the model, and the folded sums with its H.

    The model runs on past the weight read with adaptation on, so the bank and the flag count are taken
    from the estimates swapped in up to the last compared block, not from the last estimate of the run.
    """
    path = out / "model_hest.npz"
    if not path.exists() or not (out / "weights.txt").exists():
        print("fold pairs: model_hest.npz or weights.txt is missing")
        return False
    model = np.load(path)
    if int(model["swap_block"]) < 0 or "all_swaps" not in model:
        print("fold pairs: the model made no training-derived swap in the run")
        return False
    if limit is None:
        print("fold pairs: events.txt gives no compare limit, so the block of the weight read is unknown")
        return False

    # Pick the estimate in the active bank at the last compared block
    read_block = limit + int(model["llr_delay"])
    swaps = model["all_swaps"]
    before = np.flatnonzero((swaps >= 0) & (swaps <= read_block))
    if not before.size:
        print(f"fold pairs: no training-derived swap in the model by block {read_block}, the last compared block")
        return False
    chosen = int(before[-1])
    swap = int(swaps[chosen])
    later = [int(block) for block in model["model_swaps"] if swap < block <= read_block]
    print(f"fold pairs: weights read after LLR block {limit} (model block {read_block}), estimate {chosen} of "
          f"{swaps.size} swapped in at block {swap}" + (f", then other swaps at {later}" if later else ""),
          flush=True)
    ok = not later
    flags = model["all_flags"][chosen].astype(bool)
    formed = model["all_formed"] <= read_block
    counted = int(model["all_flags"][formed].sum())
    low = np.arange(64, 128)
    single = low[flags[low] != flags[low + 64]]
    print(f"fold pairs: {int(flags.sum())} bins flagged, {single.size} pairs with exactly one flagged bin "
          f"{single[:8].tolist()}{' ...' if single.size > 8 else ''}", flush=True)
    ok &= single.size > 0

    # Weights read through W_DATA, bit for bit
    words = {}
    for line in (out / "weights.txt").read_text().split("\n"):
        if line.strip():
            entry, index, word = line.split()
            words[(int(entry), int(index))] = int(word, 16)
    seen = np.array([[words.get((entry, index), -1) for index in range(256)] for entry in range(4)])
    want = ((model["all_w_re"][chosen].astype(np.int64) & 0x3FFF)
            | ((model["all_w_im"][chosen].astype(np.int64) & 0x3FFF) << 16))
    differ = int(np.count_nonzero(seen != want))
    print(f"fold pairs: {differ} of 1024 active weights differ from the model's training-derived bank", flush=True)
    ok &= differ == 0

    # Folded sum of the weights read with the model's H, 2^-9 of identity, with the timing turn taken out
    weights = read_weights(out / "weights.txt")
    if "all_turned" in model and bool(model["all_turned"][chosen]):
        advance = int(model["all_advance"][chosen])
        weights = weights * np.exp(-2j * np.pi * hest.timing_index(advance) / 1024.0)[:, None, None]
        print(f"fold pairs: timing turn of the estimate taken out (report difference {advance})", flush=True)
    h = (model["all_h_re"][chosen] + 1j * model["all_h_im"][chosen]).reshape(256, 2, 2) / 4096.0
    products = weights @ h
    eye = np.eye(2)
    folded = np.max(np.abs(products[single] + products[single + 64] - eye), axis=(1, 2)) * 4096
    unfolded = np.r_[0:64, 192:256]
    unfolded = unfolded[~flags[unfolded]]
    alone = np.max(np.abs(products[unfolded] - eye), axis=(1, 2)) * 4096 if unfolded.size else np.zeros(1)
    bound = 2 ** 3
    ok &= bool(folded.size) and bool(np.all(folded <= bound)) and bool(np.all(alone <= bound))
    print(f"fold pairs: W H off identity by at most {folded.max() if folded.size else float('nan'):.2f} in the "
          f"folded sums of those pairs and {alone.max():.2f} in the unflagged unfolded bins, units of 2^-12, "
          f"bound {bound}", flush=True)

    # Flag and swap counters
    seen_counts = {name: int(value) for name, value in re.findall(r"monitor (CNT_\w+) (\d+)", "\n".join(lines))}
    trained = int(np.count_nonzero(formed & (swaps >= 0) & (swaps <= read_block)))
    for name, expected in (("CNT_SINGULAR", counted), ("CNT_SWAP_TRAIN", trained)):
        same = seen_counts.get(name) == expected
        ok &= same
        print(f"fold pairs: {name} {seen_counts.get(name)} (model {expected})" + ("" if same else " DIFFER"))
    return ok


def block_runs(indices, most=6):
    """Runs of consecutive block numbers as text, the first few and the last."""
    runs = np.split(indices, np.flatnonzero(np.diff(indices) != 1) + 1)
    names = [f"{run[0]}" if run.size == 1 else f"{run[0]}-{run[-1]}" for run in runs]
    if len(names) > most + 1:
        names = names[:most] + [f"... ({len(names) - most - 1} more)", names[-1]]
    return ", ".join(names)


def check_quadrants(blocks, out, config, events, after=None):
    """Quarter turn of every frame-locked output block against the symbols sent, from the LLR signs.

    With after set, the blocks from that block on (the last tagged command) are also counted apart.
    """
    starts = frame_starts(blocks)
    if not starts:
        print("quadrants: no frame start in the LLR stream")
        return False
    tx = load_channel(out, config)
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    first = frame_alignment(llrs, starts[0], tx)
    count = len(blocks)
    stream = np.arange(count * channel.BLOCK_SYMBOLS).reshape(count, channel.BLOCK_SYMBOLS)
    index = stream - starts[0] + first
    valid = (stream >= starts[0]) & (index >= 0) & (index < tx.bits.shape[1])
    index = np.clip(index, 0, tx.bits.shape[1] - 1)
    valid &= tx.payload[index]
    locked = np.zeros(count, dtype=bool)
    lock = np.asarray(events["block"]["frame_lock"][:count], dtype=bool)
    locked[:lock.size] = lock
    ok = True
    for pol in range(2):
        sent = channel.map_symbols(tx.bits[pol][index, :2], "qpsk")
        decided = channel.map_symbols((llrs[pol, :, :2] < 0).astype(np.int64).reshape(count, -1, 2), "qpsk")
        turns = quadrants(decided, sent, valid)
        wrong = np.flatnonzero(locked & (turns > 0))
        ok &= wrong.size == 0
        print(f"quadrants: polarization {'XY'[pol]}, {int(np.count_nonzero(locked & (turns >= 0)))} frame-locked "
              f"blocks judged, {wrong.size} with a wrong quarter turn" +
              (f", in blocks {block_runs(wrong)}" if wrong.size else ""), flush=True)
        if after is not None:
            later = locked & (turns >= 0) & (np.arange(count) >= after)
            print(f"quadrants: polarization {'XY'[pol]} from block {after} on, {int(np.count_nonzero(later))} "
                  f"frame-locked blocks judged, {int(np.count_nonzero(later & (turns > 0)))} with a wrong quarter "
                  f"turn", flush=True)
    return ok


def judged_spans(events, count):
    """(first, end) of every stretch of output blocks judged for its quarter turn.

    A stretch starts SLIP_LINE_BLOCKS after the later of the rise of frame lock and the frame outputs of the first
    confirmation that belongs to it, so that the slip delay line holds only blocks under confirmed lock, and it ends where frame
    lock falls. Blocks flagged for loss of signal are left out later.
    """
    lock = np.zeros(count, dtype=bool)
    held = np.asarray(events["block"]["frame_lock"][:count], dtype=bool)
    lock[:held.size] = held
    confirms = np.flatnonzero(events["block"]["frame_event"])
    edges = np.flatnonzero(np.diff(np.concatenate([[0], lock.astype(int), [0]])))
    spans = []
    for rise, fall in zip(edges[::2], edges[1::2]):
        confirmed = confirms[confirms >= rise - LOCK_APPLY_BLOCKS]
        if not confirmed.size:
            continue
        first = max(int(rise), int(confirmed[0]) + LOCK_APPLY_BLOCKS) + SLIP_LINE_BLOCKS
        if first < fall:
            spans.append((first, int(fall)))
    return spans


# Symbols around a loss of signal of the channel that the dispersion spreads the silence into
LOS_MARGIN_SYMBOLS = 64


def check_quarter_turns(blocks, out, config, events, limit=None):
    """Wrong quarter turns of the blocks under confirmed frame lock against the slips counted on each output.

    Every judged block is compared with the sent symbols at the quarter turn that fits it best, and each output
    may leave at most DAMAGE_PER_SLIP blocks with a wrong quarter turn per slip that the model counts on it,
    from decisions inside a judged stretch up to SLIP_REACH_BLOCKS after its end (doc/specification.rst).
    """
    blocks = blocks[:limit]
    count = len(blocks)
    spans = judged_spans(events, count)
    starts = frame_starts(blocks)
    if not spans or not starts:
        print("quarter turns: not judged, because the compared blocks hold no confirmed frame lock "
              f"{SLIP_LINE_BLOCKS} blocks before their end", flush=True)
        return True
    tx = load_channel(out, config)
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    origin = settled_start(starts)
    first = frame_alignment(llrs, origin, tx)
    stream = np.arange(count * channel.BLOCK_SYMBOLS).reshape(count, channel.BLOCK_SYMBOLS)
    index = stream - origin + first
    valid = (stream >= origin) & (index >= 0) & (index < tx.bits.shape[1])
    index = np.clip(index, 0, tx.bits.shape[1] - 1)
    valid &= tx.payload[index]
    judged = np.zeros(count, dtype=bool)
    for begin, end in spans:
        judged[begin:end] = True
    if "los" in events["block"]:
        judged &= ~np.asarray(events["block"]["los"][:count], dtype=bool)

    # Leave out blocks that carry symbols sent during a loss of signal of the channel. rk_ingest flags a loss
    # only after its persistence, so the first silent blocks reach the output unflagged and have no quarter turn.
    for start, length, _ in config.los:
        silent = (index >= start * 3 // 4 - LOS_MARGIN_SYMBOLS) & (index < (start + length) * 3 // 4 + LOS_MARGIN_SYMBOLS)
        judged &= ~(silent & valid).any(axis=1)

    # Leave out blocks demapped in another mode than the one sent, around a mode change
    if config.switch_symbol is not None:
        sent_qam16 = (index >= config.switch_symbol).any(axis=1)
        mixed = (index >= config.switch_symbol).any(axis=1) != (index >= config.switch_symbol).all(axis=1)
        mode = np.array([bool(block["qam16"]) for block in blocks])
        judged &= (mode == sent_qam16) & ~mixed
    combined = "slip_x" not in events["block"]
    decided = np.zeros(len(events["block"]["cycle_slip"]), dtype=bool)
    for begin, end in spans:
        decided[begin:end + SLIP_REACH_BLOCKS] = True
    ok = True
    wrong_total, slips_total = 0, 0
    for pol in range(2):
        sent = channel.map_symbols(tx.bits[pol][index, :2], "qpsk")
        signs = channel.map_symbols((llrs[pol, :, :2] < 0).astype(np.int64).reshape(count, -1, 2), "qpsk")
        turns = quadrants(signs, sent, valid)
        counted = judged & (turns >= 0)
        wrong = np.flatnonzero(counted & (turns > 0))
        slips = int(np.sum(events["block"]["cycle_slip" if combined else f"slip_{'xy'[pol]}"][decided]))
        wrong_total += wrong.size
        slips_total += slips
        if combined:
            continue
        met = wrong.size <= DAMAGE_PER_SLIP * slips
        ok &= met
        print(f"quarter turns: output {'XY'[pol]}, {int(np.count_nonzero(counted))} blocks under confirmed lock "
              f"judged, {wrong.size} with a wrong quarter turn" + (f" (blocks {block_runs(wrong)})" if wrong.size
                                                                      else "")
              + f", {slips} slips counted, at most {DAMAGE_PER_SLIP * slips} allowed " + ("met" if met else "MISSED"),
              flush=True)
    if combined:
        # Model runs without the slips of each output give the sum over both
        ok = wrong_total <= DAMAGE_PER_SLIP * slips_total
        print(f"quarter turns: both outputs, {wrong_total} blocks with a wrong quarter turn, {slips_total} slips "
              f"counted, at most {DAMAGE_PER_SLIP * slips_total} allowed " + ("met" if ok else "MISSED"), flush=True)
    print(f"quarter turns: judged stretches {', '.join(f'{begin}-{end - 1}' for begin, end in spans)}", flush=True)
    return ok


def first_detections(events):
    """(detection block, training block, estimate started) of every first detection in a model run."""
    block = events["block"]
    found = []
    for index in np.flatnonzero(block["det_first"]):
        found.append((int(index), int(index - (index - block["det_tag"][index]) % 256), bool(block["hest_start"][index])))
    return found


def confirmed_detection(events):
    """Index into first_detections of the detection that the first confirmation confirms, None without one."""
    confirms = np.flatnonzero(events["block"]["frame_event"])
    detections = first_detections(events)
    if not confirms.size:
        return None
    before = [number for number, (block, _, _) in enumerate(detections) if block < confirms[0]]
    return before[-1] if before else None


def check_reset_placement(lines, events, plan):
    """Datapath reset after the first detection of the model and before its confirmation."""
    text = "\n".join(lines)
    reached = re.search(r"segment 0 reached block (\d+)", text)
    flight = re.search(r"blocks in flight (-?\d+)", text)
    detections = first_detections(events)
    confirms = np.flatnonzero(events["block"]["frame_event"])
    if reached is None or flight is None or not detections or not confirms.size:
        print("reset placement: events.txt lacks the reset block or the blocks in flight, or the model has no "
              "detection and confirmation")
        return False
    seen, ahead = int(reached.group(1)), int(flight.group(1))
    number = confirmed_detection(events)
    if number is None:
        print("reset placement: no first detection before the first confirmation of the model")
        return False
    detection, training = detections[number][:2]
    confirm = int(confirms[0])
    met = detection + APPLY_BLOCKS < seen and seen + ahead < confirm
    print(f"reset placement: first detection of training block {training} at block {detection}, its lock applied "
          f"from block {detection + APPLY_BLOCKS + 1}, confirmation at block {confirm} (model), datapath reset after "
          f"LLR block {seen} with at most {ahead} blocks in flight, so between them" + (" met" if met else " MISSED"),
          flush=True)

    # A lock taken at the first detection is held when the reset comes
    held = events["block"]["frame_lock"][detection + APPLY_BLOCKS + 1:seen + 1]
    locked = held.size > 0 and bool(np.all(held))
    print(f"reset placement: frame lock over blocks {detection + APPLY_BLOCKS + 1} to {seen} "
          + ("held" if locked else "NOT held") + f" ({int(np.sum(held))} of {held.size} blocks, model), a lock taken "
          "at the first detection" + (" met" if locked else " MISSED"), flush=True)
    return met and locked


def check_reset_reports(lines, out, events):
    """After the datapath reset no drop of the earlier detection and a first detection of its own that locks."""
    text = "\n".join(lines)
    starts = [int(value) for value in re.findall(r"segment \d+ dp_start cycle (\d+)", text)]
    path = out / "units.txt"
    if len(starts) < 2 or not path.exists():
        print("reset reports: events.txt lacks the second dp_start or units.txt is missing")
        return False
    _, dumped = read_unit_events(path)
    seen = unit_reports({name: [fields for fields in dumped.get(name, []) if fields[0] >= starts[-1]]
                         for name in ("dt", "dd")})
    want = model_reports(events["block"], len(events["block"]["det_first"]))
    opened = bool(seen) and seen[0][0] == "first" and bool(want) and want[0][0] == "first"
    agree = seen == want[:len(seen)]
    print(f"reset reports: after the reset the run reports {seen[:4]} and the model {want[:4]}, "
          + ("a first detection before any drop" if opened else "NOT a first detection first")
          + (", equal to the model" if agree else ", DIFFER from the model"), flush=True)
    locks = np.flatnonzero(events["block"]["frame_event"])
    relocked = locks.size > 0
    print(f"reset reports: confirmation after the reset at block {int(locks[0]) if relocked else None} (model)"
          + (" met" if relocked else " MISSED"), flush=True)
    return opened and agree and relocked


def check_freeze_report(commands, events, kind):
    """Detection report taken or refused by the freeze of its own training block, on the tag the hardware gave."""
    freezes = [int(match.group(4)) for match in commands if match.group(1) == "freeze"]
    resumes = [int(match.group(4)) for match in commands if match.group(1) == "unfreeze"]
    detections = first_detections(events)
    if not freezes or not resumes or not detections:
        print("freeze report: events.txt lacks the freeze or the resume, or the model has no first detection")
        return False
    frozen, resumed = freezes[0], resumes[0]
    number = confirmed_detection(events)
    if number is None:
        print("freeze report: no first detection before the first confirmation of the model")
        return False
    detection, training, started = detections[number]
    covered = frozen <= detection < resumed
    wanted = frozen > training if kind == "freeze_take" else frozen <= training
    rule = started == (frozen > training)
    print(f"freeze report: freeze from block {frozen} to {resumed - 1}, first detection at block {detection} of "
          f"training block {training}, report {'taken' if started else 'refused'} in the model"
          + ("" if rule else " AGAINST the rule of its training block")
          + (", the freeze covers the report" if covered else ", the freeze does NOT cover the report")
          + ("" if wanted else f", the freeze tag lies on the wrong side of the training block for {kind}"),
          flush=True)
    return covered and wanted and rule


def check_second_detection(events, compared):
    """A second first detection while the estimate of the first is in flight, without a drop between them."""
    detections = first_detections(events)
    drops = np.flatnonzero(events["block"]["det_drop"])
    losses = np.flatnonzero(events["block"]["frame_loss_event"])
    swaps = np.flatnonzero(events["block"]["mimo_swap_done"])
    print(f"second detection: first detections (block, training block, estimate started) {detections[:4]}, drops "
          f"at {drops[:4].tolist()}, frame losses at {losses[:4].tolist()} (model)", flush=True)
    number = confirmed_detection(events)
    if number is None or number + 1 >= len(detections):
        print("second detection: the model makes no first detection after the confirmed one")
        return False
    (first, training, started), (second, _, restarted) = detections[number:number + 2]
    swap = training + 576
    between = drops[(drops > first) & (drops <= second)]
    met = started and not restarted and not between.size and second < swap
    print(f"second detection: estimate of training block {training} started, second first detection at block "
          f"{second} " + ("refused" if not restarted else "STARTED") + f", training-derived swap due at block {swap} "
          + ("with a weight swap there" if swap in swaps else "WITHOUT a weight swap there")
          + (f", compared up to block {compared}" if compared > swap else f", after the last compared block {compared}")
          + (" met" if met else " MISSED"), flush=True)
    return met and compared > swap


def check_los_placement(events, config):
    """Loss of signal inside the first frame after the first confirmed frame lock of the model."""
    confirms = np.flatnonzero(events["block"]["frame_event"])
    lock = np.flatnonzero(events["block"]["frame_lock"])
    los = np.flatnonzero(events["block"]["los"])
    if not lock.size or not los.size or not confirms.size:
        print("loss of signal placement: the model has no confirmed frame lock or no block flagged for loss of "
              "signal")
        return False

    # A lock taken at the first detection comes before the confirmation and does not count
    lock = lock[lock > confirms[0]]
    if not lock.size:
        print("loss of signal placement: the model holds no frame lock after its first confirmation")
        return False
    after = int(los[0] - lock[0])
    met = 0 <= after < channel.FRAME_BLOCKS
    print(f"loss of signal placement: blocks {los[0]} to {los[-1]} flagged, {after} blocks after the first frame "
          f"lock at block {lock[0]} (model)" + (" met" if met else " MISSED"), flush=True)
    return met


def check_identity(events):
    """First training of the channel before the first weight swap of the model, and the training first detected."""
    detections = first_detections(events)
    swaps = np.flatnonzero(events["block"]["mimo_swap_done"])
    if not swaps.size:
        print("identity: the model makes no weight swap")
        return False
    met = gen.IDENTITY_BLOCK < swaps[0]
    found = ", ".join(f"block {block} (training block {training})" for block, training, _ in detections[:3])
    print(f"identity: first training at block {gen.IDENTITY_BLOCK}, first weight swap at block {swaps[0]}, first "
          f"detections at {found or 'none'} (model)" + (" met" if met else " MISSED"), flush=True)
    return bool(met)


def check_lock_gap(commands, events):
    """rk_mimo's lock against the status lock of the model on the DP-16QAM blocks ahead of the monitor."""
    commits = [int(match.group(4)) for match in commands if match.group(1) == "commit"]
    if not commits:
        print("lock gap: events.txt holds no commit")
        return False
    block = events["block"]
    change = commits[0]
    span = np.arange(change, min(change + gen.SYNC_LEAD_BLOCKS, len(block["eq_lock"])))
    differ = span[block["eq_lock"][span] != block["mimo_eq_lock"][span]]
    print(f"lock gap: mode change at block {change}, over blocks {span[0]} to {span[-1]} the model's status lock "
          f"reads {block['eq_lock'][span].tolist()} and rk_mimo's lock {block['mimo_eq_lock'][span].tolist()}, "
          f"{differ.size} blocks differ" + (" met" if differ.size else " MISSED, the case does not open the gap"),
          flush=True)
    return bool(differ.size)


def span_ber(blocks, tx, config, begin, end):
    """Payload BER of output blocks begin to end - 1 per polarization, on the alignment of the first frame start."""
    starts = frame_starts(blocks)
    if not starts:
        return None
    llrs = hardware_llrs(blocks, config.modulation == "16qam")
    first = frame_alignment(llrs, starts[0], tx)
    width = llrs.shape[2]
    stream = np.arange(max(begin * channel.BLOCK_SYMBOLS, starts[0]), min(end, len(blocks)) * channel.BLOCK_SYMBOLS)
    index = stream - starts[0] + first
    valid = (index >= 0) & (index < tx.bits.shape[1])
    valid &= tx.payload[np.clip(index, 0, tx.payload.size - 1)]
    if not valid.any():
        return None
    sent = tx.bits[:, index[valid], :width].astype(bool)
    return (sent != (llrs[:, stream[valid]] < 0)).reshape(2, -1).mean(axis=1)


def check_relock(commands, events, lines, blocks, out, config):
    """Equalizer lock lost after the firmware swap and regained before the end of the run (model lock)."""
    swaps = [int(match.group(4)) for match in commands if match.group(1) in ("mimo_swap", "joint_swap")]
    if not swaps:
        print("relock: events.txt holds no weight swap")
        return False
    swap = swaps[-1]
    eq_lock = events["block"]["eq_lock"]
    before = bool(eq_lock[swap - 1])
    fall = first_block(eq_lock == 0, swap)
    rise = None if fall is None else first_block(eq_lock, fall)
    held = rise is not None and bool(np.all(eq_lock[rise:] == 1))
    counted = re.search(r"counter eq_loss (\d+)", "\n".join(lines))
    print(f"relock: weight swap at block {swap}, equalizer lock " + ("held" if before else "NOT held") +
          " before it, " + ("never lost after it" if fall is None else f"lost at block {fall}, " +
                            ("never regained" if rise is None else f"regained at block {rise} ({rise - swap} blocks "
                             f"after the swap)" + ("" if held else " but lost again"))) +
          f", CNT_EQ_LOSS {counted.group(1) if counted else 'not read'}", flush=True)
    tx = load_channel(out, config)
    for name, begin, end in (("before the swap", swap - 64, swap), ("at the end of the run", len(blocks) - 64,
                                                                      len(blocks))):
        rates = span_ber(blocks, tx, config, begin, end)
        print(f"relock: BER of X and Y in the 64 blocks {name}: " +
              ("no payload" if rates is None else f"{rates[0]:.3e} and {rates[1]:.3e}"), flush=True)
    return before and fall is not None and held


def report_point_ber(out, blocks, plan, config):
    """BER of the payload from the first frame start against theory and the floating-point model."""
    tx = load_channel(out, config)
    measured = hardware_ber(blocks, tx, config)
    if measured is None:
        print("BER: no frame start in the LLR stream")
        return False
    errors, total = measured
    rate = errors / total
    theory = float(rk_ber.theory(config.modulation, config.esn0_db))
    reference = float_ber(tx, plan, config, blocks=len(blocks))
    float_rate = reference[0] / reference[1] if reference else float("nan")
    penalty = rk_ber.penalty_db(config.modulation, rate, config.esn0_db)
    float_penalty = rk_ber.penalty_db(config.modulation, float_rate, config.esn0_db)
    penalties = (f"penalty {penalty:.2f} dB against theory and {penalty - float_penalty:.2f} dB against the "
                 f"floating-point model" if np.isfinite(penalty - float_penalty) else
                 "no penalty, because a BER lies beyond the closed form")
    print(f"BER at {config.freq_offset / 1e9:+g} GHz, Es/N0 {config.esn0_db} dB: {rate:.3e} ({errors:g}/{total}), "
          f"theory {theory:.3e}, floating-point model {float_rate:.3e} over as many output blocks, {penalties}. "
          f"Printed only, because the specification gives no BER bound at this offset", flush=True)
    return True


# Withdrawal of a lock taken at a first detection: blocks from a lock decision to the frame outputs, the reach
# of a pilot slip decision (RK_EP_SLIP), the margin of a report or word behind the last block that left
# rk_mimo, and the frame length in blocks
APPLY_BLOCKS = gen.LOCK_APPLY_BLOCKS
SLIP_EFFECT_BLOCKS = 32
FIRST_WORD_BLOCKS = 96
DUMP_MARGIN_BLOCKS = 12
FRAME = channel.FRAME_BLOCKS


def read_unit_events(path):
    """Frame position (tag, lock, sym, ref_tag) of every rk_cpr block and the other dumped events by kind."""
    corrected, events = [], {}
    with open(path) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0] in ("tr", "cd", "ti", "eq"):
                continue
            if parts[0] == "cp":
                if parts[2] == "0":
                    corrected.append([int(parts[1]), int(parts[3]), int(parts[4]), int(parts[5])])
                continue
            events.setdefault(parts[0], []).append([int(value) for value in parts[1:]])
    return np.array(corrected, dtype=np.int64).reshape(-1, 4), events


def model_reports(block, last):
    """First detections (by tag) and drops of the model's rk_sync up to block last, in order."""
    tokens = []
    for index in range(min(last, len(block["det_first"]))):
        if block["det_drop"][index]:
            tokens.append(("drop",))
        if block["det_first"][index]:
            tokens.append(("first", int(block["det_tag"][index]) & 0xFF))
    return tokens


def unit_reports(events):
    """First detections and drops that the unit dump saw at rk_sync's report port, in order."""
    lines = sorted([(fields[0], 0, fields) for fields in events.get("dt", [])] +
                   [(fields[0], 1, fields) for fields in events.get("dd", [])], key=lambda item: item[:2])
    tokens = []
    for _, kind, fields in lines:
        if kind == 1 or fields[4]:
            tokens.append(("drop",))
        if kind == 0 and not fields[3]:
            tokens.append(("first", fields[1] & 0xFF))
    return tokens


def same_prefix(name, seen, model, needed):
    """The hardware's list equals the start of the model's and holds at least its first needed entries."""
    agree = seen == model[:len(seen)] and len(seen) >= needed
    first = next((index for index, (a, b) in enumerate(zip(seen, model)) if a != b), None)
    print(f"{name}: {len(seen)} in the run, {needed} of the model's {len(model)} due by its end"
          + ("" if first is None else f", first difference at entry {first}: {seen[first]} against "
             f"{model[first]} (model)") + (" equal to the model" if agree else " DIFFER"), flush=True)
    return agree


def compare_withdrawal_units(out, events, block_beats):
    """Frame position, reports, words, swaps and equalizer streams of the unit dump against the model by tag."""
    path, model_path = out / "units.txt", out / "model_units.npz"
    if not path.exists() or not model_path.exists():
        print(f"withdrawal: missing units.txt or model_units.npz in {out}")
        return False
    import compare_units

    corrected, dumped = read_unit_events(path)
    streams, _ = compare_units.read_units(path, block_beats)
    model = np.load(model_path)
    block = events["block"]
    ok = True

    # Equalizer input and output of every block, which the weights in use decide
    for name in ("ti", "eq"):
        seen = streams[name]
        want = model[name]
        count = min(len(seen), len(want))
        differ = [index for index in range(count) if seen[index][0] != int(model["eq_tags"][index]) & 0xFF
                  or not np.array_equal(np.array(seen[index][1]), want[index])]
        ok &= not differ and count > 0
        print(f"withdrawal: {name} stream, {count} blocks compared, {len(differ)} differ"
              + (f", first block {differ[0]}" if differ else ""), flush=True)
    last = len(streams["eq"])

    # Frame position at rk_cpr's output by tag
    count = min(len(corrected), len(model["cp"]))
    want = model["cp"][:count].copy()
    want[:, 0] &= 0xFF
    differ = np.flatnonzero(np.any(corrected[:count] != want, axis=1))
    ok &= not differ.size and count > 0
    print(f"withdrawal: frame position at rk_cpr's output, {count} blocks compared, {differ.size} differ"
          + (f", first block {differ[0]}: {corrected[differ[0]].tolist()} against {want[differ[0]].tolist()} "
             "(tag, lock, sym, ref_tag of the model)" if differ.size else ""), flush=True)

    # Reports, frequency words and weight swaps, in order
    due = last - DUMP_MARGIN_BLOCKS
    ok &= same_prefix("withdrawal: first detections and drops", unit_reports(dumped),
                      model_reports(block, len(block["det_first"])), len(model_reports(block, due)))
    words = [(int(tag) & 0xFF, int(word)) for _, tag, word in model["words"]]
    ok &= same_prefix("withdrawal: frequency words (tag, word)", [(fields[1] & 0xFF, fields[2])
                                                                   for fields in dumped.get("fq", [])],
                      words, int(np.sum(model["words"][:, 0] < due)))
    swaps = np.flatnonzero(block["mimo_swap_done"])
    ok &= same_prefix("withdrawal: weight swap tags", [fields[1] & 0xFF for fields in dumped.get("sd", [])],
                      [int(index) & 0xFF for index in swaps], int(np.sum(swaps < due)))
    return ok


def withdrawn_detection(block, kind):
    """(first detection, its drop, the next first detection) of the model for a decoy or a loss of signal."""
    firsts = np.flatnonzero(block["det_first"])
    drops = np.flatnonzero(block["det_drop"])
    if kind == "decoy":
        decoy = gen.DECOY_BLOCK
        found = [index for index in firsts if (int(block["det_tag"][index]) - decoy + 1) % 256 <= 2]
        detection = found[0] if found else None
    else:
        flagged = np.flatnonzero(block["los"])
        before = firsts[firsts < flagged[0]] if flagged.size else []
        detection = before[-1] if len(before) else None
    if detection is None:
        return None, None, None
    later = drops[drops > detection]
    drop = int(later[0]) if later.size else None
    after = firsts[firsts > (drop if drop is not None else detection)]
    return int(detection), drop, int(after[0]) if after.size else None


def compare_pilot_errors(lines, out, span, llr_blocks):
    """No pilot error counted from a withdrawn frame position, and CNT_PILOT_ERR_* equal to the model."""
    seen = {name: int(value) for name, value in re.findall(r"monitor (\w+) (\d+)", "\n".join(lines))}
    if "CNT_PILOT_ERR_X" not in seen or not (out / "model_mon.txt").exists():
        print("withdrawal: the pilot error counter reads or model_mon.txt are missing")
        return False
    rows = model_monitor(out / "model_mon.txt")
    aligned = all(row["tag"] == index & 0xFF for index, row in enumerate(rows))
    counted = [sum(row["errors"]) for row in rows[span[0]:span[1]]]
    ok = aligned and not any(counted)
    print(f"withdrawal: {sum(counted)} pilot errors counted over blocks {span[0]} to {span[1] - 1} (model), none "
          "expected" + (" met" if ok else " MISSED") + ("" if aligned else ", model_mon.txt NOT in block order"),
          flush=True)

    # Pilot errors count per cycle, so blocks still inside rk_demap may already be counted
    for pol, name in ((0, "CNT_PILOT_ERR_X"), (1, "CNT_PILOT_ERR_Y")):
        sums = [sum(row["errors"][pol] for row in rows[:count]) for count in range(llr_blocks, llr_blocks + 3)]
        same = seen[name] in sums
        ok &= same
        print(f"withdrawal: {name} {seen[name]} (model {sums[0]} to {sums[-1]})" + ("" if same else " DIFFER"),
              flush=True)
    return ok


def check_withdrawal(out, events, entry, block_beats, compared, lines):
    """A lock taken at a first detection falls once when its confirmation fails or a loss of signal closes it."""
    block = events["block"]
    kind = entry["withdraw"]
    detection, drop, relock = withdrawn_detection(block, kind)
    if detection is None or drop is None:
        wanted = "detection of the decoy" if kind == "decoy" else "first detection before the loss of signal"
        print(f"withdrawal: the model has no {wanted} or no drop after it (first detections "
              f"{np.flatnonzero(block['det_first'])[:6].tolist()}, drops "
              f"{np.flatnonzero(block['det_drop'])[:6].tolist()})")
        return False
    training = detection - (detection - int(block["det_tag"][detection])) % 256
    print(f"withdrawal: first detection of training block {training} at block {detection}, drop at block {drop}, "
          f"next first detection at block {relock} (model)", flush=True)
    ok = True

    # Drop by the rule of its cause
    if kind == "decoy":
        met = training in range(gen.DECOY_BLOCK - 1, gen.DECOY_BLOCK + 2) and drop == detection + FRAME
        print(f"withdrawal: decoy at block {gen.DECOY_BLOCK}, dropped {drop - detection} blocks after its "
              f"detection, {FRAME} expected" + (" met" if met else " MISSED"), flush=True)
    else:
        flagged = int(np.flatnonzero(block["los"])[0])
        met = detection + APPLY_BLOCKS < flagged < detection + FRAME and drop == flagged
        print(f"withdrawal: loss of signal from block {flagged}, {flagged - detection} blocks after the detection, "
              f"drop at block {drop}" + (" met" if met else " MISSED"), flush=True)
    ok &= met

    # Lock from the first detection until the withdrawal, and its fall
    lock = block["frame_lock"]
    held = lock[detection + APPLY_BLOCKS + 1:drop + APPLY_BLOCKS]
    met = held.size > 0 and bool(np.all(held))
    print(f"withdrawal: frame lock over blocks {detection + APPLY_BLOCKS + 1} to {drop + APPLY_BLOCKS - 1} "
          f"{'held' if met else 'NOT held'} ({int(np.sum(held))} of {held.size} blocks, model), a lock taken at the "
          f"first detection" + (" met" if met else " MISSED"), flush=True)
    ok &= met
    end = relock + APPLY_BLOCKS if relock is not None else len(lock)
    fallen = lock[drop + APPLY_BLOCKS + 1:end + 1]
    met = fallen.size > 0 and not np.any(fallen)
    print(f"withdrawal: frame lock " + ("clear" if met else "NOT clear") + f" from block {drop + APPLY_BLOCKS + 1} "
          f"to the next lock at block {end} (model)" + (" met" if met else " MISSED"), flush=True)
    ok &= met
    losses = int(np.sum(block["frame_loss_event"][detection:end]))
    met = losses == 1
    print(f"withdrawal: {losses} frame losses counted from the detection to the next lock (model), one expected"
          + (" met" if met else " MISSED"), flush=True)
    ok &= met

    # Nothing that needs a trusted frame position acts on the withdrawn one. A first detection may give rk_cpr
    # the coarse word of its own peak, which takes effect 96 blocks after its block (doc/sync.rst)
    model = np.load(out / "model_units.npz")
    words = model["words"][(model["words"][:, 0] >= detection) & (model["words"][:, 0] <= drop + APPLY_BLOCKS)]
    first_words = (words[:, 1] - words[:, 0] - FIRST_WORD_BLOCKS) % 256 == 0
    slips = int(np.sum(block["cycle_slip"][detection + APPLY_BLOCKS:drop + APPLY_BLOCKS + SLIP_EFFECT_BLOCKS]))
    met = not np.count_nonzero(~first_words) and not slips
    print(f"withdrawal: {np.count_nonzero(~first_words)} frequency words besides the {np.count_nonzero(first_words)} "
          f"of first detections, and {slips} pilot slip decisions from the withdrawn frame position (model), none "
          f"expected" + (" met" if met else " MISSED"), flush=True)
    ok &= met

    ok &= compare_pilot_errors(lines, out, (detection + APPLY_BLOCKS + 1, drop + APPLY_BLOCKS + 1), compared)

    # The next training locks, is confirmed and holds to the end of the compared blocks
    rises = np.flatnonzero(lock[drop + APPLY_BLOCKS + 1:compared]) + drop + APPLY_BLOCKS + 1
    start = int(rises[0]) if rises.size else None
    met = (relock is not None and start is not None and bool(np.all(lock[start:compared]))
           and bool(np.any(block["frame_event"][relock:compared])))
    print(f"withdrawal: next first detection at block {relock}, frame lock from block {start} "
          + ("held" if met else "NOT held") + f" to block {compared - 1} with a confirmation (model)"
          + (" met" if met else " MISSED"), flush=True)
    ok &= met

    # The hardware shows what the model shows, by tag
    ok &= compare_withdrawal_units(out, events, block_beats)
    return ok


def print_false_rate():
    """False-detection rate of the frame search at the reset threshold on random data."""
    sys.path.insert(0, str(ROOT / "dv" / "unit" / "sync"))
    import probability

    position, deviation = probability.false_detection()
    print(f"false detection: threshold 0x{probability.THRESH:x} (metric {probability.METRIC}), data deviation "
          f"{deviation:.1f} per part, {position:.1e} per position and at most {probability.POSITIONS * position:.1e} "
          "per frame of random data", flush=True)


def budget_worst_block(acq_log2):
    """Training block r of the worst training position in the acquisition budget of doc/specification.rst."""
    text = (ROOT / "doc" / "specification.rst").read_text()
    parts = text.split("\nAcquisition budget\n")
    if len(parts) < 2:
        return None
    preset = re.search(r'"Feed-forward timing estimate[^"]*", 32 \+ 50, (\d+), (\d+)', parts[1])
    worst = re.search(r'"Worst training position, training block ``r``[^"]*", \d+, (\d+), (\d+)', parts[1])
    if preset is None or worst is None:
        return None

    # The table gives the reset ACQ_LOG2 of 5 and the 7 of the impaired channel
    if acq_log2 == 7:
        return int(worst.group(2))
    return int(worst.group(1)) + 2 ** acq_log2 - 32


def check_worst_position(events, plan):
    """The first detection of the model is the training at the worst position of the acquisition budget."""
    worst = budget_worst_block(plan["acq_log2"] or 5)
    if worst is None:
        print("worst position: the acquisition budget of doc/specification.rst was not parsed")
        return False
    detections = first_detections(events)
    found = ", ".join(f"training block {training} at block {detection}" for detection, training, _ in detections[:3])
    met = bool(detections) and abs(detections[0][1] - worst) <= 1
    print(f"worst position: the budget puts training block r at block {worst} with ACQ_LOG2 {plan['acq_log2']}, "
          f"the case trains at block {gen.WORST_BLOCK} and every {FRAME} blocks before and after it, the model's "
          f"first detections are {found or 'none'}" + (" met" if met else " MISSED"), flush=True)
    return met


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

    # Take the events that gen.py placed on the model's acquisition
    if gen.CASES[args.case].get("place"):
        for name in ("model_plan.txt", "model_channel.txt"):
            if not (out / name).exists():
                print(f"missing {name} in {out}")
                return 1
        plan.update({key: int(value) for key, value in (line.split() for line in
                                                          (out / "model_plan.txt").read_text().split("\n") if line)})
        placed = json.loads((out / "model_channel.txt").read_text())
        config = replace(config, los=tuple(tuple(item) for item in placed["los"]),
                         blank_trainings=tuple(placed["blank_trainings"]))
        if "false_training" in placed:
            config = replace(config, false_training=placed["false_training"], false_crossed=placed["false_crossed"])
    for name in ("llr.hex", "expect.hex", "events.txt", "channel.npz", "cd_table.hex", "model_tr.txt",
                 "model_events.txt"):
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
    generated_events = read_model_events((out / "model_events.txt").read_text().split("\n"))
    data = np.load(out / "channel.npz")
    cd_re, cd_im = gen.cd_bank(config, plan)
    controls = gen.bring_up_controls(plan, cd_re, cd_im)
    alternate = None
    if plan["flow"] == gen.FLOW_MATCHED_SWAP:
        path = out / "model_plan.txt"
        if not path.exists():
            print(f"missing model_plan.txt in {out}")
            return 1
        plan.update({key: int(value) for key, value in (line.split() for line in path.read_text().split("\n")
                                                          if line)})
        alternate = gen.matched_table(config, plan, plan["mf_freq_word"])
        logged = swap_block(commands)
        print(f"matched-filter swap: FREQ {plan['mf_freq_word']} planned at block {plan['mf_read_block']}, swap "
              f"at block {logged}, planned at block {plan['mf_swap_block']}", flush=True)
        if logged is None:
            print("matched-filter swap: events.txt holds no CD swap")
            ok = False
        elif logged >= gen.BER_COUNT_BLOCK:
            print(f"matched-filter swap: block {logged} lies at or after block {gen.BER_COUNT_BLOCK}, where the "
                  f"BER count starts")
            ok = False
    limits = {int(segment): int(block) for segment, block in LIMIT.findall("\n".join(lines))}

    # Log the update route of the model again in a rerun with the commands that the hardware tagged
    rerun_log = gen.record_update_route() if gen.CASES[args.case].get("upd_record") and commands else None
    (out / "model_upd_rerun.json").unlink(missing_ok=True)
    for segment in range(count):
        seen = beats.get(segment, [])
        if segment in limits:
            print(f"segment {segment}: compared up to block {limits[segment]}, where adaptation was frozen "
                  f"for the weight read", flush=True)
            seen = seen[:limits[segment] * args.block_beats]
        matches = [match for match in commands if int(match.group(2)) == segment]
        label = f"segment {segment}"
        want = generated
        status = model_tr
        model_events = generated_events
        if matches:
            events = [event for match in matches for event in command_events(match, plan, cd_re, cd_im, alternate)]
            names = " and ".join(f"{match.group(1)} at block {match.group(4)}" for match in matches)
            print(f"model rerun of segment {segment} with {names}", flush=True)
            blocks = gen.model_blocks(data["adc"], controls, events, record=("llr", "groups"))
            want = expected_beats(gen.expect_lines(blocks, args.block_beats))
            model_events = read_model_events(gen.event_lines(gen.model_blocks.records))
            status = [(int(s["stuff_event"]), int(s["tr_slip_event"])) for s in gen.model_blocks.status]
            label += f" after {names}"
        ok &= compare_beats(seen, want, args.block_beats, label)
        needed = plan["blocks"] if segment == count - 1 else plan["event_block"]
        if len(seen) < needed * args.block_beats:
            print(f"{label}: {len(seen) // args.block_beats} blocks seen, the plan asks for {needed}")
            ok = False

    if rerun_log is not None:
        gen.save_update_route(out / "model_upd_rerun.json", rerun_log, gen.model_blocks.status)

    # Counters run from the last reset or CNT_CLEAR, which starts the last segment
    ok &= compare_counters(lines, status)
    llr_blocks = len(beats.get(count - 1, [])) // args.block_beats
    ok &= compare_events(lines, model_events, llr_blocks, args.lane_samples, sticky=count == 1,
                         limit=limits.get(count - 1))

    # Monitor and tap readout
    if args.case in MONITOR_CASES:
        llr_blocks = len(beats.get(count - 1, [])) // args.block_beats
        ok &= compare_monitor(lines, out, config, llr_blocks)
    if plan["tap_read"]:
        ok &= compare_taps(out, cd_re, cd_im, lines)

    # Bit-identical builds
    if args.case == "full_width" and args.lane_samples != 16:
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
    entry = gen.CASES[args.case]
    if entry.get("accounting"):
        ok &= check_accounting(lines, segments[last], out, config)
    if entry.get("slips"):
        ok &= check_slips(lines, segments[last], out, config, model_tr)
        ok &= check_long_run(segments[last], out, config, entry, args.block_beats)
    if entry.get("acquire"):
        locked = report_acquisition(lines, plan, out, config, model_events)
        # Blocks after a compare limit run under the freeze of the weight read, which a rotating channel mixes
        separate = check_polarizations(segments[last][:limits.get(last)], out, config)
        if entry["acquire"] == 1:
            ok &= locked and separate
    if entry.get("weights") and not entry.get("fold_check"):
        ok &= check_response(out, config, plan, lines, args.block_beats)

    # Quarter turns under confirmed frame lock against the counted slips, judged unless the case prints them only
    turns = check_quarter_turns(segments[last], out, config, model_events, limits.get(last))
    if entry.get("turns", 1):
        ok &= turns
    else:
        print("quarter turns: printed only, not judged in this case (reason in dv/top/gen.py)", flush=True)

    # Timing loop on a clean line and the confirmed lock behind the decision-directed error
    if entry.get("tr_settle"):
        ok &= check_timing_settle(lines, args.lane_samples)
    if entry.get("conf_check"):
        ok &= check_confirmed_windows(out)

    # Placed events, read back from the model
    if entry.get("place") == "reset":
        ok &= check_reset_placement(lines, generated_events, plan)
        ok &= check_reset_reports(lines, out, model_events)
    if entry.get("place") in ("freeze_take", "freeze_refuse"):
        ok &= check_freeze_report(commands, model_events, entry["place"])
    if entry.get("place") == "blank":
        ok &= check_second_detection(model_events, len(segments[last]))
    if entry.get("place") == "los":
        ok &= check_los_placement(model_events, config)
    if entry.get("withdraw"):
        if entry["withdraw"] == "decoy":
            print_false_rate()
        ok &= check_withdrawal(out, model_events, entry, args.block_beats, len(segments[last]), lines)
    if args.case.endswith("_worst"):
        ok &= check_worst_position(model_events, plan)
    if entry.get("identity_check"):
        ok &= check_identity(model_events)
    if entry.get("lock_gap"):
        ok &= check_lock_gap(commands, model_events)

    # Training-derived swap, missed detection, fold pairs, quadrants and relock
    if entry.get("hest_swap") and not entry.get("swap_judge"):
        swap = first_swap(out, len(segments[last])) if entry.get("upd_record") else None
        ok &= check_hest_swap(out, model_events, swap)
    if entry.get("upd_record") and entry.get("hest_swap"):
        ok &= check_hest_stimulus(out, entry, model_events, swap)
    if entry.get("swap_judge"):
        ok &= check_swap_windows(lines, segments[last], out, config, model_events, entry)
    if entry.get("hest_reference"):
        llr_blocks = len(beats.get(count - 1, [])) // args.block_beats
        ok &= check_hest_reference(lines, segments[last], out, config, model_events, llr_blocks, args.lane_samples)
    if plan["hest"]:
        # Print the estimates reported within the compared run, whose LLR blocks trail the model blocks
        delay = len(generated_events["block"]["hest_start"]) - len(generated) // args.block_beats
        print_estimates(model_events, limits.get(last, len(segments[last])) + delay)
    if entry.get("upd_record") and not entry.get("hest_swap"):
        ok &= check_update_routes(out, entry)
    if "training_position" in entry:
        ok &= check_training_position(segments[last], entry["training_position"])
    if entry.get("missed_block"):
        ok &= check_missed(model_events, entry["missed_block"])
    if entry.get("fold_check"):
        ok &= check_fold(out, lines, limits.get(last))
    if entry.get("quadrant"):
        after = max((int(match.group(4)) for match in commands), default=None)
        right = check_quadrants(segments[last], out, config, model_events, after)
        if entry["quadrant"] == 1:
            ok &= right
    if entry.get("relock"):
        ok &= check_relock(commands, model_events, lines, segments[last], out, config)
    if entry.get("ber"):
        # Count the BER point on the hardware alone; ber.py adds the floating-point model
        begin = gen.BER_COUNT_BLOCK
        measured = hardware_ber(segments[last], load_channel(out, config), config, begin)
        if measured is None:
            print(f"BER point: no frame start in the LLR stream by block {begin}, where the count starts")
            ok = False
        else:
            errors, total = measured
            (out / "ber.txt").write_text(f"{config.modulation} {config.esn0_db} {config.rotation_rate:g} "
                                         f"{errors:g} {total} {begin} {len(segments[last])}\n")
            enough = errors >= gen.BER_ERRORS
            print(f"BER point: {errors:g} errors in {total} bits (BER {errors / total:.3e}) at Es/N0 "
                  f"{config.esn0_db} dB, counted from block {begin} to block {len(segments[last])}, "
                  f"{gen.BER_ERRORS} needed " + ("" if enough else "MISSED"), flush=True)
            ok &= enough
    elif args.case.startswith("awgn_"):
        report_ber(out, segments[last], plan, config)
    elif entry.get("ber_print"):
        ok &= report_point_ber(out, segments[last], plan, config)
    elif entry.get("upd_record") and not entry.get("hest_swap"):
        ok &= dd_ber(out, segments[last], config)
    elif config.switch_symbol is None:
        # Leave the BER to the AWGN and BER cases, because the two reference receivers take minutes
        print("BER not measured: reported by the AWGN and BER cases only")
    else:
        print("BER not measured: the modulation changes within the run")
    print(run_time(out))
    print("check " + ("passed" if ok else "FAILED"))
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
