#!/usr/bin/env python3
"""Compare the frame search events of the two builds"""

import argparse
import sys
from collections import Counter
from pathlib import Path

# Fields of each event that both builds must give alike, and the field of the input block
CONTENT = {
    "lock": (slice(1, 2), slice(3, 5), 2),
    "conf": (slice(1, 2), slice(3, 5), 2),
    "frame": (slice(0, 0), slice(0, 0), 1),
    "miss": (slice(0, 0), slice(0, 0), 1),
    "loss": (slice(0, 0), slice(0, 0), 1),
    "det": (slice(1, 4), slice(0, 0), 4),
    "peak": (slice(1, 4), slice(0, 0), 4),
    "response": (slice(1, 4), slice(0, 0), 4),
    "drop": (slice(0, 0), slice(0, 0), 1),
    "exchange": (slice(1, 2), slice(0, 0), 2),
    "freq": (slice(1, 3), slice(0, 0), 3),
}


def load(out):
    """Events in order as (kind, content), and the input block of each."""
    events = []
    blocks = []
    for line in open(out / "events.txt"):
        fields = line.split()
        kind = fields[0]
        if kind == "end":
            continue
        if kind not in CONTENT:
            raise SystemExit(f"compare: unknown event line {line.strip()!r}")
        first, second, block = CONTENT[kind]
        fields = [kind] + [int(v) for v in fields[1:]]
        events.append((kind, tuple(fields[first]) + tuple(fields[second])))
        blocks.append(int(fields[block]))
    return events, blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--reduced", required=True, help="output folder of the 16/4 run")
    parser.add_argument("--full", required=True, help="output folder of the 160/1 run")
    args = parser.parse_args()

    # Compare each kind of event in order, without the input block and cycle where it was
    # seen, because the kinds come out with different latencies in the two builds
    small, small_blocks = load(Path(args.reduced))
    wide, wide_blocks = load(Path(args.full))
    print(f"compare: {len(small)} events at 16, {len(wide)} at 160 "
          f"({dict(Counter(kind for kind, _ in small))} at 16)")
    failed = False
    for kind in CONTENT:
        left = [content for name, content in small if name == kind]
        right = [content for name, content in wide if name == kind]
        for index, (one, other) in enumerate(zip(left, right)):
            if one != other:
                print(f"compare: {kind} event {index} differs: {one} at 16, {other} at 160")
                failed = True
                break
        if len(left) != len(right):
            print(f"compare: {len(left)} {kind} events at 16 and {len(right)} at 160")
            failed = True

    # Report how many blocks later the full width saw each kind of event
    shifts = {}
    for (kind, _), left, right in zip(small, small_blocks, wide_blocks):
        shifts.setdefault(kind, set()).add(right - left)
    for kind, values in sorted(shifts.items()):
        print(f"compare: {kind} seen {sorted(values)} blocks later at 160")
    if not failed:
        print("compare: every event equal in content and in order within its kind")
    print("compare: FAIL" if failed else "compare: PASS")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
