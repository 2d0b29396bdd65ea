"""Carrier recovery model tests"""

import re

import numpy as np

from conftest import REPO_ROOT
from rk_model import cpr, frame


def header_words():
    text = (REPO_ROOT / "rtl" / "rk_cpr_tab.vh").read_text()
    return {name: int(value, 16)
            for name, value in re.findall(r"`define\s+(RK_CPR_\w+)\s+\d+'h([0-9a-f]+)", text)}


def unpack(word, count, width):
    values = [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]
    return [v - (1 << width) if v >> (width - 1) else v for v in values]


def test_tables_match_header():
    words = header_words()
    checks = [("ROT_C", cpr.ROT_C, 14), ("ROT_S", cpr.ROT_S, 14), ("COARSE_C", cpr.COARSE_C, 9),
              ("COARSE_S", cpr.COARSE_S, 9), ("FINE_C", cpr.FINE_C, 12), ("FINE_S", cpr.FINE_S, 12),
              ("PHASE_C", cpr.PHASE_C, 14), ("PHASE_S", cpr.PHASE_S, 14)]
    for name, table, width in checks:
        print(f"comparing RK_CPR_{name}")
        assert unpack(words["RK_CPR_" + name], len(table), width) == table.tolist()


def qpsk_frames(rng, frames, offset):
    out = {}
    for pol in ("x", "y"):
        known_re, known_im, known = frame.frame_symbols(pol)
        payload = 572 * (rng.integers(0, 2, (2, known.size)) * 2 - 1)
        one = np.where(known, known_re, payload[0]) + 1j * np.where(known, known_im, payload[1])
        lead = 572 * ((rng.integers(0, 2, offset) * 2 - 1) + 1j * (rng.integers(0, 2, offset) * 2 - 1))
        out[pol] = np.concatenate([lead, np.tile(one, frames)])
    return out


def run(unit, received, blocks, frame_start=None, start_tag=0, unlocked=range(0)):
    outputs = []
    for block in range(blocks):
        part = slice(120 * block, 120 * block + 120)
        tag = (start_tag + block) & 0xFF
        frame_info = {}
        if frame_start is not None:
            frame_info = {"frame_lock": block not in unlocked, "frame_sym": frame_start % 120,
                          "frame_ref_tag": (start_tag + frame_start // 120) & 0xFF}
        out = unit.process(tag, received["x"][0][part], received["x"][1][part],
                           received["y"][0][part], received["y"][1][part], **frame_info)
        if out is not None:
            outputs.append(out)
    return outputs


def impair(rng, sent, freq, linewidth_step, noise, step_at=None):
    count = (len(sent["x"]) // 120) * 120
    walk = np.cumsum(rng.normal(scale=linewidth_step, size=count)) + 0.2
    phase = 2 * np.pi * freq * np.arange(count) + walk
    for start in ([] if step_at is None else np.atleast_1d(step_at)):
        phase[start:] += np.pi / 2
    received = {}
    for pol in ("x", "y"):
        values = sent[pol][:count] * np.exp(1j * phase) + noise * (rng.normal(size=count) + 1j * rng.normal(size=count))
        received[pol] = (np.clip(np.round(values.real), -2048, 2047).astype(np.int64),
                         np.clip(np.round(values.imag), -2048, 2047).astype(np.int64))
    return received, count // 120


def quadrant_errors(outputs, sent, pol):
    got = np.concatenate([o[pol + "_re"] + 1j * o[pol + "_im"] for o in outputs])
    want = sent[pol][:got.size]
    decided = np.sign(got.real) + 1j * np.sign(got.imag)
    return np.mean(decided != np.sign(want.real) + 1j * np.sign(want.imag))


def test_tracks_phase_noise_and_frequency():
    rng = np.random.default_rng(19)
    sent = qpsk_frames(rng, 2, 70)
    freq = 2.0e-4
    received, blocks = impair(rng, sent, freq, np.sqrt(2 * np.pi * 200e3 / 64e9), 15.0)
    unit = cpr.Cpr()
    unit.set_freq(round(freq * 2 ** 23), 0)
    outputs = run(unit, received, blocks, frame_start=70)
    errors = quadrant_errors(outputs, sent, "x")
    slips = sum(o["slip_x"] != 0 for o in outputs)
    print(f"cpr: symbol error rate {errors:.4f}, {slips} slips counted")
    assert errors < 1e-3
    assert slips == 0


def test_phase_step_counted_once():
    rng = np.random.default_rng(20)
    sent = qpsk_frames(rng, 2, 70)
    step_at = 120 * 60 + 17
    received, blocks = impair(rng, sent, 0.0, 1e-4, 15.0, step_at=step_at)
    unit = cpr.Cpr(slip_blocks_log2=3)
    outputs = run(unit, received, blocks, frame_start=70)
    slips = [(o["tag"], o["slip_x"]) for o in outputs if o["slip_x"]]
    print(f"cpr: slips {slips}")
    assert len(slips) == 1 and slips[0][1] == 1

    # The line takes the turn back to the block of the step
    damaged = [o["tag"] for o in outputs
               if quadrant_errors([o], {"x": sent["x"][120 * o["tag"]:]}, "x") > 0.2]
    print(f"cpr: blocks in a wrong quadrant {damaged}")
    assert set(damaged) <= {60, 61}


def test_correction_ends_without_frame_lock():
    rng = np.random.default_rng(21)
    sent = qpsk_frames(rng, 2, 70)
    steps = [120 * 58 + 17, 120 * 137 + 17]
    received, blocks = impair(rng, sent, 0.0, 1e-4, 15.0, step_at=steps)
    unit = cpr.Cpr(slip_blocks_log2=3)

    # Drop frame lock over block 95, where the first correction ends
    outputs = run(unit, received, blocks, frame_start=70, unlocked=range(80, 110))
    slips = [(o["tag"], o["slip_x"]) for o in outputs if o["slip_x"]]
    print(f"cpr: slips {slips}")
    assert slips == [(63, 1), (143, 1)]

    damaged = [o["tag"] for o in outputs
               if quadrant_errors([o], {"x": sent["x"][120 * o["tag"]:]}, "x") > 0.2]
    print(f"cpr: blocks in a wrong quadrant {damaged}")
    assert set(damaged) <= {58, 59, 137, 138}


def test_close_decisions_take_effect_in_order():
    rng = np.random.default_rng(22)
    sent = qpsk_frames(rng, 2, 70)
    steps = [120 * 60 + 17, 120 * 86 + 17]
    received, blocks = impair(rng, sent, 0.0, 1e-4, 15.0, step_at=steps)
    unit = cpr.Cpr(slip_blocks_log2=1)
    outputs = run(unit, received, blocks, frame_start=70)
    slips = [(o["tag"], o["slip_x"]) for o in outputs if o["slip_x"]]
    print(f"cpr: slips {slips}")
    assert slips == [(61, 1), (87, 1)]

    # Each decision reaches the unwrap 32 blocks after its own group
    offsets = {o["tag"]: o["offset_x"] for o in outputs}
    print(f"cpr: unwrap offsets at blocks 92, 93, 118, 119: "
          f"{[offsets[tag] for tag in (92, 93, 118, 119)]}")
    assert [offsets[tag] for tag in (92, 93, 118, 119)] == [0, 1, 1, 2]

    damaged = [o["tag"] for o in outputs
               if quadrant_errors([o], {"x": sent["x"][120 * o["tag"]:]}, "x") > 0.2]
    print(f"cpr: blocks in a wrong quadrant {damaged}")
    assert set(damaged) <= {60, 61, 86, 87}


def test_locate_picks_the_change():
    window = [(-100, 100, True)] * 3 + [(100, 100, True)] * 5 + [(0, 0, False)]
    assert cpr.locate(window, 1) == 2
    assert cpr.locate([(-100, -100, True)] * 4, 2) == 3
    assert cpr.locate([(100, 100, True)] * 4, 3) == 0


def test_no_fine_bias_on_clean_points():
    rng = np.random.default_rng(5)
    errors = []
    for qam16 in (False, True):
        for _ in range(40):
            phi = rng.uniform(-1 / 8, 1 / 8)
            if qam16:
                levels = np.array([-768, -256, 256, 768])
                sent = rng.choice(levels, 360) + 1j * rng.choice(levels, 360)
            else:
                sent = 572 * (rng.choice([-1, 1], 360) + 1j * rng.choice([-1, 1], 360))
            values = sent * np.exp(2j * np.pi * phi)
            re = np.floor(values.real + 0.5).astype(np.int64)
            im = np.floor(values.imag + 0.5).astype(np.int64)
            unit = cpr.Cpr(qam16=qam16)
            for block in range(3):
                part = slice(120 * block, 120 * block + 120)
                unit.process(block, re[part], im[part], re[part], im[part])
            errors.append(np.mean((unit.core["p_x"] / 512 - phi + 1 / 8) % 0.25 - 1 / 8))
        mean = 360 * np.mean(errors)
        print(f"cpr: qam16={qam16} mean phase error {mean:.3f} degrees on clean points")
        assert abs(mean) < 0.25


def test_phase_output_and_decisions():
    unit = cpr.Cpr(qam16=True)
    levels = np.array([-768, -256, 256, 768])
    values = np.tile(levels, 30)
    zeros = np.zeros(120, dtype=np.int64)
    unit.process(0, values, values, values, zeros)
    unit.process(1, values, values, values, zeros)
    out = unit.core

    # Fine phases 1 to 7 all give metric 0 on clean points, and the middle one wins the tie
    assert np.all(out["p_x"] == 8 * 8 + 4 - 68)
    assert np.array_equal(out["dec_x"] & 3, np.tile([0, 1, 2, 3], 30))
    assert np.array_equal(out["dec_x"] >> 2, np.tile([0, 1, 2, 3], 30))
    assert np.all(out["phase_x"] == 0)
    assert cpr.slip_quadrant(0, 100) == 1 and cpr.slip_quadrant(-100, 0) == 2
    assert cpr.slip_quadrant(0, -100) == 3 and cpr.slip_quadrant(100, 0) == 0


def test_metric_rule():
    v = np.array([192, 64, 0, 143, 300])
    assert cpr.distance(v, np.zeros(5, dtype=np.int64), True).tolist() == [
        (0 + 16 ** 2) >> 3, (0 + 16 ** 2) >> 3, (16 ** 2 + 16 ** 2) >> 3, (12 ** 2 + 16 ** 2) >> 3,
        (27 ** 2 + 16 ** 2) >> 3]
    assert cpr.distance(np.array([143, 0]), np.array([143, 0]), False).tolist() == [0, (31 ** 2 * 2) >> 3]


def test_known_symbol_mask():
    mask = cpr.known_symbols(5, True, 10, 5)
    assert mask[10:].all() and not mask[:10].any()
    mask = cpr.known_symbols(7, True, 10, 5)
    assert mask[:10].all() and mask.sum() == 11
    assert not cpr.known_symbols(7, False, 10, 5).any()
