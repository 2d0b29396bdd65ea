#!/usr/bin/env python3
"""Deliberate test bugs: draw one-line RTL faults and run them on copies.

  mutants.py draw N UNIT...   add N rows drawn with shuf from the units' RTL
  mutants.py run [ID...]      apply each row to a copy of rtl/ and run its test

The table dv/mutants.tsv holds deliberate test bugs. It only grows: a row
leaves it only when its line is gone or the mutant does not build.
"""
import re
import shutil
import subprocess
import sys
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


def run(ids):
    rows = [row for row in read_table() if not ids or row["id"] in ids]
    if not ids:
        rows = [row for row in rows if row["ci"] == "yes"]
    build = ROOT / "build" / "mutants"
    killed = survived = 0
    for row in rows:
        copy = build / f"m{row['id']}" / "rtl"
        if copy.parent.exists():
            shutil.rmtree(copy.parent)
        shutil.copytree(ROOT / "rtl", copy)
        target = copy / Path(row["file"]).name
        lines = target.read_text().splitlines(keepends=True)
        index = int(row["line"]) - 1
        if row["old"] not in lines[index]:
            print(f"mutant {row['id']}: line {row['file']}:{row['line']} changed, row is stale")
            survived += 1
            continue
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        target.write_text("".join(lines))
        print(f"mutant {row['id']}: {row['file']}:{row['line']} against {row['test']}", flush=True)
        env = {"RTL_DIR": str(copy), "BUILD": str(copy.parent / "build"), "PATH": __import__("os").environ["PATH"],
               "TMPDIR": "/tmp", "HOME": __import__("os").environ.get("HOME", "/tmp")}
        test, _, case = row["test"].partition(":")
        subprocess.run(["bash", str(ROOT / "scripts" / "run_test.sh"), f"dv/unit/{test}", "16", "4"]
                       + ([case] if case else []), env=env, cwd=ROOT, capture_output=True)
        out = copy.parent / "build" / (f"{test}.{case}" if case else test) / "16"
        failure = (out / "failure").read_text().strip() if (out / "failure").exists() else "missing"
        if failure in ("sim", "check"):
            killed += 1
            print(f"  killed ({failure})")
        elif failure in ("build", "gen"):
            print(f"  does not build ({failure}); the row leaves the table")
        else:
            survived += 1
            print(f"  survived ({failure})")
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
