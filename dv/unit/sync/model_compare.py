"""Compare the rk_sync events with the transaction-level model"""

import json
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

BLOCK = 120


def model_events(out, settings):
    """Lock changes (value, first block that sees it - 1), counts, words and reports from rk_model.sync."""
    from rk_model import sync as model_sync
    columns = np.load(out / "columns.npy")
    expect = json.loads((out / "expect.json").read_text())
    restarts = set(expect.get("restarts", []))
    holds = set(expect.get("holds", []))
    model = model_sync.Sync(thresh=settings.THRESH, miss_limit=settings.MISS_LIMIT)
    lock = conf = False
    found = {"conf": [], "lock": [], "frame": 0, "miss": 0, "loss": 0, "freq": [], "det": [], "drop": 0, "peak": [],
             "exchange": [], "response": []}
    for block in range(columns.shape[1] // BLOCK):
        part = slice(block * BLOCK, (block + 1) * BLOCK)
        result = model.process(block & 0xFF, *(columns[k][part] for k in range(4)),
                               restart=block in restarts, hold=block in holds)
        if result["frame_lock"] != lock:
            lock = result["frame_lock"]
            found["lock"].append((int(lock), block - 1))
        if result["frame_conf"] != conf:
            conf = result["frame_conf"]
            found["conf"].append((int(conf), block - 1))
        found["frame"] += int(result["frame_event"])
        found["miss"] += int(result["frame_miss_event"])
        found["loss"] += int(result["frame_loss_event"])
        found["drop"] += int(result["det_drop"])
        if result["det"] is not None:
            det = result["det"]
            found["det"].append((det["sym"], det["tag"], int(det["confirm"])))
        if result["det_peak"] is not None:
            peak = result["det_peak"]
            found["peak"].append((int(peak["tag"]), *(int(v) for v in peak["peak"])))
            found["response"].append((int(peak["tag"]), int(peak["frame"][0]), int(peak["frame"][1])))
        if result["exchange"] is not None:
            found["exchange"].append(int(result["exchange"]))
        if result["freq"] is not None:
            found["freq"].append((int(result["freq"][0]), int(result["freq"][1])))
    return found
