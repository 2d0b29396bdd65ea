#!/usr/bin/env python3
"""Unit timing summary"""

import re
import sys
from pathlib import Path

# Setup of an input that enters a flip-flop with no logic ahead of it (about
# 25 ps for the flip-flops of the slow corner)
SETUP_BARE = 30.0


def fail(top, reason):
    print(f"FAIL synth {top}: {reason}")
    sys.exit(0)


def model_crossings(path):
    """Count the input bits with logic ahead of their first register and the
    combinational arcs of a timing model"""
    text = path.read_text()
    logic_inputs = 0
    inputs = 0
    for pin in re.finditer(r'pin\("[^"]+"\) \{\s*direction : input;(.*?)\n    \}', text, re.S):
        setups = [block.split("timing()")[0] for block in pin.group(1).split("timing_type : setup_rising;")[1:]]
        if not setups:
            continue
        inputs += 1
        values = [float(value) for block in setups for row in re.findall(r'values\(([^)]*)\)', block)
                  for value in re.findall(r"-?\d+\.?\d*(?:e-?\d+)?", row)]
        if values and max(values) > SETUP_BARE:
            logic_inputs += 1
    combinational = len(re.findall(r"timing_type : combinational;", text))
    return logic_inputs, inputs, combinational


def main():
    top, out, synth_time, params = sys.argv[1], Path(sys.argv[2]), sys.argv[3], sys.argv[4]
    share = sys.argv[5] if len(sys.argv) > 5 else ""
    registered = sys.argv[6] if len(sys.argv) > 6 else ""
    model = len(sys.argv) > 7 and sys.argv[7] == "1"
    blackbox = sys.argv[8] if len(sys.argv) > 8 else ""
    endpoints = sys.argv[9].split() if len(sys.argv) > 9 else []

    # Read worst setup and hold slack
    slack_text = (out / "slack.txt").read_text() if (out / "slack.txt").exists() else ""
    values = re.findall(r"^worst slack (?:max|min) (\S+)", slack_text, re.M)
    if len(values) != 2:
        fail(top, f"no worst slack in {out}/slack.txt")
    try:
        setup, hold = (float(value) for value in values)
    except ValueError:
        fail(top, f"unparsed slack {values} in {out}/slack.txt")

    # A unit with a model is judged on its register-to-register paths, because
    # the parent times its ports through the model
    internal = None
    if model:
        internal_text = (out / "internal.txt").read_text() if (out / "internal.txt").exists() else ""
        internal_slack = re.search(r"^\s*(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)", internal_text, re.M)
        if not internal_slack:
            fail(top, f"no register-to-register path in {out}/internal.txt")
        internal = float(internal_slack.group(1))
        if not (out / "model.lib").exists():
            fail(top, f"no timing model {out}/model.lib")
        logic_inputs, inputs, combinational = model_crossings(out / "model.lib")

    # Read the slack of each named register
    endpoint_words = ""
    for index, pattern in enumerate(endpoints):
        path = out / f"endpoint{index}.txt"
        found = re.search(r"^\s*(-?\d+\.\d+)\s+slack \((?:MET|VIOLATED)\)",
                          path.read_text() if path.exists() else "", re.M)
        if not found:
            fail(top, f"no path to {pattern} in {path}")
        endpoint_words += f"{pattern} {float(found.group(1)):.1f} ps, "

    # Read the worst path ends and its depth
    path_text = internal_text if model else (out / "setup.txt").read_text()
    start = re.search(r"^Startpoint: (\S+)", path_text, re.M)
    end = re.search(r"^Endpoint: (\S+)", path_text, re.M)
    if not start or not end:
        fail(top, f"no worst path in {out}")
    depth = len(re.findall(r"^\s+\S+\s+\S+\s+\S+\s+\S+\s+\S+\s+[\^v] \S+/\S+ \(\w+\)$", path_text, re.M))

    # Read cell count and area
    cells_text = (out / "cells.txt").read_text()
    cells = re.findall(r"^\s+(\d+)\s+(?:\S+\s+)?cells$", cells_text, re.M)
    area = re.findall(r"Chip area for (?:top )?module .*?: (\S+)", cells_text)
    if not cells or not area:
        fail(top, f"no cell count in {out}/cells.txt")

    # Read peak memory of synthesis and timing
    memory = []
    for name in ("yosys.time", "sta.time"):
        peak = re.search(r"Maximum resident set size \(kbytes\): (\d+)",
                         (out / name).read_text() if (out / name).exists() else "")
        if not peak:
            fail(top, f"no peak memory in {out}/{name}")
        memory.append(int(peak.group(1)) / 1e6)

    # Every endpoint must be constrained, but for those that only a constant
    # output of a black box drives
    check_text = (out / "check_setup.txt").read_text()
    unused_path = out / "idle_endpoints.txt"
    unused = set(unused_path.read_text().split()) if unused_path.exists() else set()
    listed = re.search(r"unconstrained endpoints\.\n((?:\s+\S+\n?)*)", check_text)
    endpoints_left = set(listed.group(1).split()) - unused if listed else set()
    unconstrained = bool(endpoints_left) or ("unconstrained" in check_text.lower() and not listed)
    unused_words = f"{len(unused)} endpoints fed only by constant black-box outputs, " if unused else ""

    if internal is not None:
        slack_words = (f"setup slack {internal:.1f} ps register to register "
                       f"({setup:.1f} ps with the ports, timed in the parent), "
                       f"model with logic ahead of the first register on {logic_inputs} of "
                       f"{inputs} input bits and {combinational} combinational arcs")
        verdict = internal
    else:
        slack_words = f"setup slack {setup:.1f} ps"
        verdict = setup
    row = (f"{top} {params or '-'}: {slack_words}, hold slack {hold:.1f} ps, "
           f"{cells[-1]} cells, area {float(area[-1]):.1f} um2, synthesis {synth_time} s, "
           f"peak memory {memory[0]:.1f} GB synthesis, {memory[1]:.1f} GB timing, "
           f"{'shared ' + share + ', ' if share else ''}"
           f"{'registered inputs ' + registered + ', ' if registered else ''}"
           f"{'black boxes ' + blackbox + ', ' if blackbox else ''}"
           f"{'endpoints ' + endpoint_words if endpoint_words else ''}"
           f"{unused_words}"
           f"worst path {start.group(1)} -> {end.group(1)} ({depth} cells)")
    (out / "result.txt").write_text(row + "\n")
    if unconstrained:
        print(f"FAIL synth {row}, unconstrained endpoints in {out}/check_setup.txt")
        return
    # Hold is reported only. Before clock tree synthesis the input paths show
    # the 20 ps minimum input delay against 50 ps of uncertainty.
    if verdict < 0:
        print(f"FAIL synth {row}")
        return
    print(f"PASS synth {row}")


main()
