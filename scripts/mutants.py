#!/usr/bin/env python3
"""Deliberate test bugs: draw one-line RTL faults and run them on copies.

  mutants.py draw N UNIT...   add N rows drawn with shuf from the units' RTL
  mutants.py run [ID...|all]  decide the rows (default: every row) by their ci column
  mutants.py prove ID...      show with Yosys that surviving rows leave their module's outputs unchanged
                              (rows that change a reset value, by an invariant over both sides)
  mutants.py check            fail when a row's old text is not on its line
  mutants.py list             print the rows that make test runs or proves, one a line
  mutants.py one ID           run or prove one row and keep its verdict in the build folder
  mutants.py report           check the rows and count the verdicts of every row

The table dv/mutants.tsv holds deliberate test bugs. It only grows: a row
leaves it only when its line is gone or the mutant does not build. Its ci
column says how a row is decided: yes runs the test on a copy of rtl/, which
must kill the mutant, eqy repeats the equivalence proof, and waived prints the
reason kept in the note column. Any other value, a survivor, an open proof, a
missing verdict or more than two waivers fails run and report. A row applies
only on its own line, so an edit that moves the line leaves the row without a
verdict until the table is corrected by hand.
"""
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


# Rows that change a reset value. Their proof flattens the listed instances and shows
# that the two sides keep every register equal, except the fields listed under
# "differ", which may differ while a valid bit is low. A field is (register, element
# width, mask of the bits that may differ in each element, guard register, guard
# element width, bit of the guard element). Element i of an unpacked array sits at
# the i-th element from the top of the register, and a field's element i is guarded
# by element i of its guard. A field can also be (register, condition): the whole
# register may differ while the Verilog condition holds, where {name} reads a
# register of the gold side, {gate.name} one of the gate side and {in.name} an
# input port. A row whose fault shows only on an input sequence that the design
# never sends names a stream rule: "earlier" is a condition on the inputs that
# the relation keeps for one cycle as {earlier}, and the proof takes only the
# inputs for which "allowed" holds. The names are those of rk_upd_write,
# rk_upd_transform and rk_sync_lock at LANE_SAMPLES=16.
RELATED = {
    "6": {
        "flatten": (),
        "differ": (
            ("pend_ref_reg", 8, 0xff, "pend_valid_reg", 1, 0),
        ),
    },
    "16": {
        "flatten": ("u_feed_ctl", "u_fft", "u_outer"),
        "differ": (
            ("cmd_forward_reg", 1, 0x1, "cmd_valid_reg", 1, 0),
            ("u_feed_ctl.g_regs.pipe_reg", 11, 0x200, "u_feed_ctl.g_regs.pipe_reg", 11, 10),
            ("u_feed_ctl.out_data", 11, 0x200, "u_feed_ctl.out_data", 11, 10),
            ("u_fft.tag_pipe", 8, 0x80, "u_fft.valid_pipe", 1, 0),
            ("u_fft.in_re_reg", 896, (1 << 896) - 1, "u_fft.valid_pipe", 22, 21),
            ("u_fft.in_im_reg", 896, (1 << 896) - 1, "u_fft.valid_pipe", 22, 21),
        ),
    },
    "37": {
        "flatten": (),
        "stream": {
            "rule": "beat 0 of the cd stream never comes on two cycles in a row",
            "earlier": "{in.cd_valid} && {in.cd_beat} == 2'd0",
            "allowed": "!({earlier} && {in.cd_valid} && {in.cd_beat} == 2'd0)",
        },
        "differ": (
            ("issue_count_reg", "{write_state_reg} == 2'd0"),
            ("wr_valid_reg", "{write_state_reg} == 2'd0 && !{rd_valid_reg} && {earlier}"),
            ("done_count_reg", "{write_state_reg} == 2'd0 && !{rd_valid_reg} && !{wr_valid_reg}"
                               " && !{gate.wr_valid_reg}"),
        ),
    },
    "11": {
        "flatten": (),
        "differ": (
            ("issue_count_reg", "{write_state_reg} == 2'd0"),
            ("wr_valid_reg", "{write_state_reg} == 2'd0 && !{rd_valid_reg} && {done_count_reg} == 5'd0"),
            ("done_count_reg", "{write_state_reg} == 2'd0 && !{rd_valid_reg} && !{wr_valid_reg}"
                               " && !{gate.wr_valid_reg}"),
        ),
    },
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
    """Index of the row's line, or None when its old text is not on that line."""
    index = int(row["line"]) - 1
    if 0 <= index < len(lines) and row["old"] in lines[index]:
        return index
    return None


def check():
    """Fail for every row whose old text is not on its line, and name where it is now."""
    stale = 0
    rows = read_table()
    for row in rows:
        path = ROOT / row["file"]
        lines = path.read_text().splitlines() if path.exists() else []
        if locate(lines, row) is not None:
            continue
        stale += 1
        found = [str(number) for number, text in enumerate(lines, 1) if row["old"] in text]
        where = f"now on line {', '.join(found)}" if found else "found nowhere in the file"
        if not path.exists():
            where = "file missing"
        print(f"mutant {row['id']}: {row['file']}:{row['line']} does not hold {row['old']!r} ({where})",
              flush=True)
    print(f"mutants: {len(rows) - stale} of {len(rows)} rows on their lines", flush=True)
    return 0 if stale == 0 else 1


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
    related = RELATED.get(row["id"])
    inside = related["flatten"] if related else None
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

    if related:
        return prove_related(row, module, work, script, lanes, related["differ"],
                             related.get("stream"))

    # Keep one name for each register of a flattened module, because a register bit that
    # reaches the changed port also takes the port's name, with a width that differs
    # between the sides
    if flatten:
        script += "opt_clean -purge\n"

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
                                text=True, timeout=limit, env=dict(os.environ, TMPDIR="/tmp"),
                                preexec_fn=cap_memory)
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


def cap_memory():
    """Limit the address space of a proof job (MUTANT_MEMORY bytes, 10 GB unless set)."""
    limit = int(os.environ.get("MUTANT_MEMORY", "10000000000"))
    resource.setrlimit(resource.RLIMIT_AS, (limit, limit))


def run_yosys(row, log, config, limit):
    """Run one Yosys script; returns the exit status, or None after a time-out."""
    try:
        status = subprocess.run(["yosys", "-ql", str(log), str(config)], capture_output=True,
                                text=True, timeout=limit, env=dict(os.environ, TMPDIR="/tmp"),
                                preexec_fn=cap_memory)
    except subprocess.TimeoutExpired:
        print(f"mutant {row['id']}: not proved, yosys stopped after {limit} s (log {log})", flush=True)
        return None
    return status.returncode


def read_ports(path):
    """Ports of a portlist dump as {name: (direction, width)}."""
    ports = {}
    for line in path.read_text().splitlines():
        match = re.match(r"(input|output|inout) \[(\d+):0\] (\S+)$", line.strip())
        if match:
            ports[match.group(3)] = (match.group(1), int(match.group(2)) + 1)
    return ports


SIGNAL = re.compile(r"\{|\}|\d+'[01xzm-]*|[\\$]\S+(?: \[\d+(?::\d+)?\])?")


def signal_bits(text, widths):
    """The bits of an RTLIL signal, LSB first, as (wire, bit) or None for a constant."""
    stack = [[]]
    for token in SIGNAL.findall(text):
        if token == "{":
            stack.append([])
        elif token == "}":
            parts = stack.pop()
            stack[-1].append([bit for part in reversed(parts) for bit in part])
        elif token[0].isdigit():
            stack[-1].append([None] * int(token.split("'")[0]))
        else:
            name, _, select = token.partition(" [")
            if select:
                high, _, low = select.rstrip("]").partition(":")
                low = low or high
                stack[-1].append([(name, bit) for bit in range(int(low), int(high) + 1)])
            else:
                stack[-1].append([(name, bit) for bit in range(widths.get(name, 1))])
    return [bit for part in reversed(stack[0]) for bit in part]


def alias_classes(netlist, module):
    """Union of the wire bits that a module connects together, as a find function."""
    parent = {}

    def find(bit):
        while parent.get(bit, bit) != bit:
            parent[bit] = parent.get(parent[bit], parent[bit])
            bit = parent[bit]
        return bit

    widths = {}
    inside = False
    for line in netlist.splitlines():
        if line.startswith("module "):
            inside = line.split()[1] == f"\\{module}"
        elif inside and line.startswith("  wire "):
            fields = line.split()
            widths[fields[-1]] = int(fields[fields.index("width") + 1]) if "width" in fields else 1
        elif inside and line.startswith("  connect "):
            body = line[len("  connect "):]
            split = next(index for index in range(1, len(body))
                         if body[index] == " " and body[index + 1] != "[" and balanced(body[:index]))
            left = signal_bits(body[:split], widths)
            right = signal_bits(body[split + 1:], widths)
            for one, two in zip(left, right):
                if one is not None and two is not None:
                    parent[find(one)] = find(two)
    return find


def balanced(text):
    """True when text is one whole RTLIL signal."""
    tokens = SIGNAL.findall(text)
    depth = 0
    for token in tokens:
        depth += (token == "{") - (token == "}")
    return depth == 0 and bool(tokens) and not text.endswith((" ", "["))


def compress(bits):
    """A Verilog concatenation of single bits, MSB first, with runs merged."""
    runs = []
    for name, index in reversed(bits):
        if runs and runs[-1][0] == name and runs[-1][2] == index + 1:
            runs[-1][2] = index
        else:
            runs.append([name, index, index])
    parts = [f"{name}[{high}]" if high == low else f"{name}[{high}:{low}]" for name, high, low in runs]
    return parts[0] if len(parts) == 1 else "{" + ", ".join(parts) + "}"


def fill(condition, value):
    """A condition with its names replaced by the wires of one state."""
    return re.sub(r"\{(gate\.)?([\w.]+)\}",
                  lambda match: value(match.group(2), "gate" if match.group(1) else "gold"), condition)


def write_relation(ports, differ, netlist, path, stream=None):
    """A wrapper that joins both sides, with the relation built into its inputs.

    Every exposed register is an input, and ports that name the same register
    (found through the D side, which they share) get the same bits. Registers of
    the listed fields and their aliases have a copy on each side, the rest are
    shared. The relation is asserted on the next values, beside equal outputs.
    """
    find = alias_classes(netlist, "gold")
    fields = {register for register, *_ in differ}
    conditions = {field[0]: field[1] for field in differ if len(field) == 2}
    differ = [field for field in differ if len(field) != 2]
    registers = sorted((name[:-2] for name in ports if name.endswith(".q")),
                       key=lambda name: (name not in fields, name))
    owner = {}
    differing = set()
    for register in registers:
        for bit in range(ports[f"{register}.q"][1]):
            key = find((f"\\{register}.d", bit))
            owner.setdefault(key, (register, bit))
            if register in fields:
                differing.add(owner[key])

    # Give every register bit a bit of one input vector, per side where it may differ
    index = {"shared": {}, "gold": {}, "gate": {}}
    bits = {}
    for register in registers:
        for side in ("gold", "gate"):
            bits[(register, side)] = []
        for bit in range(ports[f"{register}.q"][1]):
            home = owner[find((f"\\{register}.d", bit))]
            for side in ("gold", "gate"):
                vector = side if home in differing else "shared"
                slot = index[vector].setdefault(home, len(index[vector]))
                bits[(register, side)].append((vector, slot))

    declarations = [f"  input wire [{max(len(index[vector]), 1) - 1}:0] {vector};"
                    for vector in ("shared", "gold", "gate")]

    # Build the relation into the gate side: a bit that may differ follows the gold
    # side while its guard is high and is free otherwise, and every other bit of a
    # field register follows the gold side
    spec = {register: (width, mask, guard, guard_width, guard_bit)
            for register, width, mask, guard, guard_width, guard_bit in differ}
    declarations.append(f"  wire [{max(len(index['gold']), 1) - 1}:0] gate_use;")
    follow = []
    for (register, bit), slot in sorted(index["gold"].items(), key=lambda item: item[1]):
        if register in conditions:
            continue
        width, mask, guard, guard_width, guard_bit = spec[register]
        count = ports[f"{register}.q"][1] // width
        element = count - 1 - bit // width
        if (mask >> (bit % width)) & 1:
            guard_count = ports[f"{guard}.q"][1] // guard_width
            at = (guard_count - 1 - element) * guard_width + guard_bit
            guard_now = compress(bits[(guard, "gold")][at:at + 1])
            follow.append(f"  assign gate_use[{slot}] = {guard_now} ? gold[{slot}] : gate[{slot}];")
        else:
            follow.append(f"  assign gate_use[{slot}] = gold[{slot}];")
    for key, value in bits.items():
        if key[1] == "gate":
            bits[key] = [("gate_use", slot) if vector == "gate" else (vector, slot)
                         for vector, slot in value]

    # Name the input ports, and the bit that holds the stream condition of the cycle before
    inputs = {port: f"other_{number}"
              for number, (port, (direction, _)) in enumerate(sorted(ports.items()))
              if direction == "input" and not port.endswith(".q")}

    def now(name, side):
        if name == "earlier":
            return "earlier"
        if name.startswith("in."):
            return inputs[name[3:]]
        return compress(bits[(name, side)])

    # Let a bit of a conditional field differ while its condition holds
    for (register, bit), slot in sorted(index["gold"].items(), key=lambda item: item[1]):
        if register in conditions:
            follow.append(f"  assign gate_use[{slot}] = ({fill(conditions[register], now)}) ? "
                          f"gate[{slot}] : gold[{slot}];")
    outputs = {}
    connections = {"gold": [], "gate": []}
    for number, (port, (direction, width)) in enumerate(sorted(ports.items())):
        for side in ("gold", "gate"):
            if port.endswith(".q") and direction == "input":
                wire = compress(bits[(port[:-2], side)])
            elif direction == "input":
                wire = f"other_{number}"
            else:
                wire = f"{side}_{number}"
                outputs[(port, side)] = wire
            connections[side].append(f"      .\\{port} ({wire})")
        if direction == "input" and not port.endswith(".q"):
            declarations.append(f"  input wire [{width - 1}:0] other_{number};")
        elif direction != "input":
            declarations += [f"  wire [{width - 1}:0] gold_{number};",
                             f"  wire [{width - 1}:0] gate_{number};"]

    # Keep the stream condition for the next cycle, and take only the inputs that the
    # stream allows after it
    if stream:
        declarations += ["  input wire earlier;",
                         f"  wire earlier_next = {fill(stream['earlier'], now)};",
                         f"  wire allowed = {fill(stream['allowed'], now)};"]

    # Assert the relation on the next values
    checks = []
    for register, width, mask, guard, guard_width, guard_bit in differ:
        count = ports[f"{register}.q"][1] // width
        guard_count = ports[f"{guard}.q"][1] // guard_width
        keep = ((1 << width) - 1) & ~mask
        gold, gate, valid = (outputs[(f"{name}.d", side)] for name, side
                             in ((register, "gold"), (register, "gate"), (guard, "gold")))
        for element in range(count):
            low = (count - 1 - element) * width
            at = (guard_count - 1 - element) * guard_width + guard_bit
            diff = f"({gold}[{low + width - 1}:{low}] ^ {gate}[{low + width - 1}:{low}])"
            if keep:
                checks.append(f"    assert (({diff} & {width}'h{keep:x}) == {width}'h0);")
            checks.append(f"    assert (!{valid}[{at}] || {diff} == {width}'h0);")

    # Assert that a conditional field differs only while its condition holds
    def next_value(name, side):
        return "earlier_next" if name == "earlier" else outputs[(f"{name}.d", side)]

    for register, condition in conditions.items():
        gold, gate = next_value(register, "gold"), next_value(register, "gate")
        checks.append(f"    assert ({gold} == {gate} || ({fill(condition, next_value)}));")

    # Assert equal outputs, apart from the bits of the fields
    for port, (direction, width) in sorted(ports.items()):
        if direction == "input":
            continue
        same = sum(1 << bit for bit in range(width)
                   if owner.get(find((f"\\{port}", bit))) not in differing)
        if same:
            gold, gate = outputs[(port, "gold")], outputs[(port, "gate")]
            checks.append(f"    assert ((({gold} ^ {gate}) & {width}'h{same:x}) == {width}'h0);")

    if stream:
        checks = [check.replace("assert (", "assert (!allowed || ", 1) for check in checks]
    names = ["shared", "gold", "gate"] + [line.split()[-1].rstrip(";") for line in declarations
                                          if line.startswith("  input wire") and
                                          ("other_" in line or "earlier" in line)]
    text = [f"module relation ({', '.join(names)});"] + declarations + follow
    for which in ("gold", "gate"):
        text += [f"  {which} u_{which} ("] + [",\n".join(connections[which])] + ["  );"]
    text += ["  always @* begin"] + checks + ["  end", "endmodule", ""]
    path.write_text("\n".join(text))


def prove_related(row, module, work, script, lanes, differ, stream=None):
    """Prove a row by an invariant that relates the two sides.

    The invariant holds when both sides start from the same state, holds again one
    cycle later for any inputs shared by both sides, and gives equal outputs, so
    the two sides are equal from any common start, reset included. With a stream
    rule, this holds for the input sequences that keep the rule.
    """
    if shutil.which("yosys") is None:
        print(f"mutant {row['id']}: yosys is not installed, so the proof cannot run", flush=True)
        return False
    print(f"mutant {row['id']}: equivalence of {module} by an inductive relation "
          f"at LANE_SAMPLES={lanes}", flush=True)
    if stream:
        print(f"mutant {row['id']}: only for inputs where {stream['rule']}", flush=True)
    start = time.monotonic()
    limit = int(os.environ.get("EQY_TIMEOUT", "1200"))

    # Turn registers and black-box ports into ports, and list them. A register that
    # no whole wire names (rk_fft's scale_pipe) stays behind after the first pass,
    # so its nets are split by driver and a second pass takes it.
    exposed = work / "exposed.il"
    script += ("expose -evert -evert-dff gold/c:* gate/c:*\nopt_clean\nsplitnets -driver\n"
               "expose -evert-dff gold/t:$dff gate/t:$dff\nopt_clean\n"
               "setundef -undriven -zero\nsetundef -zero\n"
               f"tee -q -o {work / 'gold.ports'} portlist gold\n"
               f"tee -q -o {work / 'gate.ports'} portlist gate\n"
               f"write_rtlil {exposed}\n")
    config = work / f"{module}.ys"
    config.write_text(script)
    log = work / "equiv.log"
    status = run_yosys(row, log, config, limit)
    if status != 0:
        if status is not None:
            print(f"mutant {row['id']}: not proved (yosys exit {status}, log {log})", flush=True)
        return False
    ports = read_ports(work / "gold.ports")
    named = {register for register, *_ in differ}
    texts = [field[1] for field in differ if len(field) == 2]
    texts += [stream["earlier"], stream["allowed"]] if stream else []
    named |= {name for text in texts for name in re.findall(r"\{(?:gate\.)?([\w.]+)\}", text)}
    missing = [name for name in sorted(named) if name != "earlier" and (
        ports.get(name[3:], ("",))[0] != "input" if name.startswith("in.")
        else f"{name}.q" not in ports or f"{name}.d" not in ports)]
    if ports != read_ports(work / "gate.ports") or missing:
        print(f"mutant {row['id']}: not proved, the sides' ports differ or lack {missing}", flush=True)
        return False

    return solve_relation(row, work, ports, differ, lanes, start + limit, stream)


def solve_relation(row, work, ports, differ, lanes, deadline, stream=None):
    """Prove the relation on the exposed sides in work/exposed.il.

    The relation is built into the inputs and asserted on the next values and the
    outputs, and ABC proves the miter, because its fraiging merges the two sides'
    copies of the logic behind the valid bits. Yosys sat had not finished after 20
    minutes on the same problem.
    """
    start = time.monotonic()
    limit = max(deadline - start, 1)
    exposed = work / "exposed.il"
    wrapper = work / "relation.sv"
    write_relation(ports, differ, exposed.read_text(), wrapper, stream)
    aiger = work / "relation.aig"
    check = work / "relation.ys"
    check.write_text(f"read_rtlil {exposed}\nread_verilog -sv -formal {wrapper}\n"
                     "hierarchy -top relation\nproc\nchformal -lower\nflatten\n"
                     "opt_merge -share_all\nopt -fast -full\nopt_merge -share_all\nopt -fast -full\n"
                     "miter -assert relation\nopt -fast -full\ntechmap\nopt -fast\naigmap\n"
                     f"opt_clean\nwrite_aiger -zinit {aiger}\n")
    status = run_yosys(row, work / "relation.log", check, max(limit - (time.monotonic() - start), 1))
    if status != 0:
        if status is not None:
            print(f"mutant {row['id']}: not proved (yosys exit {status}, log {work / 'relation.log'})",
                  flush=True)
        return False
    if shutil.which("yosys-abc") is None:
        print(f"mutant {row['id']}: yosys-abc is not installed, so the proof cannot run", flush=True)
        return False
    remaining = max(limit - (time.monotonic() - start), 1)
    try:
        status = subprocess.run(["yosys-abc", "-c", f"read_aiger {aiger}; &get -n; &cec -m"],
                                capture_output=True, text=True, timeout=remaining,
                                env=dict(os.environ, TMPDIR="/tmp"), preexec_fn=cap_memory)
    except subprocess.TimeoutExpired:
        print(f"mutant {row['id']}: not proved, abc stopped after {limit:.0f} s", flush=True)
        return False
    took = time.monotonic() - start
    (work / "abc.log").write_text(status.stdout + status.stderr)
    verdicts = re.findall(r"Networks are [A-Za-z ]+\.", status.stdout)
    for line in verdicts:
        print(f"  {line}")
    if status.returncode == 0 and verdicts and verdicts[-1] == "Networks are equivalent.":
        print(f"mutant {row['id']}: equivalent at LANE_SAMPLES={lanes} ({took:.0f} s)", flush=True)
        return True
    print(f"mutant {row['id']}: not proved (abc exit {status.returncode}, {took:.0f} s, "
          f"log {work / 'abc.log'})", flush=True)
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

    # Run the unit's own test, or a top-level case, on the copy, reduced build only
    env = dict(os.environ, RTL_DIR=str(copy), BUILD=str(copy.parent / "build"),
               VL_JOBS=os.environ.get("VL_JOBS", "2"))
    test, _, case = row["test"].partition(":")

    # Reuse the vectors of the unit's own run of the case, which do not depend on the RTL.
    # A top-level case takes them from the model cache of the build folder instead,
    # because a case that copied its vectors from that cache lists none of them.
    if test == "top":
        env["VECTOR_CACHE"] = str(BUILD / "model_runs")
    else:
        env["VECTORS_FROM"] = str(BUILD / (f"{test}.{case}" if case else test) / "16")

    # Take the precompiled headers of the unit's own build while the mutant leaves the
    # headers unchanged. run_test.sh waits for a running build of the unit only then.
    env["PCH_FROM"] = str(BUILD / test / "obj_16")
    directory = "dv/top" if test == "top" else f"dv/unit/{test}"
    subprocess.run(["bash", str(ROOT / "scripts" / "run_test.sh"), directory, "16", "4"]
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
    took = f"{result['seconds']:.0f} s"
    if result["build"] is not None:
        took += f", build {result['build']:.0f} s"
    if result.get("cpu") is not None:
        took += f", CPU {result['cpu']:.0f} s"
    if verdict in ("sim", "check"):
        return "killed", f"{where}: killed ({verdict}, {took})"
    if verdict == "equivalent":
        return "proved", f"mutant {row['id']} ({row['unit']}): proved equivalent ({took})"
    if verdict == "waived":
        return "waived", f"mutant {row['id']} ({row['unit']}) waived: {row.get('note', '')}"
    if verdict in ("build-oom", "sim-oom"):
        step = verdict.split("-")[0]
        return "undecided", (f"{where}: no verdict, the {'build' if step == 'build' else 'simulation'} "
                             f"was stopped by the out-of-memory killer or a failed allocation ({took})")
    if verdict == "build":
        return "undecided", f"{where}: does not build, no verdict until the row leaves the table ({took})"
    if verdict == "none":
        return "survived", f"{where}: survived ({took})"
    if verdict == "stale":
        return "undecided", f"{where}: no verdict, the old text is not on its line"
    if verdict == "no reason":
        return "undecided", f"mutant {row['id']} ({row['unit']}): waived without a reason, no verdict"
    if verdict == "unmarked":
        return "undecided", f"{where}: no verdict, its ci column is {row['ci']!r}"
    if verdict == "open":
        return "undecided", f"mutant {row['id']} ({row['unit']}): no verdict, the proof did not close " \
            f"({took})"
    if verdict == "missing":
        return "undecided", f"{where}: no verdict was kept for it"
    # A failed vector generator, a time-out or an open proof decides nothing
    return "undecided", f"{where}: no verdict ({verdict}, {took})"


def decide(row):
    """Run, prove or waive one row by its ci column; returns the result."""
    start = time.monotonic()
    if row["ci"] == "yes":
        return run_one(row)
    result = {"verdict": "unmarked", "build": None, "line": None}
    if row["ci"] == "eqy":
        index = locate((ROOT / row["file"]).read_text().splitlines(), row)
        proved = index is not None and prove_one(row, 16, 4)
        result["verdict"] = "equivalent" if proved else "open" if index is not None else "stale"
        result["line"] = None if index is None else index + 1
    elif row["ci"] == "waived":
        result["verdict"] = waiver(row)
    result["seconds"] = time.monotonic() - start
    return result


def waiver(row):
    """A waived row stands only with its reason written in the note column."""
    return "waived" if row.get("note", "").strip() else "no reason"


def run_single(row_id):
    """Run or prove one row and keep the verdict for report."""
    rows = [row for row in read_table() if row["id"] == row_id]
    if not rows:
        print(f"mutant {row_id}: no such row", flush=True)
        return 1
    row = rows[0]
    result = decide(row)

    # This process runs one row, so its children's CPU time is the row's own
    usage = resource.getrusage(resource.RUSAGE_CHILDREN)
    result["cpu"] = usage.ru_utime + usage.ru_stime
    verdict_file(row).parent.mkdir(parents=True, exist_ok=True)
    verdict_file(row).write_text(json.dumps(result))
    print(describe(row, result)[1], flush=True)
    return 0


def ci_rows():
    """The rows that make test runs or proves, one job each."""
    return [row for row in read_table() if row["ci"] in ("yes", "eqy")]


def run(ids):
    """Run the test of every row marked yes, prove every row marked eqy and print the waivers."""
    placed = check()
    rows = read_table()
    if ids and ids != ["all"]:
        rows = [row for row in rows if row["id"] in ids]
        missing = sorted(set(ids) - {row["id"] for row in rows})
        if missing:
            print(f"mutants: no rows {', '.join(missing)}", flush=True)
            placed = 1
    jobs = int(os.environ.get("JOBS", len(os.sched_getaffinity(0))))
    tests = [row for row in rows if row["ci"] == "yes"]
    print(f"mutants: {len(rows)} deliberate test bugs, the tests of {len(tests)} rows {jobs} at a time, "
          f"then the proofs one at a time", flush=True)
    results = {}
    with ThreadPoolExecutor(max_workers=jobs) as pool:
        for row, result in zip(tests, pool.map(run_one, tests)):
            results[row["id"]] = result
            print(describe(row, result)[1], flush=True)
    for row in rows:
        if row["id"] not in results:
            results[row["id"]] = decide(row)
            print(describe(row, results[row["id"]])[1], flush=True)
    return summarize(rows, [results[row["id"]] for row in rows]) or placed


def summarize(rows, results):
    """Print the counts of the verdicts; fails unless every row is killed, proved or waived."""
    counts = {"killed": 0, "proved": 0, "waived": 0, "survived": 0, "undecided": 0}
    for row, result in zip(rows, results):
        counts[describe(row, result)[0]] += 1
    limit = int(os.environ.get("MUTANT_WAIVERS", "2"))
    print(f"== mutants: {len(rows)} rows, {counts['killed']} killed, {counts['proved']} proved equivalent, "
          f"{counts['waived']} waived, {counts['survived']} surviving, "
          f"{counts['undecided']} without a verdict", flush=True)
    if counts["waived"] > limit:
        print(f"mutants: {counts['waived']} rows waived, more than the {limit} allowed", flush=True)
        return 1
    return 0 if counts["survived"] == 0 and counts["undecided"] == 0 else 1


def report():
    """Check the rows, and sum up the verdicts that one kept for every row of the table."""
    placed = check()
    rows = read_table()
    results = []
    for row in rows:
        path = verdict_file(row)
        if row["ci"] in ("yes", "eqy") and path.exists():
            results.append(json.loads(path.read_text()))
        elif row["ci"] in ("yes", "eqy"):
            results.append({"verdict": "missing", "build": None, "line": None, "seconds": 0})
        else:
            results.append({"verdict": waiver(row) if row["ci"] == "waived" else "unmarked",
                            "build": None, "line": None, "seconds": 0})
        print(describe(row, results[-1])[1], flush=True)
    print(f"mutants: CPU {sum(result.get('cpu') or 0 for result in results):.0f} s in all", flush=True)
    return summarize(rows, results) or placed


def main():
    if len(sys.argv) >= 3 and sys.argv[1] == "draw":
        draw(int(sys.argv[2]), sys.argv[3:])
        return 0
    if len(sys.argv) >= 2 and sys.argv[1] == "run":
        return run(sys.argv[2:])
    if len(sys.argv) == 2 and sys.argv[1] == "check":
        return check()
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
