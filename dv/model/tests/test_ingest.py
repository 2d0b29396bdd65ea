"""Front-end correction model tests"""

import numpy as np

from rk_model import ingest


def test_deskew_rules():
    codes = np.arange(160) - 80
    zeros = np.zeros(17, dtype=np.int64)
    out = ingest.deskew(codes, zeros, 0, 0)
    assert np.array_equal(out[8:], 16 * codes[:-8]) and np.all(out[:8] == 0)
    out = ingest.deskew(codes, zeros, -8, 0)
    assert np.array_equal(out, 16 * codes)
    out = ingest.deskew(codes, zeros, 8, 4)
    a = np.concatenate([np.zeros(16), codes])[:160]
    b = np.concatenate([np.zeros(17), codes])[:160]
    assert np.array_equal(out, 16 * a + 4 * (b - a))
    assert np.array_equal(ingest.deskew(codes, zeros, 20, 0), ingest.deskew(codes, zeros, 8, 0))


def run(unit, lanes, groups, cfg=None):
    outs = []
    for group in range(groups):
        part = slice(160 * group, 160 * group + 160)
        outs.append(unit.process(*(lane[part] for lane in lanes), cfg=cfg))
    return outs


def test_loops_converge():
    rng = np.random.default_rng(21)
    count = 160 * 1500
    i = rng.normal(scale=30, size=count)
    q = 0.3 * i + rng.normal(scale=25, size=count)
    lanes = [np.clip(np.round(v + offset), -128, 127).astype(np.int64)
             for v, offset in ((i, 5), (q, -7), (0.7 * i, 3), (q, 0))]
    outs = run(ingest.Ingest(), lanes, 1500)
    tail = outs[-200:]
    x_re = np.concatenate([o["x_re"] for o in tail])
    x_im = np.concatenate([o["x_im"] for o in tail])
    rms = np.sqrt(np.mean(x_re.astype(float) ** 2)), np.sqrt(np.mean(x_im.astype(float) ** 2))
    corr = np.mean(x_re * x_im) / (rms[0] * rms[1])
    print(f"ingest: rms {rms[0]:.1f} {rms[1]:.1f}, mean {x_re.mean():.2f} {x_im.mean():.2f}, correlation {corr:.3f}")
    assert abs(rms[0] - 143) < 5 and abs(rms[1] - 143) < 5
    assert abs(x_re.mean()) < 2 and abs(x_im.mean()) < 2
    assert abs(corr) < 0.03


def test_bypass_and_effect_point():
    rng = np.random.default_rng(22)
    lanes = [rng.integers(-60, 60, 160 * 40) + 10 for _ in range(4)]
    outs = run(ingest.Ingest(), lanes, 40)
    assert all(o["dc"]["xi"] == 0 for o in outs[:32])
    assert outs[32]["dc"]["xi"] != 0
    bypass = {"dc_en": 0, "iq_en": 0, "gain_en": 0}
    outs = run(ingest.Ingest(), lanes, 40, cfg=bypass)
    expected = np.concatenate([np.zeros(8), lanes[0][:-8]])[160 * 39:] * 16 * 1024 / 4096
    assert np.array_equal(outs[-1]["x_re"], np.clip(np.floor(expected + 0.5), -512, 511))


def test_clip_and_los():
    lanes = [np.zeros(160 * 40, dtype=np.int64) for _ in range(4)]
    lanes[0][:160 * 4] = 127
    lanes[1][5] = -128
    unit = ingest.Ingest()
    outs = run(unit, lanes, 40, cfg={"clip_win_log2": 2, "clip_thresh": 100, "los_blocks": 3})
    assert outs[0]["clip_count"] == [160, 1, 0, 0]
    assert [o["clip_status"] for o in outs[:9]] == [False] * 3 + [True] * 4 + [False] * 2
    assert [o["los_event"] for o in outs[:8]] == [False] * 6 + [True] + [False]
    assert outs[6]["los_status"] and outs[3]["power"] == 160 * 127 * 127 // 4096


def test_reenable_adds_sums_from_disabled_groups():
    lanes = [np.full(160 * 45, 20, dtype=np.int64) for _ in range(4)]
    unit = ingest.Ingest(cfg={"iq_en": 0, "gain_en": 0, "dc_shift": 0})
    outs = []
    for group in range(45):
        part = slice(160 * group, 160 * group + 160)
        outs.append(unit.process(*(lane[part] for lane in lanes), cfg={"dc_en": int(group >= 40)}))
    assert all(o["dc"]["xi"] == 0 for o in outs[:40])

    # Group 8 was measured with the correction off and is added at group 40
    assert outs[40]["dc"]["xi"] == (160 * 16 * 20 + 128) >> 8
