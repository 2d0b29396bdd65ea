"""Timing recovery model tests"""

import numpy as np

from rk_model import tr


def catmull_rom(xa, xb, xc, xd, mu):
    return xb + 0.5 * mu * (xc - xa + mu * (2 * xa - 5 * xb + 4 * xc - xd + mu * (3 * (xb - xc) + xd - xa)))


def test_farrow_against_float():
    rng = np.random.default_rng(24)
    x = rng.integers(-250, 250, (4, 5000))
    mu = rng.integers(0, 1024, 5000)
    got = tr.farrow(x[0], x[1], x[2], x[3], mu)
    ref = 4 * catmull_rom(*(x.astype(float)), mu / 1024)
    inside = np.abs(ref) < 2000
    error = np.abs(got - ref)[inside]
    print(f"farrow: worst error {error.max():.2f} LSB")
    # Rounding of h2 and h1 reaches the output scaled by up to 2, plus the last half LSB
    assert error.max() <= 2.5
    assert np.array_equal(tr.farrow(x[0], x[1], x[2], x[3], np.zeros(5000, dtype=np.int64)),
                          np.clip(4 * x[1], -2048, 2047))


def test_blocks_at_zero_delta():
    rng = np.random.default_rng(25)
    unit = tr.Tr()
    samples = [rng.integers(-400, 400, 160 * 5) for _ in range(4)]
    unit.push(*samples)
    blocks = []
    while True:
        out = unit.next_block()
        if out is None:
            break
        blocks.append(out)
    assert len(blocks) == 4
    assert np.array_equal(blocks[2]["x_re"], 4 * samples[0][320:480])
    assert [b["tag"] for b in blocks] == [0, 1, 2, 3]


def test_stuff_and_slip_accounting():
    unit = tr.Tr()
    unit.queue[0] = 8000
    samples = [np.arange(160 * 400) % 300 - 150 for _ in range(4)]
    unit.push(*samples)
    stuffs = 0
    blocks = 0
    while True:
        out = unit.next_block()
        if out is None:
            break
        blocks += 1
        stuffs += out["stuff"]
        assert not out["slip"]
    expected = int(blocks * 160 * 8000 / 2 ** 24)
    print(f"tr: {blocks} blocks, {stuffs} stuffs")
    assert abs(stuffs - expected) <= 1
    assert unit.base == stuffs


def test_positions_rule():
    p, mu = tr.positions(base=3, phase=(1 << 24) - 100, delta=-2000, block=2)
    assert p[0] == 320 + 3 and mu[0] == ((1 << 24) - 100) >> 14
    q = (1 << 24) - 100 - 2000 * 159
    assert p[159] == 320 + 3 + 159 + (q >> 24)


def test_loop_acquire_then_track():
    unit = tr.Tr(cfg={"acq_log2": 2, "gear_blocks": 128})
    rng = np.random.default_rng(26)
    step = 0.05
    results = []
    spectra = {}
    for block in range(70):
        angle = step * block
        spectrum = rng.integers(-50, 50, (4, 256))
        spectrum[0, 128:192] = np.round(800 * np.cos(angle))
        spectrum[1, 128:192] = np.round(800 * np.sin(angle))
        spectrum[0, 64:128] = 800
        spectrum[1, 64:128] = 0
        spectrum[2:, :] = 0
        spectra[block] = spectrum
        result = unit.feedback(block, *spectrum)
        if result is not None:
            results.append((block, result))
    assert results[0][0] == 4 and results[0][1][0] == 52

    # Check the lag-4 accumulation of the single product of a 4-block acquisition
    gn = [tr.normalize(*tr.godard(*spectra[block])) for block in (0, 4)]
    acc = (gn[1][0] * gn[0][0] + gn[1][1] * gn[0][1], gn[1][1] * gn[0][0] - gn[1][0] * gn[0][1])
    assert results[0][1][1] == tr.clamp(tr.cordic_delta(*tr.normalize(*acc)), tr.DELTA_MAX)
    expected = 0.05 * 2 ** 24 / (240 * np.pi)
    print(f"tr: preset {results[0][1][1]}, expected about {expected:.0f}")
    # Ten CORDIC steps leave up to about T[9] + T[8] of residual angle
    assert abs(results[0][1][1] - expected) < 22 + 11 + 4
    assert results[1][0] == 52

    # Check the first tracked block in the wide gear at its reset gains
    kp, ki = tr.DEFAULT_CFG["kp_wide"], tr.DEFAULT_CFG["ki_wide"]
    _, err = tr.normalize(*tr.godard(*spectra[52]))
    integ = (results[0][1][1] << 16) + (err << (16 - ki))
    assert results[1][1] == ((52 + 48) & 0xFF, tr.clamp((integ + (err << (19 - kp))) >> 16, tr.DELTA_MAX))
