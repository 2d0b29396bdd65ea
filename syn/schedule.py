#!/usr/bin/env python3
"""Unit synthesis schedule"""

import os
import subprocess
import sys
import time

GB = 1000000000


def read_lines(path, default, ceiling):
    """Read folder, models and line of every selected line, with the memory it may take"""
    lines = []
    for index, row in enumerate(open(path)):
        folder, models, text = row.rstrip("\n").split("\t")
        memory = default
        for word in text.split():
            if word.startswith("memory="):
                memory = int(float(word[len("memory="):]) * GB)
        lines.append({"index": index, "folder": folder, "models": [m for m in models.split(",") if m],
                      "text": text, "memory": min(memory, ceiling), "box": " blackbox=" in text})
    return lines


def main():
    path, jobs, box_jobs, budget, default, ceiling = sys.argv[1], *map(int, sys.argv[2:7])
    lines = read_lines(path, default, ceiling)
    selected = {line["folder"] for line in lines}

    # Count the lines that wait on each line, to start those early
    waiting = {folder: 0 for folder in selected}
    for line in lines:
        for model in line["models"]:
            if model in waiting:
                waiting[model] += 1

    pending = sorted(lines, key=lambda line: (-line["memory"], -waiting[line["folder"]], line["index"]))
    done = set()
    running = {}
    while pending or running:
        # Start every line whose models are done, while cores and memory last
        used = sum(line["memory"] for line in running.values())
        boxes = sum(line["box"] for line in running.values())
        for line in list(pending):
            if len(running) >= jobs:
                break
            if any(model in selected and model not in done for model in line["models"]):
                continue
            if line["box"] and boxes >= box_jobs:
                continue
            # A line that needs more than the whole budget runs alone, capped at the budget
            memory = min(line["memory"], budget)
            if running and used + memory > budget:
                continue
            environment = dict(os.environ, SYN_CAP=str(memory))
            process = subprocess.Popen(["bash", "-c", "set -f; run_unit $1", "_", line["text"]], env=environment)
            running[process] = dict(line, memory=memory)
            pending.remove(line)
            used += memory
            boxes += line["box"]

        # Report lines whose models can never be made
        if not running:
            for line in pending:
                print(f"FAIL synth {line['text'].split()[0]}: its black boxes wait on each other", flush=True)
            break

        # Wait for any line to end
        while True:
            ended = [process for process in running if process.poll() is not None]
            if ended:
                break
            time.sleep(1)
        for process in ended:
            done.add(running.pop(process)["folder"])


main()
