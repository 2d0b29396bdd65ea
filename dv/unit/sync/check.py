#!/usr/bin/env python3
"""Check the frame search events against the frame layout of the stimulus"""

import argparse
import json
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parent))
import cases  # noqa: E402
import model_compare  # noqa: E402

BLOCK = 120
FRAME = 128 * BLOCK
LOCK_EFFECT = 24
FREQ_EFFECT = 64


def expected_events(expect):
    """Lock, frame, miss and loss events from the detection rule, one detection per training."""
    events = {"lock": [], "frame": [], "miss": [], "loss": [], "fine": []}
    state = "search"
    misses = 0
    locked_since = None
    index = 0
    while (expect["start"] + index * FRAME + 239) // BLOCK < expect["blocks"] - 1:
        last = expect["start"] + index * FRAME + 239
        block = last // BLOCK
        present = index < expect["frames"] and expect["training"][index]
        found = present and not expect["swap"]
        index += 1
        if state == "search":
            if found:
                state = "confirm"
        elif state == "confirm":
            if found:
                state = "lock"
                misses = 0
                events["frame"].append(block)
                events["lock"].append((1, block + LOCK_EFFECT))
                locked_since = block + LOCK_EFFECT
            else:
                state = "search"
        else:
            if found:
                events["frame"].append(block)
                misses = 0
            else:
                events["miss"].append(block)
                misses += 1
                if misses >= cases.MISS_LIMIT:
                    events["loss"].append(block)
                    events["lock"].append((0, block + LOCK_EFFECT))
                    state = "search"
                    locked_since = None
        # A fine estimate needs every reference of the frame after lock is applied
        origin_block = (expect["start"] + (index - 1) * FRAME) // BLOCK
        if locked_since is not None and locked_since <= origin_block:
            if origin_block + 127 < expect["blocks"]:
                lost = [b for v, b in events["lock"] if v == 0 and b > locked_since]
                if not lost or lost[0] > origin_block + 127:
                    events["fine"].append(origin_block + 127)
    return events


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default=cases.DEFAULT)
    args = parser.parse_args()
    out = Path(args.out)
    expect = json.loads((out / "expect.json").read_text())
    want = expected_events(expect)
    seen = {"lock": [], "frame": [], "miss": [], "loss": [], "freq": []}
    for line in open(out / "events.txt"):
        fields = line.split()
        values = [int(v) for v in fields[1:]]
        seen[fields[0]].append(values)
    failures = []
    true_word = expect["freq"] / 64e9 * 2 ** 23
    sym = expect["start"] % BLOCK
    ref = (expect["start"] // BLOCK) % 128
    print(f"check: frame_sym {sym}, frame_ref_tag {ref} mod 128, true word {true_word:.1f}")

    # Lock changes at their effect block with the frame position
    got_lock = [(v[0], v[1]) for v in seen["lock"]]
    print(f"check: lock changes {got_lock}, expected {want['lock']}")
    if got_lock != want["lock"]:
        failures.append(f"lock changes {got_lock}, expected {want['lock']}")
    for value, block, got_sym, got_ref in seen["lock"]:
        if value and (got_sym != sym or (got_ref - ref) % 128 != 0):
            failures.append(f"lock at block {block} reports sym {got_sym} ref {got_ref}")

    # Counter events in order
    for kind in ("frame", "miss", "loss"):
        count = len(seen[kind])
        print(f"check: {count} {kind} events, expected {len(want[kind])}")
        if count != len(want[kind]):
            failures.append(f"{count} {kind} events, expected {len(want[kind])}")

    # Frequency words: coarse first after each lock, then fine
    coarse_tags = [(b - LOCK_EFFECT + FREQ_EFFECT) % 256 for v, b in want["lock"] if v == 1]
    fine_tags = [(b + FREQ_EFFECT) % 256 for b in want["fine"]]
    got_tags = [v[1] for v in seen["freq"]]
    print(f"check: freq tags {got_tags}, coarse {coarse_tags}, fine {fine_tags}")
    if sorted(got_tags) != sorted(coarse_tags + fine_tags):
        failures.append(f"freq tags {got_tags}, expected {coarse_tags + fine_tags}")
    for word, tag, block in seen["freq"]:
        bound = cases.COARSE_BOUND if tag in coarse_tags else cases.FINE_BOUND
        error = word - true_word
        print(f"check: word {word} for tag {tag} at block {block}, error {error:.1f} (bound {bound})")
        if abs(error) > bound:
            failures.append(f"word {word} for tag {tag} off by {error:.1f}, bound {bound}")

    # Same events and words as the transaction-level model
    model = model_compare.model_events(out, cases)
    mine = {"lock": got_lock, "frame": len(seen["frame"]), "miss": len(seen["miss"]),
            "loss": len(seen["loss"]), "freq": [(v[0], v[1]) for v in seen["freq"]]}
    for key in ("lock", "frame", "miss", "loss", "freq"):
        if mine[key] != model[key]:
            failures.append(f"{key} differs from rk_model.sync: {mine[key]} against {model[key]}")
    if all(mine[key] == model[key] for key in mine):
        print("check: lock changes, events and words identical to rk_model.sync")

    for failure in failures:
        print("FAIL " + failure)
    if failures:
        return 1
    print("check: all checks held")
    return 0


if __name__ == "__main__":
    sys.exit(main())
