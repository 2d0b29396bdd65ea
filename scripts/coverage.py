#!/usr/bin/env python3
"""RTL coverage of a COVERAGE=1 test run."""

import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = Path(os.environ.get("BUILD", ROOT / "build"))
EXCLUSIONS = ROOT / "dv" / "coverage_exclusions.txt"
TARGET = 90.0

UNITS = ["rk_ingest", "rk_tr", "rk_cdc", "rk_fft", "rk_mimo", "rk_upd", "rk_cdiv", "rk_sync", "rk_cpr",
         "rk_demap", "rk_ctl", "rk_ram", "rk_rx", "shared"]

# Modules outside the naming of their unit
OWNERS = {"rk_tag_flags": "rk_rx", "rk_recip": "rk_cdiv", "rk_mul": "shared", "rk_cmul": "shared",
          "rk_rsat": "shared", "rk_delay": "shared", "rk_delay_ctl": "shared", "rk_rebeat": "shared"}

POINT = re.compile(r"^C '(.*)' (\d+)$")
COVER = re.compile(r"^\s*(\w+)\s*:\s*$\s*cover property", re.M)


def unit_of(path):
    """Unit of an RTL file, or None for testbench and checker code."""
    match = re.search(r"(?:^|/)rtl/(rk_\w+)\.v$", path)
    if not match:
        return None
    module = match.group(1)
    if module in OWNERS:
        return OWNERS[module]
    for unit in sorted(UNITS, key=len, reverse=True):
        if module == unit or module.startswith(unit + "_"):
            return unit
    return "shared"


def read_points(path, failures):
    """Yield (fields, count) of every point of a coverage data file."""
    for number, line in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not line or line.startswith("#"):
            continue
        match = POINT.match(line)
        if not match:
            failures.append(f"coverage.parse ({path}:{number})")
            continue
        fields = dict(item.split("\x02", 1) for item in match.group(1).split("\x01") if "\x02" in item)
        yield fields, int(match.group(2))


def line_numbers(fields):
    numbers = set()
    for part in fields.get("S", fields.get("l", "")).split(","):
        if "-" in part:
            first, last = part.split("-")
            numbers.update(range(int(first), int(last) + 1))
        elif part:
            numbers.add(int(part))
    return numbers


def read_exclusions(failures):
    """(file, first line, last line, reason) of each exclusion."""
    rules = []
    if not EXCLUSIONS.exists():
        failures.append("coverage.exclusions (file missing)")
        return rules
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        text = line.split("#", 1)[0].strip()
        if not text:
            continue
        parts = text.split(None, 2)
        if len(parts) == 3 and parts[1] == "function":
            span = function_lines(parts[0], *parts[2].split(None, 1))
            if span:
                rules.append((parts[0], *span))
                continue
        elif len(parts) == 3 and re.fullmatch(r"\d+(-\d+)?", parts[1]):
            first, _, last = parts[1].partition("-")
            rules.append((parts[0], int(first), int(last or first), parts[2]))
            continue
        failures.append(f"coverage.exclusions (line {number} names no lines, function or reason)")
    return rules


def function_lines(path, name, reason=""):
    """(first line, last line, reason) of a function of an RTL file, or None."""
    source = ROOT / path
    if not reason or not source.exists():
        return None
    first = None
    for number, line in enumerate(source.read_text().splitlines(), 1):
        if first is None and re.match(rf"\s*function\b[^;]*\b{name}\s*;", line):
            first = number
        elif first is not None and re.match(r"\s*endfunction\b", line):
            return first, number, reason
    return None


def excluded(rules, path, numbers):
    return any(path.endswith(rule[0]) and all(rule[1] <= n <= rule[2] for n in numbers) for rule in rules)


def main():
    results = BUILD / "results.txt"
    out = BUILD / "coverage"
    out.mkdir(parents=True, exist_ok=True)
    failures = []
    passes = []

    # Find the data file of every test of the run
    labels = []
    if results.exists():
        for line in results.read_text().splitlines():
            parts = line.split()
            if len(parts) == 2 and "@" in parts[1] and not parts[1].startswith("coverage."):
                labels.append(parts[1])
    if not labels:
        failures.append("coverage.data (no test results in the build folder)")
    files = {}
    for label in labels:
        name, lanes = label.rsplit("@", 1)
        path = BUILD / name / lanes / "coverage.dat"
        if path.exists():
            files[label] = path
        else:
            failures.append(f"coverage.data.{label}")
    print(f"== coverage of {len(files)} runs from {BUILD}")

    # Merge the runs and annotate the sources
    merged = out / "merged.dat"
    if files:
        subprocess.run(["verilator_coverage", "--write", str(merged), *map(str, files.values())], check=True,
                       stdout=subprocess.DEVNULL)
        subprocess.run(["verilator_coverage", "--annotate", str(out / "annotated"), str(merged)], check=True,
                       stdout=subprocess.DEVNULL, cwd=ROOT)
        print(f"merged data in {merged}, annotated sources in {out / 'annotated'}")

    # Sum the line and branch points of each unit over every instance
    rules = read_exclusions(failures)
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    dropped = 0
    if merged.exists() and files:
        for fields, count in read_points(merged, failures):
            unit = unit_of(fields.get("f", ""))
            if unit is None or fields.get("t") not in ("line", "branch"):
                continue
            path = fields["f"]
            numbers = line_numbers(fields)
            if excluded(rules, path, numbers):
                dropped += 1
                continue
            if fields["t"] == "line":
                for number in numbers:
                    key = (path, number)
                    lines[unit][key] = lines[unit].get(key, 0) + count
            else:
                key = (path, int(fields.get("l", 0)), fields.get("n"), fields.get("o"))
                branches[unit][key] = branches[unit].get(key, 0) + count
    print(f"{len(rules)} exclusions in {EXCLUSIONS.relative_to(ROOT)} remove {dropped} points")

    # Print the table and the uncovered points of each unit
    print(f"{'unit':<10} {'lines':>16} {'branches':>16}  verdict")
    with open(out / "uncovered.txt", "w") as listing:
        for unit in UNITS:
            if not lines[unit] and not branches[unit]:
                print(f"{unit:<10} {'no data':>16} {'no data':>16}  FAIL")
                failures.append(f"coverage.{unit}")
                continue
            figures = []
            for points in (lines[unit], branches[unit]):
                hit = sum(1 for count in points.values() if count)
                figures.append((hit, len(points), 100.0 * hit / len(points) if points else 100.0))
            good = all(figure[2] >= TARGET for figure in figures)
            text = [f"{hit}/{total} {share:5.1f}%" for hit, total, share in figures]
            print(f"{unit:<10} {text[0]:>16} {text[1]:>16}  {'PASS' if good else 'FAIL'}")
            (passes if good else failures).append(f"coverage.{unit}")
            for path, number in sorted(key for key, count in lines[unit].items() if not count):
                listing.write(f"{unit} line {path}:{number}\n")
            for path, number, column, kind in sorted(key for key, count in branches[unit].items() if not count):
                listing.write(f"{unit} branch {path}:{number}:{column} {kind}\n")
    print(f"uncovered lines and branches in {out / 'uncovered.txt'}")

    # Name the runs that hit each cover point of the checkers
    expected = []
    for source in sorted((ROOT / "dv" / "checkers").glob("*_cov.sv")):
        expected += [f"{source.stem}.{name}" for name in COVER.findall(source.read_text())]
    hits = {name: [] for name in expected}
    seen = set()
    for label, path in files.items():
        for fields, count in read_points(path, failures):
            if fields.get("t") != "user" or not fields.get("f", "").endswith("_cov.sv"):
                continue
            name = f"{Path(fields['f']).stem}.{fields.get('o')}"
            seen.add(name)
            if count and label not in hits.setdefault(name, []):
                hits[name].append(label)
    print(f"{'cover point':<44} runs that hit it")
    for name in sorted(hits):
        runs = hits[name]
        if name not in seen:
            print(f"{name:<44} no data")
        else:
            print(f"{name:<44} {', '.join(runs[:6]) + (f' and {len(runs) - 6} more' if len(runs) > 6 else '') or 'none'}")
        (passes if runs else failures).append(f"coverage.cover.{name}")

    # Replace the coverage lines of an earlier pass in the results
    kept = [line for line in (results.read_text().splitlines() if results.exists() else [])
            if line.strip() and not line.split()[-1].startswith("coverage.")]
    verdicts = [f"PASS {label}" for label in passes] + [f"FAIL {label.split()[0]}" for label in failures]
    verdicts = list(dict.fromkeys(verdicts))
    results.write_text("".join(line + "\n" for line in kept + verdicts))
    for label in failures:
        print(f"FAIL {label}")
    print(f"coverage: {len(passes)} passed, {len(failures)} failed")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
