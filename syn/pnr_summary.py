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

    # Count routing DRC violations
    drc_reports = list(work.glob(f"reports/asap7/{design}/base/5_route_drc.rpt"))
    if drc_reports:
        violations = len(re.findall(r"^\s*violation type", drc_reports[0].read_text(), re.M | re.I))
        rows.append(f"routing DRC {violations}")
        if violations:
            failures.append(f"{violations} routing DRC violations")
    else:
        failures.append("no routing DRC report")

    # Add the run time of each step
    total = 0.0
    for log in sorted(work.glob(f"logs/asap7/{design}/base/*.log")):
        if log.name.endswith(".tmp.log"):
            continue
        match = re.search(r"Elapsed time: (?:(\d+):)?(\d+):([\d.]+)", log.read_text(errors="replace"))
        if match:
            hours, minutes, seconds = match.groups()
            total += int(hours or 0) * 3600 + int(minutes) * 60 + float(seconds)
    rows.append(f"flow run time {total / 60:.1f} min")

    summary = f"{design}: " + ", ".join(rows)
    (work / "summary.txt").write_text(summary + "\n" + "".join(f"  {f}\n" for f in failures))
    if failures:
        print(f"FAIL pnr {summary}; " + "; ".join(failures))
        sys.exit(1)
    print(f"PASS pnr {summary}")


main()
