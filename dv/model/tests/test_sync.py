"""Frame search model tests"""

import re

import numpy as np

from conftest import REPO_ROOT
from rk_model import frame, sync


def header_words():
    text = (REPO_ROOT / "rtl" / "rk_sync_tab.vh").read_text()
    return {name: (int(width), int(value, 16))
            for name, width, value in re.findall(r"`define\s+(RK_SYNC_\w+)\s+(\d+)'h([0-9a-f]+)", text)}


def unpack(word, count, width):
    return [(word >> (width * i)) & ((1 << width) - 1) for i in range(count)]


def test_tables_match_header():
    words = header_words()
    assert unpack(words["RK_SYNC_ATAN"][1], 18, 18) == sync.ATAN.tolist()
    codes = {(1, 0): 0, (0, 1): 1, (-1, 0): 2, (0, -1): 3}
    for pol in ("x", "y"):
        d_re, d_im = sync.DIFF[pol]
        mine = [0] + [codes[(int(a), int(b))] for a, b in zip(d_re[1:], d_im[1:])]
        print(f"differential training {pol} compared with rk_sync_tab.vh")
        assert unpack(words[f"RK_SYNC_DIFF_{pol.upper()}"][1], 240, 2) == mine
        d_re, d_im = sync.DIFF_PEAK[pol]
        mine = [0] * sync.PEAK_LAG + [codes[(int(a), int(b))] for a, b in zip(d_re[sync.PEAK_LAG:], d_im[sync.PEAK_LAG:])]
        print(f"training differences over {sync.PEAK_LAG} symbols {pol} compared with rk_sync_tab.vh")
        assert unpack(words[f"RK_SYNC_PEAK_{pol.upper()}"][1], 240, 2) == mine
        k_re, k_im = sync.REFS[pol]
        refs = [int(r < 0) | (int(i < 0) << 1) for r, i in zip(k_re, k_im)]
        assert unpack(words[f"RK_SYNC_REF_{pol.upper()}"][1], 128, 2) == refs


def test_angle():
    angles = np.linspace(-0.499, 0.499, 401)
    x = np.round(20000 * np.cos(2 * np.pi * angles)).astype(np.int64)
    y = np.round(20000 * np.sin(2 * np.pi * angles)).astype(np.int64)
    got = sync.angle(x, y) / 2.0 ** 18
    assert np.max(np.abs(got - angles)) < 2e-4
    half = int(sync.angle(np.array([-100]), np.array([0]))[0])
    assert min(abs(half - (1 << 17)), abs(half + (1 << 17))) < 64


def make_stream(rng, frames, offset, freq, noise=20.0):
    symbols = {}
    for pol in ("x", "y"):
        known_re, known_im, known = frame.frame_symbols(pol)
        payload = 572 * ((rng.integers(0, 2, (2, known.size)) * 2 - 1))
        one_re = np.where(known, known_re, payload[0])
        one_im = np.where(known, known_im, payload[1])
        stream = np.tile(one_re + 1j * one_im, frames)
        lead = 572 * (rng.integers(0, 2, offset) * 2 - 1) * (1 + 1j)
        symbols[pol] = np.concatenate([lead, stream])
    count = (len(symbols["x"]) // 120) * 120
    n = np.arange(count)
    rotation = np.exp(2j * np.pi * freq * n + 0.3j)
    out = {}
    for pol in ("x", "y"):
        values = symbols[pol][:count] * rotation + noise * (rng.normal(size=count) + 1j * rng.normal(size=count))
        out[pol] = (np.clip(np.round(values.real), -2048, 2047).astype(np.int64),
                    np.clip(np.round(values.imag), -2048, 2047).astype(np.int64))
    return out, count // 120


def run(unit, stream, blocks, start_tag=0):
    results = []
    for block in range(blocks):
        part = slice(120 * block, 120 * block + 120)
        results.append(unit.process((start_tag + block) & 0xFF, stream["x"][0][part], stream["x"][1][part],
                                    stream["y"][0][part], stream["y"][1][part]))
    return results


def test_lock_and_frequency():
    rng = np.random.default_rng(16)
    offset = 300
    freq = 3.1e-4
    stream, blocks = make_stream(rng, 4, offset, freq)
    unit = sync.Sync(thresh=0x400)
    results = run(unit, stream, blocks, start_tag=250)
    detect = [block for block, r in enumerate(results) if r["frame_event"]]
    frame_start = offset
    last = frame_start + 239
    assert detect[0] == last // 120 + 128
    first = [block for block, r in enumerate(results) if r["det"] and not r["det"]["confirm"]]
    assert first[0] == last // 120
    first_lock = first[0] + 25
    assert not results[first_lock - 1]["frame_lock"] and results[first_lock]["frame_lock"]
    assert not results[first_lock]["frame_conf"]
    confirmed = detect[0] + 25
    assert not results[confirmed - 1]["frame_conf"] and results[confirmed]["frame_conf"]
    r = results[first_lock]
    assert r["frame_sym"] == frame_start % 120
    assert (250 + frame_start // 120 - r["frame_ref_tag"]) % 128 == 0
    words = [r["freq"] for r in results if r["freq"] is not None]
    print(f"sync: frame events at blocks {detect}, words {words}, true {freq * 2 ** 23:.1f}")
    # The coarse words of the first and the confirming training only have to land within 1/240 cycle per symbol
    assert words[0][1] == (250 + first[0] + sync.FIRST_FREQ_BLOCKS) & 0xFF
    assert abs(words[0][0] - freq * 2 ** 23) < 2 ** 23 / 240 / 4
    assert abs(words[1][0] - freq * 2 ** 23) < 2 ** 23 / 240 / 4
    assert len(words) >= 3 and abs(words[2][0] - freq * 2 ** 23) < 10
    assert not any(r["frame_miss_event"] for r in results)


def test_exchanged_polarizations_never_lock():
    rng = np.random.default_rng(17)
    stream, blocks = make_stream(rng, 3, 10, 0.0)
    swapped = {"x": stream["y"], "y": stream["x"]}
    results = run(sync.Sync(), swapped, blocks)
    assert not any(r["frame_event"] or r["frame_conf"] for r in results)


def test_crossed_training_exchanges_rows():
    rng = np.random.default_rng(22)
    stream, blocks = make_stream(rng, 3, 10, 1.0e-4)
    unit = sync.Sync()
    results = []
    exchange_tag = None
    for block in range(blocks):
        part = slice(120 * block, 120 * block + 120)

        # Exchange the outputs from the requested tag on, as the tracker does
        crossed = exchange_tag is None or block < exchange_tag
        x, y = (stream["y"], stream["x"]) if crossed else (stream["x"], stream["y"])
        result = unit.process(block, x[0][part], x[1][part], y[0][part], y[1][part])
        if result["exchange"] is not None:
            assert exchange_tag is None
            exchange_tag = result["exchange"]
        results.append(result)
    first = 249 // 120
    reports = [(block, r["det"]["confirm"]) for block, r in enumerate(results) if r["det"]]
    print(f"sync: exchange at tag {exchange_tag}, reports {reports}")
    assert exchange_tag == first + sync.EXCHANGE_BLOCKS
    assert reports[:2] == [(first, False), (first + 128, True)]
    assert results[first + 128]["frame_event"]


def test_crossed_training_waits_for_exchange():
    rng = np.random.default_rng(23)
    stream, blocks = make_stream(rng, 3, 10, 0.0)
    swapped = {"x": stream["y"], "y": stream["x"]}
    results = run(sync.Sync(), swapped, blocks)
    requests = [(block, r["exchange"]) for block, r in enumerate(results) if r["exchange"] is not None]
    drops = [block for block, r in enumerate(results) if r["det_drop"]]
    print(f"sync: exchange requests {requests}, drops {drops}")

    # Check that each crossed training replaces the unconfirmed one with a new exchange
    first = 249 // 120
    assert [block for block, _ in requests] == [first, first + 128, first + 256]
    assert drops == [first + 128, first + 256]


def test_loss_after_misses():
    rng = np.random.default_rng(18)
    stream, blocks = make_stream(rng, 2, 50, 0.0)
    unit = sync.Sync(miss_limit=2)
    results = run(unit, stream, blocks)
    silent = {"x": (np.zeros(120 * 600, dtype=np.int64),) * 2, "y": (np.zeros(120 * 600, dtype=np.int64),) * 2}
    more = run(unit, silent, 600, start_tag=blocks)
    events = [(r["frame_miss_event"], r["frame_loss_event"]) for r in more if r["frame_miss_event"] or r["frame_loss_event"]]
    assert events == [(True, False), (True, True)]
    assert not more[-1]["frame_lock"]


def test_detection_free_of_level():
    rng = np.random.default_rng(19)
    for level in (0.5, 1.5):
        stream, blocks = make_stream(rng, 3, 140, 2.0e-2, noise=60.0)
        scaled = {pol: tuple(np.clip(np.round(level * part), -2048, 2047).astype(np.int64) for part in stream[pol])
                  for pol in stream}
        results = run(sync.Sync(), scaled, blocks)
        reports = [r["det"] for r in results if r["det"] is not None]
        print(f"sync: level {level}, reports {reports}")
        assert [d["confirm"] for d in reports] == [False, True, True]
        assert all(d["sym"] == 20 for d in reports)


def test_detection_free_of_mixing():
    rng = np.random.default_rng(24)
    stream, blocks = make_stream(rng, 3, 140, 1.0e-2, noise=60.0)
    for turn in (np.pi / 4, np.pi / 3):
        x = stream["x"][0] + 1j * stream["x"][1]
        y = stream["y"][0] + 1j * stream["y"][1]
        mixed = {}
        for pol, value in (("x", np.cos(turn) * x + np.sin(turn) * np.exp(0.7j) * y),
                           ("y", np.cos(turn) * y - np.sin(turn) * np.exp(-0.7j) * x)):
            mixed[pol] = (np.clip(np.round(value.real), -2048, 2047).astype(np.int64),
                          np.clip(np.round(value.imag), -2048, 2047).astype(np.int64))
        results = run(sync.Sync(), mixed, blocks)
        reports = [(block, r["det"]["sym"]) for block, r in enumerate(results) if r["det"] is not None]
        print(f"sync: mixed by {np.degrees(turn):.0f} degrees, reports {reports}")

        # Check that the first training is found although every output carries both
        assert reports[0] == (379 // 120, 20)


def test_false_first_detection_is_dropped():
    rng = np.random.default_rng(20)
    stream, blocks = make_stream(rng, 3, 500 + 128 * 120 + 3000, 0.0)
    for pol in ("x", "y"):
        t_re, t_im = frame.training(pol)
        stream[pol][0][500:740] = t_re
        stream[pol][1][500:740] = t_im
    results = run(sync.Sync(), stream, blocks)
    drops = [block for block, r in enumerate(results) if r["det_drop"]]
    reports = [(block, r["det"]["sym"], r["det"]["confirm"]) for block, r in enumerate(results) if r["det"]]
    print(f"sync: reports {reports}, drops at {drops}")
    assert reports[0][1:] == (500 % 120, False)
    assert drops == [(739 // 120) + 128]
    assert [confirm for _, _, confirm in reports[1:]] == [False, True, True]
    assert any(r["frame_event"] for r in results)


def test_words_at_the_range_edge():
    # 4 GHz at 64 GBd is 1/16 cycle per symbol, 2^19 in the word
    for freq in (1 / 16, -1 / 16):
        rng = np.random.default_rng(21)
        stream, blocks = make_stream(rng, 4, 60, freq)
        results = run(sync.Sync(), stream, blocks)
        words = [r["freq"][0] for r in results if r["freq"] is not None]
        print(f"sync: offset {freq} cycles per symbol, words {words}")
        assert len(words) >= 3
        assert all(abs(word - freq * 2 ** 23) < 2 ** 23 / 240 / 4 for word in words[:2])
        assert all(abs(word - freq * 2 ** 23) < 10 for word in words[2:])


def test_frame_angle_measures_the_phase_between_the_outputs():
    # Outputs carrying the training at phases 0.9 and -0.4 rad on a carrier, matched and crossed
    t = {pol: frame.training(pol, level=1) for pol in "xy"}
    n = np.arange(360)
    carrier = 2 * np.pi * 0.013 * n
    for crossed in (False, True):
        window = {}
        for out, phase in (("x", 0.9), ("y", -0.4)):
            pol = ({"x": "y", "y": "x"} if crossed else {"x": "x", "y": "y"})[out]
            s = np.zeros(360, complex)
            s[20:260] = t[pol][0] + 1j * t[pol][1]
            z = 60 * s * np.exp(1j * (carrier + phase))
            window[out] = (np.round(z.real).astype(np.int64), np.round(z.imag).astype(np.int64))
        got = sync.frame_angle(window, 19, crossed)
        expected = 1.3 / (2 * np.pi) * 1024
        print(f"sync: frame angle {got} ({'crossed' if crossed else 'matched'}), expected {expected:.1f}", flush=True)
        assert abs(got - expected) <= 1


def test_lock_withdrawn_without_confirmation():
    rng = np.random.default_rng(25)
    stream, blocks = make_stream(rng, 1, 200, 0.0)
    unit = sync.Sync()
    results = run(unit, stream, blocks)
    silent = {"x": (np.zeros(120 * 200, dtype=np.int64),) * 2, "y": (np.zeros(120 * 200, dtype=np.int64),) * 2}
    results += run(unit, silent, 200, start_tag=blocks)
    first = 439 // 120
    losses = [block for block, r in enumerate(results) if r["frame_loss_event"]]
    drops = [block for block, r in enumerate(results) if r["det_drop"]]
    held = [block for block, r in enumerate(results) if r["frame_lock"]]
    print(f"sync: first detection {first}, losses {losses}, drops {drops}, lock on {held[0]} to {held[-1]}")

    # Check that the unconfirmed lock holds from its first detection to the missed confirmation
    assert losses == drops == [first + 128]
    assert held == list(range(first + 25, first + 128 + 25))
    assert not any(r["frame_conf"] for r in results)


def test_moved_confirmation():
    rng = np.random.default_rng(26)
    for move in (-1, 1):
        stream, blocks = make_stream(rng, 3, 119 if move < 0 else 120, 0.0)

        # Move the second and later trainings by one symbol
        start = 120 * 128 + (119 if move < 0 else 120)
        for pol in ("x", "y"):
            for part in stream[pol]:
                part[start:] = np.roll(part[start:], move)
        results = run(sync.Sync(), stream, blocks)
        reports = [(block, r["det"]["sym"], r["det"]["confirm"]) for block, r in enumerate(results) if r["det"]]
        print(f"sync: training moved by {move}, reports {reports}")
        assert [confirm for _, _, confirm in reports[:3]] == [False, True, True]
        confirmed = reports[1][0] + 25
        assert results[confirmed]["frame_conf"] and results[confirmed]["frame_sym"] == reports[1][1]
        assert not any(r["frame_loss_event"] for r in results)
