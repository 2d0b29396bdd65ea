#!/usr/bin/env python3
"""Deliberate test bugs: draw one-line RTL faults and run them on copies.

  mutants.py draw N UNIT...   add N rows drawn with shuf from the units' RTL
  mutants.py run [ID...|all]  apply rows (default: those marked ci) to copies of rtl/ and run their tests

The table dv/mutants.tsv holds deliberate test bugs. It only grows: a row
leaves it only when its line is gone or the mutant does not build.
"""
import os
import re
import shutil
import subprocess
import sys
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\tci\n"

# Fixed operator list, tried in this order on a drawn line
OPERATORS = [
    ("==", "!="), ("!=", "=="), ("&&", "||"), ("||", "&&"),
    (">=", ">"), ("<=", "<"), (" > ", " >= "), (" < ", " <= "),
    ("1'b1", "1'b0"), ("1'b0", "1'b1"), (" + ", " - "), (" - ", " + "),
    ("~", ""), ("!", ""), (" & ", " | "), (" | ", " & "), (" ^ ", " & "),
]
CONTROL = re.compile(r"valid|pend|state|count|cnt|tag|lock|swap|done|_en\b|enable|rst|first|last|beat|event|req|ready|busy|freeze|hold|slip|stuff|flag")
TEST_OF_UNIT = {
    "fft": "fft", "cdc": "cdc", "ingest": "ingest:loops", "tr": "tr:nominal", "mimo": "mimo",
    "demap": "demap", "sync": "sync:lock", "cpr": "cpr:qam16", "ctl": "ctl", "cdiv": "cdiv",
    "recip": "cdiv", "upd": "upd",
}


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for line in TABLE.read_text().splitlines()[1:]:
        if line.strip():
            rows.append(dict(zip(HEADER.strip().split("\t"), line.split("\t"))))
    return rows


def write_table(rows):
    keys = HEADER.strip().split("\t")
    text = HEADER + "".join("\t".join(row[k] for k in keys) + "\n" for row in rows)
    TABLE.write_text(text)


ASSIGNMENT = re.compile(r"^(\s*[\w\[\]:+\-*. `]+?(<=|=)(?!=))")


def expression(code):
    """The part of a line after its assignment operator."""
    match = ASSIGNMENT.match(code)
    return code[match.end():] if match else code


def mutate(code):
    match = ASSIGNMENT.match(code)
    head = code[:match.end()] if match else ""
    tail = code[match.end():] if match else code
    old, new = next((o, n) for o, n in OPERATORS if o in tail)
    return old, new, (head + tail.replace(old, new, 1)).strip()


def candidate_lines(unit):
    lines = []
    for path in sorted((ROOT / "rtl").glob(f"rk_{unit}*.v")):
        if unit == "cdc" and path.name.startswith("rk_cdiv"):
            continue
        for number, text in enumerate(path.read_text().splitlines(), 1):
            code = text.split("//")[0]
            stripped = code.strip()
            if not stripped or stripped.startswith(("input", "output", "wire", "reg", "localparam",
                                                    "parameter", "module", "`", "genvar", "integer")):
                continue
            if stripped.startswith(("for", "end", "begin", "case", "default", "if (!rst_n)")):
                continue
            if any(old in expression(code) for old, _ in OPERATORS):
                kind = "control" if CONTROL.search(code) else "datapath"
                lines.append((kind, path.relative_to(ROOT).as_posix(), number, code))
    return lines


def shuf(items, count, seed):
    if not items or count <= 0:
        return []
    source = subprocess.run(["bash", "-c", f"yes {seed} | head -c 65536"],
                            capture_output=True, check=True).stdout
    indices = subprocess.run(["shuf", "-n", str(count), "--random-source=/dev/stdin",
                              "-i", f"0-{len(items) - 1}"],
                             input=source, capture_output=True, check=True).stdout.split()
    return [items[int(i)] for i in indices]


def draw(count, units):
    rows = read_table()
    used = {(row["file"], row["line"]) for row in rows}
    pools = {"control": [], "datapath": []}
    for unit in units:
        for kind, path, number, code in candidate_lines(unit):
            if (path, str(number)) not in used:
                pools[kind].append((unit, kind, path, number, code))
    next_id = max([int(row["id"]) for row in rows] + [0]) + 1
    half = count // 2
    picked = shuf(pools["control"], half, f"control{next_id}") + \
        shuf(pools["datapath"], count - half, f"datapath{next_id}")
    for unit, kind, path, number, code in picked:
        old, new, mutated = mutate(code)
        rows.append({"id": str(next_id), "unit": unit, "kind": kind, "file": path,
                     "line": str(number), "old": code.strip(), "new": mutated,
                     "test": TEST_OF_UNIT[unit], "ci": "no"})
        print(f"drew {next_id}: {path}:{number} ({kind}) {old!r} -> {new!r}")
        next_id += 1
    write_table(rows)


def run_one(row):
    """Apply one row to a copy of rtl/ and run its test; returns the verdict."""
    copy = ROOT / "build" / "mutants" / f"m{row['id']}" / "rtl"
    if copy.parent.exists():
        shutil.rmtree(copy.parent)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True)
    index = int(row["line"]) - 1
    if index >= len(lines) or row["old"] not in lines[index]:
        return "stale"
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    env = dict(os.environ, RTL_DIR=str(copy), BUILD=str(copy.parent / "build"), VL_JOBS="2")
    test, _, case = row["test"].partition(":")
    subprocess.run(["bash", str(ROOT / "scripts" / "run_test.sh"), f"dv/unit/{test}", "16", "4"]
                   + ([case] if case else []), env=env, cwd=ROOT, capture_output=True)
    out = copy.parent / "build" / (f"{test}.{case}" if case else test) / "16"
    return (out / "failure").read_text().strip() if (out / "failure").exists() else "missing"


def run(ids):
    rows = read_table()
    if ids == ["all"]:
        pass
    elif ids:
        rows = [row for row in rows if row["id"] in ids]
    else:
        rows = [row for row in rows if row["ci"] == "yes"]
    print(f"mutants: {len(rows)} deliberate test bugs, {os.environ.get('JOBS', '4')} at a time", flush=True)
    killed = survived = 0
    with ThreadPoolExecutor(max_workers=int(os.environ.get("JOBS", "4"))) as pool:
        for row, verdict in zip(rows, pool.map(run_one, rows)):
            where = f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}) against {row['test']}"
            if verdict in ("sim", "check"):
                killed += 1
                print(f"{where}: killed ({verdict})", flush=True)
            elif verdict in ("build", "gen"):
                print(f"{where}: does not build; the row leaves the table", flush=True)
            else:
                survived += 1
                print(f"{where}: survived ({verdict})", flush=True)
    print(f"mutants: {killed} killed, {survived} survived")
    return 0 if survived == 0 else 1


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3:])
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
