#!/usr/bin/env python3
"""Deliberate test bugs: draw one-line RTL faults and run them on copies.

  mutants.py draw N UNIT...   add N rows drawn with shuf from the units' RTL
  mutants.py run [ID...|all]  apply rows (default: those marked ci) to copies of rtl/ and run their tests
  mutants.py prove ID...      show with Yosys that surviving rows leave their module's outputs unchanged
                              (rows that change a reset value from reset, with ABC)
  mutants.py list             print the rows that make test runs, one a line
  mutants.py one ID           run or prove one row and keep its verdict in the build folder
  mutants.py report           sum up the verdicts kept by one, for the rows marked ci

The table dv/mutants.tsv holds deliberate test bugs. It only grows: a row
leaves it only when its line is gone or the mutant does not build. Its ci
column says what make mutants does with a row: yes runs the test, which must
kill the mutant, eqy repeats the equivalence proof, waived only prints the
reason kept in the note column, and no leaves the row out.
"""
import fcntl
import json
import os
import re
import resource
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
TABLE = ROOT / "dv" / "mutants.tsv"
BUILD = Path(os.environ.get("BUILD", ROOT / "build"))
HEADER = "id\tunit\tkind\tfile\tline\told\tnew\ttest\tci\tnote\n"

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


# Rows that change a reset value, with the instances that the changed register reaches
# through signals not qualified by a valid bit. Their proof flattens these instances.
FROM_RESET = {"16": ("u_feed_ctl", "u_fft", "u_outer")}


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
    text = HEADER + "".join("\t".join(row.get(k, "") for k in keys) + "\n" for row in rows)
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


def build_seconds(times, label):
    """Wall seconds of the build step that run_test.sh wrote, or None without one."""
    if not times.exists():
        return None
    for line in times.read_text().splitlines():
        fields = line.split()
        if len(fields) == 7 and fields[0] == label:
            return float(fields[2])
    return None


def locate(lines, row):
    """Index of the row's line; a line that moved is found by its text, nearest first."""
    index = int(row["line"]) - 1
    if index < len(lines) and row["old"] in lines[index]:
        return index
    matches = [number for number, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    return min(matches, key=lambda number: abs(number - index)) if matches else None


def apply(row, copy):
    """Copy rtl/ and apply one row to the copy; returns the line index or None."""
    if copy.parent.exists():
        shutil.rmtree(copy.parent)
    shutil.copytree(ROOT / "rtl", copy)
    target = copy / Path(row["file"]).name
    lines = target.read_text().splitlines(keepends=True) if target.exists() else []
    index = locate(lines, row)
    if index is not None:
        lines[index] = lines[index].replace(row["old"], row["new"], 1)
        target.write_text("".join(lines))
    return index


def prove_one(row, lanes, beats):
    """Show with Yosys equivalence checking that one row leaves its module's outputs unchanged."""
    module = Path(row["file"]).stem
    work = BUILD / "mutants" / f"p{row['id']}_{lanes}"
    copy = work / "rtl"
    if apply(row, copy) is None:
        print(f"mutant {row['id']}: line not found, nothing to prove", flush=True)
        return False

    # Read with slang, because read_verilog stops on rk_cdc and leaves the widened bits of a
    # port undriven where the standard sign-extends a signed connection
    source = (copy / Path(row["file"]).name).read_text()
    overrides = "".join(f" -G {name}={value}" for name, value
                        in (("LANE_SAMPLES", lanes), ("BLOCK_BEATS", beats))
                        if re.search(rf"parameter\s+(integer\s+)?{name}\b", source))

    # Keep the submodules as black boxes, which are the same on both sides, unless the row
    # changes a parameter or port of an instance. eqy on the flattened rk_tr and on rk_cdc
    # had not finished partitioning after 20 minutes.
    flatten = row["old"].startswith(".")
    inside = FROM_RESET.get(row["id"])
    script = ""
    for side, rtl in (("gold", ROOT / "rtl"), ("gate", copy)):
        files = " ".join(str(path) for path in sorted(rtl.glob("rk_*.v")))
        script += f"read_slang -I {rtl}{overrides} --top {module} --no-implicit-memories"
        script += f" {files}\n" if flatten else f" --keep-hierarchy {files}\n"
        script += f"hierarchy -top {module}\n"
        if inside:
            names = " ".join(f"c:{name} c:*.{name}" for name in inside)
            script += (f"proc\nsetattr -set keep_hierarchy 1 c:*\n"
                       f"setattr -unset keep_hierarchy {names}\nflatten -noscopeinfo\n")
        if not flatten:
            script += f"blackbox =* ={module} %d\n"
        script += f"proc\nopt_clean\nrename {module} {side}\n"
        script += "design -stash gold\n" if side == "gold" else "design -copy-from gold -as gold gold\n"

    if inside:
        return prove_from_reset(row, module, work, script, lanes)

    # Turn registers and submodule ports into ports shared by both sides, merge the identical
    # logic and prove the remaining outputs equal in one SAT problem. Equal next states and
    # outputs from equal states make the two sides equal from reset on.
    script += ("expose -evert -evert-dff gold/c:* gate/c:*\n"
               "miter -equiv -flatten -make_assert -ignore_gold_x gold gate miter\n"
               "hierarchy -top miter\nopt_merge -share_all\nopt_expr\nopt_clean\n"
               "sat -verify -prove-asserts miter\n")
    config = work / f"{module}.ys"
    config.write_text(script)

    print(f"mutant {row['id']}: equivalence of {module} at LANE_SAMPLES={lanes}"
          f"{' (flattened)' if flatten else ''}", flush=True)
    start = time.monotonic()
    if shutil.which("yosys") is None:
        print(f"mutant {row['id']}: yosys is not installed, so the proof cannot run", flush=True)
        return False
    limit = int(os.environ.get("EQY_TIMEOUT", "1200"))
    log = work / "equiv.log"
    try:
        status = subprocess.run(["yosys", "-ql", str(log), str(config)], capture_output=True,
                                text=True, timeout=limit, env=dict(os.environ, TMPDIR="/tmp"))
    except subprocess.TimeoutExpired:
        print(f"mutant {row['id']}: not proved, yosys stopped after {limit} s (log {log})", flush=True)
        return False
    took = time.monotonic() - start
    text = log.read_text(errors="replace") if log.exists() else ""
    summary = re.findall(r"Solving problem with .*|SAT proof finished.*|ERROR:.*", text)
    for line in summary[-3:]:
        print(f"  {line}")
    if status.returncode == 0 and "SAT proof finished - no model found: SUCCESS!" in text:
        print(f"mutant {row['id']}: equivalent at LANE_SAMPLES={lanes} ({took:.0f} s)", flush=True)
        return True
    print(f"mutant {row['id']}: not proved (yosys exit {status.returncode}, {took:.0f} s, log {log})",
          flush=True)
    return False


def prove_from_reset(row, module, work, script, lanes):
    """Prove a changed reset value with ABC on the sequential miter of both sides."""
    aiger = work / "miter.aig"

    # Share the black boxes and keep every register. Both sides start at zero and the reset
    # input is free, so the proof covers every reset the two sides see together. Run wreduce
    # and peepopt before techmap, because without them the variable part-selects of
    # rk_fft_outer passed 13 GB in techmap. Unmap the enables after opt, which infers them again.
    script += ("expose -evert gold/c:* gate/c:*\n"
               "miter -equiv -flatten gold gate miter\nhierarchy -top miter\n"
               "delete t:$scopeinfo\nsetundef -undriven -zero\nsetundef -zero -init\n"
               "opt_merge -share_all\nopt -fast\nwreduce\npeepopt\nopt -fast\nwreduce\npeepopt\n"
               "opt_merge -share_all\nopt_clean\nstat -width\ntechmap\nopt -fast\ndffunmap\n"
               f"setundef -zero\naigmap\nopt_clean\nwrite_aiger -zinit {aiger}\n")
    config = work / f"{module}.ys"
    config.write_text(script)
    print(f"mutant {row['id']}: equivalence of {module} from reset at LANE_SAMPLES={lanes}",
          flush=True)
    for tool in ("yosys", "yosys-abc"):
        if shutil.which(tool) is None:
            print(f"mutant {row['id']}: {tool} is not installed, so the proof cannot run", flush=True)
            return False

    # Build the miter, merge the registers that stay equal by induction over eight cycles,
    # and prove the rest with pdr. dprove had not finished after 20 minutes.
    start = time.monotonic()
    limit = int(os.environ.get("EQY_TIMEOUT", "1200"))
    log = work / "equiv.log"
    steps = (["yosys", "-ql", str(log), str(config)],
             ["yosys-abc", "-c", f"read_aiger {aiger}; &get -n; &scorr -F 8; &put; pdr -T {limit}"])
    for command in steps:
        remaining = limit - (time.monotonic() - start)
        try:
            status = subprocess.run(command, capture_output=True, text=True, timeout=max(remaining, 1),
                                    env=dict(os.environ, TMPDIR="/tmp"))
        except subprocess.TimeoutExpired:
            print(f"mutant {row['id']}: not proved, {command[0]} stopped after {limit} s", flush=True)
            return False
        if status.returncode != 0:
            break
    took = time.monotonic() - start
    with open(log, "a") as handle:
        handle.write(status.stdout)
    text = log.read_text(errors="replace")
    for line in re.findall(r"Property .*|Output .* asserted .*|ERROR:.*", text)[-2:]:
        print(f"  {line}")
    if status.returncode == 0 and re.search(r"^Property proved", text, re.M):
        print(f"mutant {row['id']}: equivalent from reset at LANE_SAMPLES={lanes} ({took:.0f} s)",
              flush=True)
        return True
    print(f"mutant {row['id']}: not proved ({command[0]} exit {status.returncode}, {took:.0f} s, "
          f"log {log})", flush=True)
    return False


def prove(ids, lanes, beats):
    rows = [row for row in read_table() if row["id"] in ids]
    proved = sum(prove_one(row, lanes, beats) for row in rows)
    print(f"mutants: {proved} of {len(rows)} proved equivalent")
    return 0 if rows and proved == len(rows) else 1


def run_one(row):
    """Apply one row to a copy of rtl/ and run its test."""
    start = time.monotonic()
    result = {"verdict": "stale", "build": None, "line": None}
    copy = BUILD / "mutants" / f"m{row['id']}" / "rtl"
    index = apply(row, copy)
    if index is None:
        result["seconds"] = time.monotonic() - start
        return result
    result["line"] = index + 1
    print(f"mutant {row['id']}: {row['file']}:{index + 1} applied, running {row['test']}", flush=True)

    # Run the unit's own test on the copy, reduced build only
    env = dict(os.environ, RTL_DIR=str(copy), BUILD=str(copy.parent / "build"),
               VL_JOBS=os.environ.get("VL_JOBS", "2"))
    test, _, case = row["test"].partition(":")

    # Reuse the vectors of the unit's own run of the case, which do not depend on the RTL
    env["VECTORS_FROM"] = str(BUILD / (f"{test}.{case}" if case else test) / "16")

    # Wait for a running build of the unit, so ccache holds its compiles, and
    # take its precompiled headers while the mutant leaves the headers unchanged
    lock = BUILD / test / "obj_16.lock"
    if lock.exists():
        with open(lock) as handle:
            fcntl.flock(handle, fcntl.LOCK_EX)
    env["PCH_FROM"] = str(BUILD / test / "obj_16")
    subprocess.run(["bash", str(ROOT / "scripts" / "run_test.sh"), f"dv/unit/{test}", "16", "4"]
                   + ([case] if case else []), env=env, cwd=ROOT, capture_output=True)
    label = f"{test}.{case}@16" if case else f"{test}@16"
    out = copy.parent / "build" / (f"{test}.{case}" if case else test) / "16"
    result["verdict"] = (out / "failure").read_text().strip() if (out / "failure").exists() else "missing"
    result["build"] = build_seconds(copy.parent / "build" / "times.txt", label)
    result["seconds"] = time.monotonic() - start
    return result


def verdict_file(row):
    return BUILD / "mutants" / f"v{row['id']}.json"


def describe(row, result):
    """The verdict of one row as a category and a line to print."""
    verdict = result["verdict"]
    where = f"mutant {row['id']} ({row['unit']}, {row['file']}:{row['line']}) against {row['test']}"
    if result["line"] not in (None, int(row["line"])):
        where += f", line now {result['line']}"
    took = f"{result['seconds']:.0f} s"
    if result["build"] is not None:
        took += f", build {result['build']:.0f} s"
    if result.get("cpu") is not None:
        took += f", CPU {result['cpu']:.0f} s"
    if verdict in ("sim", "check"):
        return "killed", f"{where}: killed ({verdict}, {took})"
    if verdict == "equivalent":
        return "proved", f"mutant {row['id']} ({row['unit']}): proved equivalent ({took})"
    if verdict == "build":
        return "unbuilt", f"{where}: does not build; the row leaves the table ({took})"
    if verdict == "none":
        return "survived", f"{where}: survived ({took})"
    # A stale line, a failed vector generator, a time-out or an open proof decides nothing
    return "undecided", f"{where}: no verdict ({verdict}, {took})"


def run_single(row_id):
    """Run or prove one row and keep the verdict for report."""
    rows = [row for row in read_table() if row["id"] == row_id]
    if not rows:
        print(f"mutant {row_id}: no such row", flush=True)
        return 1
    row = rows[0]
    if row["ci"] == "eqy":
        start = time.monotonic()
        index = locate((ROOT / row["file"]).read_text().splitlines(), row)
        proved = prove_one(row, 16, 4)
        result = {"verdict": "equivalent" if proved else "open", "build": None,
                  "line": None if index is None else index + 1,
                  "seconds": time.monotonic() - start}
    else:
        result = run_one(row)

    # This process runs one row, so its children's CPU time is the row's own
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    result["cpu"] = usage.ru_utime + usage.ru_stime
    verdict_file(row).parent.mkdir(parents=True, exist_ok=True)
    verdict_file(row).write_text(json.dumps(result))
    print(describe(row, result)[1], flush=True)
    return 0


def ci_rows():
    return [row for row in read_table() if row["ci"] in ("yes", "eqy")]


def run(ids):
    rows = read_table()
    proofs = []
    if ids == ["all"]:
        pass
    elif ids:
        rows = [row for row in rows if row["id"] in ids]
    else:
        for row in rows:
            if row["ci"] == "waived":
                print(f"mutant {row['id']} ({row['unit']}) waived: {row.get('note', '')}", flush=True)
        proofs = [row for row in rows if row["ci"] == "eqy"]
        rows = [row for row in rows if row["ci"] == "yes"]
    jobs = int(os.environ.get("JOBS", len(os.sched_getaffinity(0))))
    print(f"mutants: {len(rows)} deliberate test bugs, {jobs} at a time", flush=True)
    results = []
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, result in zip(rows, pool.map(run_one, rows)):
            results.append(result)
            print(describe(row, result)[1], flush=True)
    proved = sum(prove_one(row, 16, 4) for row in proofs)
    return summarize(rows, results, len(proofs) - proved, proved)


def summarize(rows, results, open_proofs, proved):
    counts = {"killed": 0, "survived": 0, "undecided": open_proofs}
    for row, result in zip(rows, results):
        category = describe(row, result)[0]
        if category == "proved":
            proved += 1
        elif category in counts:
            counts[category] += 1
        else:
            counts["undecided"] += 1

    # Keep the table's line numbers in step with edits to the RTL
    moved = {row["id"]: str(result["line"]) for row, result in zip(rows, results)
             if result["line"] not in (None, int(row["line"]))}
    if moved:
        table = read_table()
        for row in table:
            row["line"] = moved.get(row["id"], row["line"])
        write_table(table)
        print(f"mutants: line numbers updated in {TABLE.name} for rows {', '.join(moved)}")

    print(f"mutants: {counts['killed']} killed, {proved} proved equivalent, {counts['survived']} survived, "
          f"{counts['undecided']} without a verdict")
    return 0 if counts["survived"] == 0 and counts["undecided"] == 0 else 1


def report():
    """Sum up the verdicts that one kept for the rows marked ci."""
    for row in read_table():
        if row["ci"] == "waived":
            print(f"mutant {row['id']} ({row['unit']}) waived: {row.get('note', '')}", flush=True)
    rows = ci_rows()
    results = []
    for row in rows:
        path = verdict_file(row)
        if path.exists():
            results.append(json.loads(path.read_text()))
        else:
            results.append({"verdict": "missing", "build": None, "line": None, "seconds": 0})
        print(describe(row, results[-1])[1], flush=True)
    print(f"mutants: CPU {sum(result.get('cpu') or 0 for result in results):.0f} s in all", flush=True)
    return summarize(rows, results, 0, 0)


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3:])
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    if len(sys.argv) == 2 and sys.argv[1] == "list":
        for row in ci_rows():
            print(row["id"])
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "one":
        return run_single(sys.argv[2])
    if len(sys.argv) == 2 and sys.argv[1] == "report":
        return report()
    if len(sys.argv) >= 3 and sys.argv[1] == "prove":
        return prove(sys.argv[2:], int(os.environ.get("LANE_SAMPLES", "16")),
                     int(os.environ.get("BLOCK_BEATS", "4")))
    print(__doc__)
    return 2


if __name__ == "__main__":
    sys.exit(main())
