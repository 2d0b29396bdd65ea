#!/usr/bin/env python3
"""Layout summary: routed timing at both corners, DRC and run time"""

import re
import sys
from pathlib import Path


def slack(path):
    match = re.search(r"^\s*(-?[\d.]+)\s+slack \((?:MET|VIOLATED)\)", path.read_text(), re.M)
    return float(match.group(1)) if match else None


def main():
    work, design = Path(sys.argv[1]), sys.argv[2]
    label = f"{design} {sys.argv[4]}" if len(sys.argv) > 4 and sys.argv[4] else design
    failures = []

    # Check the flow and its final database
    if sys.argv[3] != "0":
        failures.append(f"flow exited with status {sys.argv[3]}")
    results = list(work.glob(f"results/asap7/{design}/base/6_final.odb"))
    if not results:
        failures.append("no 6_final.odb")

    # Read the slack of each corner
    rows = []
    for corner in ("WC", "BC"):
        for check in ("setup", "hold"):
            report = work / f"final_{check}_{corner}.txt"
            value = slack(report) if report.exists() else None
            if value is None:
                failures.append(f"no {check} slack at {corner}")
                continue
            rows.append(f"{corner} {check} {value:.1f} ps")
            if value < 0:
                failures.append(f"{check} violated at {corner} ({value:.1f} ps)")

    # Take the cell and net counts of the routed database
    counts = {}
    nets_report = work / "final_nets.txt"
    if nets_report.exists():
        for line in nets_report.read_text().splitlines():
            match = re.fullmatch(r"(cells|macros|nets|unrouted) (\d+)", line.strip())
            if not match:
                failures.append(f"unparsed line in {nets_report.name}: {line!r}")
                continue
            counts[match.group(1)] = int(match.group(2))
    for key in ("cells", "macros", "nets", "unrouted"):
        if key not in counts:
            failures.append(f"no {key} count")
    if "cells" in counts and "macros" in counts:
        rows.insert(0, f"{counts['cells']} cells, {counts['macros']} macros")
    if "nets" in counts and "unrouted" in counts:
        rows.append(f"{counts['nets'] - counts['unrouted']} of {counts['nets']} nets routed")
        if counts["unrouted"]:
            failures.append(f"{counts['unrouted']} nets not routed")

    # Count routing DRC violations in the report and in the router's log
    logs = work / f"logs/asap7/{design}/base"
    route_log = logs / "5_2_route.log"
    logged = None
    if route_log.exists():
        found = re.findall(r"Number of violations = (\d+)", route_log.read_text(errors="replace"))
        if found:
            logged = int(found[-1])
    if logged is None:
        failures.append("no violation count in the routing log")
    drc_report = work / f"reports/asap7/{design}/base/5_route_drc.rpt"
    reported = None
    if drc_report.exists():
        reported = len(re.findall(r"^\s*violation type", drc_report.read_text(), re.M | re.I))
    elif logged != 0:
        failures.append("no routing DRC report")
    violations = reported if reported is not None else logged
    if violations is not None:
        rows.append(f"routing DRC {violations}")
        if violations:
            failures.append(f"{violations} routing DRC violations")
        if logged is not None and reported is not None and logged != reported:
            failures.append(f"routing log counts {logged} violations, the report {reported}")

    # Add the run time and the peak memory of the steps
    total = 0.0
    peak = 0
    for log in sorted(logs.glob("*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        text = log.read_text(errors="replace")
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", text)
        if match:
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
        for memory in re.findall(r"Peak memory: (\d+)KB", text):
            peak = max(peak, int(memory))
    rows.append(f"flow run time {total / 60:.1f} min, peak memory {peak / 1e6:.1f} GB")

    summary = f"{label}: " + ", ".join(rows)
    (work / "summary.txt").write_text(summary + "\n" + "".join(f"  {f}\n" for f in failures))
    if failures:
        print(f"FAIL pnr {summary}; " + "; ".join(failures))
        sys.exit(1)
    print(f"PASS pnr {summary}")


main()
