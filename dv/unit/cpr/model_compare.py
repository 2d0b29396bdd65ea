"""Bit-exact comparison of the rk_cpr output with the transaction-level model"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))

BLOCK = 120


def run(out, blocks, case, settings, decisions=None):
    """Run the model on the stimulus and return its output blocks.

    Pass a list as ``decisions`` to collect every slip decision as
    (polarization, tag), in the order rk_cpr pulses ``slip_event``.
    """
    from rk_model import cpr as model_cpr
    rx = {}
    for pol in ("x", "y"):
        raw = np.load(out / f"rx_{pol}.npy")
        rx[pol] = (np.clip(np.floor(raw.real + 0.5), -2048, 2047).astype(np.int64),
                   np.clip(np.floor(raw.imag + 0.5), -2048, 2047).astype(np.int64))
    slip_log2 = case.get("slip_log2", settings.SLIP_LOG2)
    model = model_cpr.Cpr(qam16=case["qam16"], slip_blocks_log2=slip_log2)
    model.commit(0, case["qam16"])
    word = int(np.floor(settings.FREQ_OFFSET / 64e9 * 2 ** 23 + 0.5))
    unlock = case.get("unlock", (settings.NO_BLOCK, settings.NO_BLOCK))
    size_block, size_log2 = case.get("size_change", (settings.NO_BLOCK, slip_log2))
    outputs = []
    for block in range(blocks + 1 + settings.DELAY_BLOCKS):
        if block == settings.FREQ_BLOCK:
            model.set_freq(word, (settings.FREQ_BLOCK + 64) & 0xFF)
        if block == case.get("mode_block"):
            model.commit(block & 0xFF, not case["qam16"])
        part = slice(block * BLOCK, (block + 1) * BLOCK)
        result = model.process(block & 0xFF, rx["x"][0][part], rx["x"][1][part], rx["y"][0][part],
                               rx["y"][1][part],
                               frame_lock=block >= settings.LOCK_BLOCK and not unlock[0] <= block < unlock[1],
                               frame_sym=settings.FRAME_SYM, frame_ref_tag=settings.REF_TAG,
                               slip_blocks_log2=size_log2 if block >= size_block else slip_log2)
        if decisions is not None and model.core is not None:
            decisions.extend((pol, model.core["tag"]) for pol in ("x", "y") if model.core["slip_" + pol])
        if result is not None:
            outputs.append(result)
    return outputs


def compare(out, values, case, settings, decisions=None):
    """Return (blocks compared, first mismatching block or None) against the model."""
    blocks = len(values) // BLOCK
    outputs = run(out, blocks, case, settings, decisions)
    for index, result in enumerate(outputs[:blocks]):
        got = values[index * BLOCK:(index + 1) * BLOCK]
        want = np.stack([result["x_re"], result["x_im"], result["y_re"], result["y_im"],
                         result["phase_x"], result["phase_y"], result["dec_x"], result["dec_y"]],
                        axis=1)
        if not np.array_equal(got, want):
            return index, index
    return min(len(outputs), blocks), None
