#!/usr/bin/env python3
"""Check the frame search events against the frame layout of the stimulus"""

import argparse
import json
import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cases  # noqa: E402
import model_compare  # noqa: E402

BLOCK = 120
FRAME = 128 * BLOCK
LOCK_EFFECT = 24
FREQ_EFFECT = 64
FIRST_FREQ_EFFECT = 96
MEASURE_GAP = 64
DECISION_GAP = 23


def crossed(expect, last):
    """Whether the training ending at symbol ``last`` arrives on the exchanged outputs."""
    if expect["swap"]:
        return True
    if last < expect.get("mixed_end", 0):
        return last // BLOCK in expect["mixed_crossed"]
    return expect.get("exchange_block") is not None and last // BLOCK < expect["exchange_block"]


def detections(expect, want_crossed=False):
    """Block and index of every training end that the search must find, from the layout."""
    found = {}
    for index in range(expect["frames"]):
        last = expect["start"] + index * FRAME + 239
        if expect["training"][index] and crossed(expect, last) == want_crossed:
            found[last // BLOCK] = last % BLOCK
    if want_crossed:
        return found
    if expect.get("false_copy") is not None:
        last = expect["false_copy"] + 239
        found[last // BLOCK] = last % BLOCK
    return found


def position(block, index):
    if index < BLOCK - 1:
        return index + 1, (block - 2) % 256
    return 0, (block - 1) % 256


def expected_events(expect):
    """Lock changes, counter events, reports, words and fine blocks from the lock rules, block by block."""
    events = {"lock": [], "conf": [], "frame": [], "miss": [], "loss": [], "fine": [], "det": [], "drop": [],
              "exchange": [], "words": []}
    found = detections(expect)
    found_crossed = detections(expect, want_crossed=True)
    exchange_block = None
    flagged = set(expect.get("restarts", [])) | set(expect.get("holds", []))
    first_origin = expect["start"] // BLOCK
    state = "search"
    misses = 0
    x_block = x_index = None
    decisions = []
    lock = conf = False
    conf_from = conf_until = None
    measure_end = word_end = None

    def decide(block, value, confirmed=False):
        nonlocal lock, conf
        if value != lock:
            events["lock"].append((int(value), block + LOCK_EFFECT))
        if confirmed != conf:
            events["conf"].append((int(confirmed), block + LOCK_EFFECT))
        lock, conf = value, confirmed
        decisions.append(block)

    def first(block, index):
        nonlocal state, x_block, x_index, measure_end, word_end
        events["det"].append((block, *position(block, index), 0))
        if measure_end is None:
            measure_end = block + MEASURE_GAP
            if word_end is None:
                word_end = block + FIRST_FREQ_EFFECT
                events["words"].append((block, "coarse", word_end % 256))
        state, x_block, x_index = "confirm", block + 128, index
        decide(block, True)

    for block in range(expect["blocks"] - 1):
        opened = len([d for d in decisions if 1 <= block - d <= DECISION_GAP]) <= 1
        if block == measure_end:
            measure_end = None
        ends = word_end

        # A restart or hold takes the block's result, drops lock with the decision delay and
        # withdraws a pending first detection
        if block in flagged:
            if state == "lock":
                events["loss"].append(block)
                word_end = block + LOCK_EFFECT + FREQ_EFFECT
                decide(block, False)
                conf_until = block + LOCK_EFFECT
            if state == "confirm":
                events["drop"].append(block)
                events["loss"].append(block)
                decide(block, False)
            state = "search"
            misses = 0
            index = None
            match = False
        else:
            index = found.get(block)
            match = block == x_block and index == x_index
        if index is not None and (state == "lock" or not opened) and not match:
            index = None
        # A crossed training is a first detection only once the last exchange has reached its block
        if block == exchange_block:
            exchange_block = None
        crossed_first = (block not in flagged and state != "lock" and index is None and exchange_block is None
                         and block in found_crossed and opened)
        if crossed_first:
            index = found_crossed[block]
            exchange_block = block + cases.EXCHANGE_EFFECT
            events["exchange"].append(exchange_block % 256)
        if block in flagged:
            pass
        elif state == "search":
            if index is not None:
                first(block, index)
        elif state == "confirm":
            if match and not crossed_first:
                events["det"].append((block, *position(block, index), 1))
                events["frame"].append(block)
                events["words"].append((block, "coarse", (block + FREQ_EFFECT) % 256))
                decide(block, True, True)
                conf_from, conf_until = block + LOCK_EFFECT + 1, None
                state, x_block, misses = "lock", block + 128, 0
            elif index is not None:
                events["drop"].append(block)
                first(block, index)
            elif block == x_block:
                events["drop"].append(block)
                events["loss"].append(block)
                decide(block, False)
                state = "search"
        elif block == x_block:
            x_block += 128
            if match:
                events["det"].append((block, *position(block, index), 1))
                events["frame"].append(block)
                misses = 0
            else:
                events["miss"].append(block)
                misses += 1
                if misses >= cases.MISS_LIMIT:
                    events["loss"].append(block)
                    word_end = block + LOCK_EFFECT + FREQ_EFFECT
                    decide(block, False)
                    conf_until = block + LOCK_EFFECT
                    state = "search"
        decisions = [d for d in decisions if block - d < DECISION_GAP]
        if ends == block and word_end == ends:
            word_end = None

        # A fine estimate needs every reference of a frame with confirmed lock held and no flagged block
        origin = block - 127
        if origin >= first_origin and (origin - first_origin) % 128 == 0 and conf_from is not None:
            clean = not any(origin <= item <= block for item in flagged)
            if conf_from <= origin and (conf_until is None or conf_until >= block) and clean:
                events["fine"].append(block)
                events["words"].append((block, "fine", (block + FREQ_EFFECT) % 256))
    return events


def true_word(expect, block):
    frame_index = min(max((block * BLOCK - expect["start"]) // FRAME, 0), expect["frames"] - 1)
    return expect["freq"][frame_index] / 64e9 * 2 ** 23


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default=cases.DEFAULT)
    args = parser.parse_args()
    out = Path(args.out)
    expect = json.loads((out / "expect.json").read_text())
    # At 45 degrees either pairing is right, so the model's choice is taken for mixed trainings
    model = model_compare.model_events(out, cases)
    expect["mixed_crossed"] = [(tag - cases.EXCHANGE_EFFECT) % 256 for tag in model["exchange"]]
    if expect.get("mixed_end", 0) > expect["start"]:
        print(f"check: mixed trainings crossed in blocks {expect['mixed_crossed']}")
    want = expected_events(expect)
    seen = {"lock": [], "conf": [], "frame": [], "miss": [], "loss": [], "freq": [], "det": [], "drop": [],
            "peak": [], "end": [], "exchange": [], "response": []}
    for line in open(out / "events.txt"):
        fields = line.split()
        seen[fields[0]].append([int(v) for v in fields[1:]])
    failures = []

    # Drop lock changes due at blocks after the last block driven
    driven = seen["end"][-1][0] if seen["end"] else expect["blocks"]
    for kind in ("lock", "conf"):
        want[kind] = [(value, block) for value, block in want[kind] if block < driven]
    sym = expect["start"] % BLOCK
    ref = (expect["start"] // BLOCK) % 128
    print(f"check: frame_sym {sym}, frame_ref_tag {ref} mod 128")

    # Lock changes at their effect block with the frame position
    got_lock = [(v[0], v[1]) for v in seen["lock"]]
    print(f"check: lock changes {got_lock}, expected {want['lock']}")
    if got_lock != want["lock"]:
        failures.append(f"lock changes {got_lock}, expected {want['lock']}")
    got_conf = [(v[0], v[1]) for v in seen["conf"]]
    print(f"check: confirmed lock changes {got_conf}, expected {want['conf']}")
    if got_conf != want["conf"]:
        failures.append(f"confirmed lock changes {got_conf}, expected {want['conf']}")
    for value, block, got_sym, got_ref in seen["conf"]:
        if value and (got_sym != sym or (got_ref - ref) % 128 != 0):
            failures.append(f"confirmed lock at block {block} reports sym {got_sym} ref {got_ref}")

    # Counter events in order
    for kind in ("frame", "miss", "loss", "drop"):
        count = len(seen[kind])
        print(f"check: {count} {kind} events, expected {len(want[kind])}")
        if count != len(want[kind]):
            failures.append(f"{count} {kind} events, expected {len(want[kind])}")

    # Detection reports with their position and latency
    got_det = [tuple(v[:3]) for v in seen["det"]]
    want_det = [tuple(v[1:]) for v in want["det"]]
    print(f"check: detection reports {got_det}, expected {want_det}")
    if got_det != want_det:
        failures.append(f"detection reports {got_det}, expected {want_det}")
    ends = {block: cycle for block, cycle in seen["end"]}
    latencies = []
    for report, expected in zip(seen["det"], want["det"]):
        if expected[0] in ends:
            latencies.append(report[4] - ends[expected[0]] - 1)
    for (block, cycle), expected in zip(seen["drop"], want["drop"]):
        if expected in ends:
            latencies.append(cycle - ends[expected] - 1)
    if latencies:
        print(f"check: report latency {min(latencies)} to {max(latencies)} clock edges "
              f"(bound {cases.REPORT_LATENCY})")
        if max(latencies) > cases.REPORT_LATENCY:
            failures.append(f"report latency {max(latencies)} over {cases.REPORT_LATENCY}")

    # Peaks of first detections after their report
    peak_latencies = []
    for tag, _, _, _, cycle in seen["peak"]:
        reports = [v[4] for v in seen["det"] if v[1] == tag and v[2] == 0 and v[4] < cycle]
        if not reports:
            failures.append(f"peak for tag {tag} without a first detection before it")
            continue
        peak_latencies.append(cycle - max(reports))
    if peak_latencies:
        bound = cases.PEAK_LATENCY[args.block_beats]
        print(f"check: {len(peak_latencies)} peaks, {min(peak_latencies)} to {max(peak_latencies)} cycles "
              f"after their report (bound {bound})")
        if max(peak_latencies) > bound:
            failures.append(f"peak latency {max(peak_latencies)} over {bound}")

    # Blind response of every peak, its pairing from the frame layout and its angle from the stimulus
    print(f"check: {len(seen['response'])} blind responses for {len(seen['peak'])} peaks")
    if len(seen["response"]) != len(seen["peak"]):
        failures.append(f"{len(seen['response'])} blind responses for {len(seen['peak'])} peaks")
    turn = expect.get("phase", 0.0) * 1024 / (2 * math.pi)
    for tag, crossed, angle, _, cycle in seen["response"]:
        peaks = [v[4] for v in seen["peak"] if v[0] == tag and v[4] < cycle]
        if not peaks or cycle - max(peaks) > cases.RESPONSE_LATENCY:
            failures.append(f"blind response for tag {tag} not within {cases.RESPONSE_LATENCY} cycles of its peak")
            continue
        # The report comes within 15 blocks of its training, well ahead of the exchange block
        block = next(v[3] for v in seen["det"] if v[1] == tag and v[2] == 0)
        exchanged = expect["exchange_block"] is not None and block < expect["exchange_block"]
        want_crossed = int(bool(expect["swap"]) != exchanged)
        error = (angle - (turn if want_crossed else -turn) + 512) % 1024 - 512
        print(f"check: blind response tag {tag} crossed {crossed} angle {angle}, "
              f"{cycle - max(peaks)} cycles after its peak, angle error {error:.1f}")
        if crossed != want_crossed:
            failures.append(f"blind response for tag {tag} crossed {crossed}, expected {want_crossed}")
        if expect["mixed_end"] <= expect["start"] and abs(error) > cases.RESPONSE_BOUND:
            failures.append(f"blind response angle {angle} for tag {tag} off by {error:.1f}")

    # Row exchanges requested on crossed trainings
    got_exchange = [v[0] for v in seen["exchange"]]
    print(f"check: exchange tags {got_exchange}, expected {want['exchange']}")
    if got_exchange != want["exchange"]:
        failures.append(f"exchange tags {got_exchange}, expected {want['exchange']}")
    for tag, block in seen["exchange"]:
        if (tag - block) % 256 <= 0 or (tag - block) % 256 > cases.EXCHANGE_EFFECT:
            failures.append(f"exchange for tag {tag} requested at block {block}, after its block")

    # Frequency words in the order they are measured, each before its block
    sources = want["words"]
    want_tags = [tag for _, _, tag in sources]
    got_tags = [v[1] for v in seen["freq"]]
    print(f"check: freq tags {got_tags}, expected {want_tags}")
    if got_tags != want_tags:
        failures.append(f"freq tags {got_tags}, expected {want_tags}")
    for (word, tag, block), (source, kind, _) in zip(seen["freq"], sources):
        bound = cases.COARSE_BOUND if kind == "coarse" else cases.FINE_BOUND
        error = word - true_word(expect, source)
        print(f"check: {kind} word {word} for tag {tag} at block {block}, error {error:.1f} (bound {bound})")
        if abs(error) > bound:
            failures.append(f"word {word} for tag {tag} off by {error:.1f}, bound {bound}")
        if (tag - block) % 256 == 0 or (tag - block) % 256 > 128:
            failures.append(f"word for tag {tag} presented at block {block}, after its block")

    # Same events, words and reports as the transaction-level model
    mine = {"lock": got_lock, "conf": got_conf, "frame": len(seen["frame"]), "miss": len(seen["miss"]),
            "loss": len(seen["loss"]), "freq": [(v[0], v[1]) for v in seen["freq"]],
            "det": got_det, "drop": len(seen["drop"]), "peak": [tuple(v[:3]) for v in seen["peak"]],
            "exchange": got_exchange, "response": [tuple(v[:3]) for v in seen["response"]]}
    for key in mine:
        if mine[key] != model[key]:
            failures.append(f"{key} differs from rk_model.sync: {mine[key]} against {model[key]}")
    if all(mine[key] == model[key] for key in mine):
        print("check: lock changes, events, reports and words identical to rk_model.sync")

    for failure in failures:
        print("FAIL " + failure)
    if failures:
        return 1
    print("check: all checks held")
    return 0


if __name__ == "__main__":
    sys.exit(main())
