"""Timing recovery model tests"""

import numpy as np

import rk_channel as channel
from rk_model import tr


def float_farrow(taps, mu):
    kernel = tr.KERNEL / 4096.0
    v = (mu - 512) / 1024.0
    out = 0.0
    for order in range(4):
        sign = 1 if order % 2 == 0 else -1
        branch = sum(kernel[order, k - 1] * (taps[2 + k] + sign * taps[3 - k]) for k in range(1, 4))
        out = out + branch * v ** order
    return out


def rrc_line(count, rng):
    """Root-raised-cosine line at 4/3 samples per symbol, and a function giving its value at any time."""
    symbols = count * 3 // 4 + 64
    sym = (rng.integers(0, 2, symbols) * 2 - 1).astype(float)

    def value(times):
        t = times[:, None] * 0.75 - np.arange(symbols)[None, :]
        return channel.pulse_response(t, "rrc", 0.1) @ sym

    return value


def test_farrow_against_float():
    rng = np.random.default_rng(24)
    x = rng.integers(-250, 250, (6, 5000))
    mu = rng.integers(0, 1024, 5000)
    got = tr.farrow(list(x), mu)
    ref = 4 * float_farrow(x.astype(float), mu)
    inside = np.abs(ref) < 2000
    error = np.abs(got - ref)[inside]
    print(f"farrow: worst error {error.max():.2f} LSB")
    # Branch rounding reaches the output scaled by at most 1.25, plus h2, h1 and the last half LSB
    assert error.max() <= 2.5


def test_farrow_inband_error():
    rng = np.random.default_rng(31)
    value = rrc_line(6000, rng)
    samples = value(np.arange(6000, dtype=float))
    scale = 143 / np.sqrt(np.mean(samples ** 2))
    stream = np.clip(np.round(samples * scale), -512, 511).astype(np.int64)
    p = rng.integers(200, 5800, 20000)
    mu = rng.integers(0, 1024, 20000)
    got = tr.interpolate(stream, p, mu) / 4.0
    ref = value(p + mu / 1024.0) * scale
    error_db = 10 * np.log10(np.mean((got - ref) ** 2) / np.mean(ref ** 2))
    print(f"farrow: in-band error {error_db:.1f} dB bit-true on a root-raised-cosine line")
    assert error_db < -26.0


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
    taps = [samples[0][320 + shift:480 + shift] for shift in range(-2, 4)]
    assert np.array_equal(blocks[2]["x_re"], tr.farrow(taps, np.zeros(160, dtype=np.int64)))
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
    assert results[0][0] == 4 and results[0][1][0] == 4 + tr.EP_TR

    # Check the lag-4 accumulation of the single product of a 4-block acquisition
    gn = [tr.normalize(*tr.godard(*spectra[block])) for block in (0, 4)]
    acc = (gn[1][0] * gn[0][0] + gn[1][1] * gn[0][1], gn[1][1] * gn[0][0] - gn[1][0] * gn[0][1])
    assert results[0][1][1] == tr.clamp(tr.cordic_delta(*tr.normalize(*acc)), tr.DELTA_MAX)
    expected = 0.05 * 2 ** 24 / (240 * np.pi)
    print(f"tr: preset {results[0][1][1]}, expected about {expected:.0f}")
    # Ten CORDIC steps leave up to about T[9] + T[8] of residual angle
    assert abs(results[0][1][1] - expected) < 22 + 11 + 4
    assert results[1][0] == 4 + tr.EP_TR

    # Check the first tracked block in the wide gear at its reset gains
    kp, ki = tr.DEFAULT_CFG["kp_wide"], tr.DEFAULT_CFG["ki_wide"]
    _, err = tr.normalize(*tr.godard(*spectra[4 + tr.EP_TR]))
    integ = (results[0][1][1] << 16) + (err << (16 - ki))
    assert results[1][1] == ((4 + 2 * tr.EP_TR) & 0xFF, tr.clamp((integ + (err << (19 - kp))) >> 16, tr.DELTA_MAX))


def run_held_loop(unit, step, holds, count):
    """Results by block of a loop on a spectrum that turns by the line step less the loop's own step.

    A half-symbol step turns the spectrum by half a turn after its block.
    """
    turn = 240 * np.pi * 2.0 ** -24
    applied = {}
    halves = set()
    results = {}
    integ = {}
    delta = 0
    angle = 0.0
    for block in range(count):
        delta = applied.get(block, delta)
        spectrum = np.zeros((4, 256), dtype=np.int64)
        spectrum[0, 128:192] = np.round(800 * np.cos(angle))
        spectrum[1, 128:192] = np.round(800 * np.sin(angle))
        spectrum[0, 64:128] = 800
        queued = {tag for tag, half in unit.half_queue.items() if half}
        result = unit.feedback(block & 0xFF, *spectrum, hold=block in holds)
        integ[block] = unit.integ
        if {tag for tag, half in unit.half_queue.items() if half} - queued:
            halves.add(block + tr.EP_TR)
        if result is not None:
            applied[block + tr.EP_TR] = result[1]
            results[block] = result[1]
        angle += step - turn * delta + (np.pi if block in halves else 0.0)
    return results, integ


def test_loop_resumes_after_hold():
    step = 0.05
    line = step * 2 ** 24 / (240 * np.pi)

    # Check that a hold in Track leaves the integrator alone and the next block tracks
    unit = tr.Tr(cfg={"acq_log2": 2})
    results, integ = run_held_loop(unit, step, range(120, 130), 200)
    print(f"tr: line {line:.0f}, integrator {integ[119] >> 16} before the hold, results {results[119]} and "
          f"{results[130]} around it")
    assert not any(120 <= block < 130 for block in results)
    assert integ[129] == integ[119]
    assert 130 in results and unit.state == tr.TRACK
    assert abs(results[130] - results[119]) < 64

    # Check that a hold in Acquire restarts acquisition from the held integrator
    unit = tr.Tr(cfg={"acq_log2": 2})
    results, _ = run_held_loop(unit, step, range(2, 4), 120)
    print(f"tr: hold in Acquire, restart {results[4]}, preset {results[58]}")
    assert results[4] == 0
    assert sorted(results)[:2] == [4, 58]
    assert abs(results[58] - line) < 22 + 11 + 4


def test_half_step():
    # Track from block 54 with G at its unstable point until the step takes effect, so one window steps
    unit = tr.Tr(cfg={"acq_log2": 2})
    first = 4 + tr.EP_TR
    step_block = first + tr.CHECK_BLOCKS - 1
    steps = {}
    for block in range(step_block + tr.STEP_WAIT + 3 * tr.CHECK_BLOCKS):
        angle = np.pi if block <= step_block + tr.EP_TR else 0.2
        spectrum = np.zeros((4, 256), dtype=np.int64)
        spectrum[0, 128:192] = np.round(800 * np.cos(angle))
        spectrum[1, 128:192] = np.round(800 * np.sin(angle))
        spectrum[0, 64:128] = 800
        queued = dict(unit.half_queue)
        unit.feedback(block, *spectrum)
        if unit.half_queue != queued:
            steps[block] = set(unit.half_queue) - set(queued)
    print(f"tr: Track from block {first}, half-symbol steps queued at blocks {sorted(steps)}")
    assert steps == {step_block: {(step_block + tr.EP_TR) & 0xFF}}

    # Check the bound of a negative window at 116.6 degrees from lock
    for degrees, stepped in ((112.0, False), (-112.0, False), (121.0, True), (-121.0, True)):
        unit = tr.Tr(cfg={"acq_log2": 2})
        spectrum = np.zeros((4, 256), dtype=np.int64)
        spectrum[0, 128:192] = np.round(800 * np.cos(np.radians(degrees)))
        spectrum[1, 128:192] = np.round(800 * np.sin(np.radians(degrees)))
        spectrum[0, 64:128] = 800
        for block in range(step_block + 1):
            unit.feedback(block, *spectrum)
        print(f"tr: G at {degrees:.0f} deg, step queued {bool(unit.half_queue)}")
        assert bool(unit.half_queue) == stepped

    # Check the NCO advance of a stepped block against the sign of delta
    for delta in (300, -300, 0):
        unit = tr.Tr()
        unit.push(*(np.zeros(160 * 4, dtype=np.int64) for _ in range(4)))
        unit.queue[0] = delta
        unit.half_queue[0] = True
        block = unit.next_block()
        total = 160 * delta + (tr.HALF_STEP if delta >= 0 else -tr.HALF_STEP)
        assert (unit.base, unit.phase) == (total >> 24, total & ((1 << 24) - 1))
        assert block["stuff"] == (total >> 24 == 1) and block["slip"] == (total >> 24 == -1)


def test_loop_margins():
    c = 240 * np.pi * 2.0 ** -24
    w = np.linspace(1e-5, np.pi, 400001)
    z = np.exp(1j * w)
    rows = []
    for kp, ki in ((8, 13), (8, 15)):
        for gain in (4096, 8191):
            loop = gain * c * (2.0 ** (3 - kp) + 2.0 ** -ki / (1 - 1 / z)) * z ** -(tr.EP_TR + 0.5) / (z - 1)
            cross = np.argmax(np.abs(loop) < 1)
            phase = np.unwrap(np.angle(loop))
            margin = 180 + np.degrees(phase[cross])
            gain_margin = -20 * np.log10(np.abs(loop[np.argmax(phase < -np.pi)]))
            print(f"tr loop kp {kp} ki {ki} K {gain}: crossover {w[cross]:.4f} rad per block, "
                  f"phase margin {margin:.0f} deg, gain margin {gain_margin:.1f} dB")
            rows.append((margin, gain_margin))
    assert min(margin for margin, _ in rows) > 30
    assert min(gain_margin for _, gain_margin in rows) > 6


def run_unstable(cfg, holds=(), count=260):
    # Keep G at its unstable point, so every window of the lock check ends negative
    unit = tr.Tr(cfg=cfg)
    steps, repeats = [], []
    for block in range(count):
        spectrum = np.zeros((4, 256), dtype=np.int64)
        spectrum[0, 128:192] = -800
        spectrum[0, 64:128] = 800
        queued = dict(unit.half_queue)
        count = unit.repeats
        result = unit.feedback(block, *spectrum, hold=block in holds)
        if unit.half_queue != queued:
            steps.append(block)
        if unit.repeats != count:
            repeats.append((block, result, unit.integ >> 16, unit.state, unit.start_tag))
    return unit, steps, repeats


def test_repeat():
    # Step in the first window of Track, then repeat the preset two blocks after the next negative window
    first = 4 + tr.EP_TR
    step_block = first + tr.CHECK_BLOCKS - 1
    late_block = step_block + tr.STEP_WAIT + tr.CHECK_BLOCKS
    unit, steps, repeats = run_unstable({"acq_log2": 2})
    repeat_block = late_block + tr.REPEAT_LAG
    print(f"tr: Track from block {first}, steps at {steps}, repeats at {[entry[0] for entry in repeats]}")
    assert steps == [step_block]
    assert repeats[0][0] == repeat_block
    effect = (repeat_block + tr.EP_TR) & 0xFF
    _, result, held, state, start = repeats[0]
    assert result == (effect, held) and state == tr.WAIT and start == effect

    # Check that the new Track steps again in its first window
    second = effect + 4 + tr.EP_TR
    _, steps, repeats = run_unstable({"acq_log2": 2}, count=second + tr.CHECK_BLOCKS + 8)
    print(f"tr: second Track from block {second}, steps at {steps}")
    assert steps == [step_block, second + tr.CHECK_BLOCKS - 1] and len(repeats) == 1

    # A held block drops the pending repeat
    _, _, repeats = run_unstable({"acq_log2": 2}, holds={repeat_block - 1})
    assert not repeats or repeats[0][0] > repeat_block

    # The wide gear leaves the step and repeat within the pull-in time
    _, steps, repeats = run_unstable({"acq_log2": 2, "gear_blocks": 128})
    assert steps == [step_block] and repeats[0][0] == repeat_block

    # A hold over the end of the wait keeps the step, and the first window after it repeats
    hold_end = step_block + tr.STEP_WAIT + 10
    _, steps, repeats = run_unstable({"acq_log2": 2}, holds=range(step_block + 40, hold_end))
    print(f"tr: hold to block {hold_end - 1}, repeats at {[entry[0] for entry in repeats]}")
    assert steps == [step_block]
    assert repeats and repeats[0][0] == hold_end + tr.CHECK_BLOCKS - 1 + tr.REPEAT_LAG

    # A hold inside a window drops the blocks of the window before it
    hold_start = late_block - 4
    _, _, repeats = run_unstable({"acq_log2": 2}, holds=range(hold_start, hold_start + 3))
    assert repeats and repeats[0][0] == hold_start + 3 + tr.CHECK_BLOCKS - 1 + tr.REPEAT_LAG


def run_fixed(degrees, cfg, count):
    # Hold G at a fixed phase, so every window of the lock check sees it
    unit = tr.Tr(cfg=cfg)
    spectrum = np.zeros((4, 256), dtype=np.int64)
    spectrum[0, 128:192] = np.round(800 * np.cos(np.radians(degrees)))
    spectrum[1, 128:192] = np.round(800 * np.sin(np.radians(degrees)))
    spectrum[0, 64:128] = 800
    steps, repeats = [], []
    for block in range(count):
        queued = dict(unit.half_queue)
        repeated = unit.repeats
        unit.feedback(block, *spectrum)
        if unit.half_queue != queued:
            steps.append(block)
        if unit.repeats != repeated:
            repeats.append(block)
    return steps, repeats


def test_repeat_after_pull_in():
    # Repeat on the first window past 90 degrees that ends after the pull-in time
    first = 4 + tr.EP_TR
    for gear in (0, 40):
        late_window = (gear + tr.PULL_BLOCKS) // tr.CHECK_BLOCKS + 1
        repeat_block = first + late_window * tr.CHECK_BLOCKS - 1 + tr.REPEAT_LAG
        for degrees in (110.0, -110.0, 95.0):
            steps, repeats = run_fixed(degrees, {"acq_log2": 2, "gear_blocks": gear}, repeat_block + 4)
            print(f"tr: gear {gear}, G at {degrees:.0f} deg, steps at {steps}, repeats at {repeats}")
            assert steps == [] and repeats == [repeat_block]

    # Check that a window short of 90 degrees never repeats
    steps, repeats = run_fixed(85.0, {"acq_log2": 2}, first + 600)
    print(f"tr: G at 85 deg, steps at {steps}, repeats at {repeats}")
    assert steps == [] and repeats == []


def run_line(ppm, start, count, bias=0.0):
    """Loop on a spectrum that turns by the line step less the loop's own step and half a turn after a step.

    The line turns ``bias`` ppm faster over the first acquisition window, which moves the preset off the line.
    """
    unit = tr.Tr()
    turn = 240 * np.pi * 2.0 ** -24
    step = 240 * np.pi * ppm * 1e-6
    extra = 240 * np.pi * bias * 1e-6
    window = 1 << tr.DEFAULT_CFG["acq_log2"]
    applied = {}
    halves = set()
    angles = []
    track = None
    preset = None
    delta = 0
    angle = start
    for block in range(count):
        delta = applied.get(block, delta)
        spectrum = np.zeros((4, 256), dtype=np.int64)
        spectrum[0, 128:192] = np.round(3000 * np.cos(angle))
        spectrum[1, 128:192] = np.round(3000 * np.sin(angle))
        spectrum[0, 64:128] = 3000
        queued = {tag for tag, half in unit.half_queue.items() if half}
        state = unit.state
        result = unit.feedback(block & 0xFF, *spectrum)
        if state == tr.ACQUIRE and unit.state == tr.SETTLE and preset is None:
            preset = result[1]
        if state != tr.TRACK and unit.state == tr.TRACK and track is None:
            track = (block, np.degrees(angle) % 360)
        if {tag for tag, half in unit.half_queue.items() if half} - queued:
            halves.add(block + tr.EP_TR)
        if result is not None:
            applied[block + tr.EP_TR] = result[1]
        angles.append(angle)
        angle += step - turn * delta + (np.pi if block in halves else 0.0) + (extra if block <= window else 0.0)
    line = ppm * 1e-6 * 2.0 ** 24
    print(f"tr: preset {preset} on a line at {line:.0f}, Track from block {track[0]} at {track[1]:.1f} deg, "
          f"steps at {sorted(block - tr.EP_TR for block in halves)}, {unit.repeats} repeats")
    return unit, track, sorted(block - tr.EP_TR for block in halves), np.array(angles), preset - line


def settled_angle(angles):
    return np.degrees(np.angle(np.mean(np.exp(1j * angles[-200:]))))


def test_no_step_near_90_degrees():
    # Start Track at 93 degrees with the preset off toward lock, as the clean 136 ppm top-level line does
    unit, track, steps, angles, miss = run_line(136.0, np.radians(320.0), 1500, bias=7.0)
    settled = settled_angle(angles)
    print(f"tr: preset {miss:.0f} units off the line, settled at {settled:.1f} deg")
    assert 90.0 < track[1] < 100.0 and 80 < miss < 160
    assert steps == [] and unit.repeats == 0 and abs(settled) < 45.0

    # Start Track at 96.8 degrees with a preset on the line
    unit, track, steps, angles, _ = run_line(136.0, np.radians(335.0), 1200)
    settled = settled_angle(angles)
    print(f"tr: settled at {settled:.1f} deg")
    assert 90.0 < track[1] < 100.0
    assert steps == [] and unit.repeats == 0 and abs(settled) < 15.0


def test_step_then_repeat_on_a_missed_preset():
    # Miss the line by about 750 units, so G spins through the unstable point
    unit, track, steps, angles, miss = run_line(136.0, np.radians(200.0), 1500, bias=45.0)
    settled = settled_angle(angles)
    print(f"tr: preset {miss:.0f} units off the line, settled at {settled:.1f} deg")
    assert miss > 600 and abs(track[1]) < 45.0
    assert len(steps) == 1 and unit.repeats == 1 and abs(settled) < 15.0


def test_turned_error_after_a_step():
    # Check that the blocks measured before the step act on G turned by half a turn
    unit = tr.Tr(cfg={"acq_log2": 2})
    spectrum = np.zeros((4, 256), dtype=np.int64)
    spectrum[0, 128:192] = -800
    spectrum[1, 128:192] = 200
    spectrum[0, 64:128] = 800
    changes = {}
    for block in range(200):
        integ = unit.integ
        unit.feedback(block, *spectrum)
        if unit.state == tr.TRACK:
            changes[block] = unit.integ - integ
    step_block = 4 + tr.EP_TR + tr.CHECK_BLOCKS - 1
    turned = [block for block, change in changes.items() if change < 0]
    assert turned == list(range(step_block + 1, step_block + tr.EP_TR + 1))


def _godard_spectrum(angle, amplitude=3000):
    """CD spectrum whose Godard sum has the phase ``angle`` (cycles)."""
    re = np.zeros(256, dtype=np.int64)
    im = np.zeros(256, dtype=np.int64)
    re[tr.TED_BINS - 64] = amplitude
    re[tr.TED_BINS] = int(round(amplitude * np.cos(2 * np.pi * angle)))
    im[tr.TED_BINS] = int(round(amplitude * np.sin(2 * np.pi * angle)))
    return re, im


def test_timing_phase_report_unwraps_the_godard_phase():
    # Turn the Godard phase through two cycles, hold it, step it by 0.3 cycles and hold it again
    model = tr.Tr()
    angles = [0.002 * b for b in range(1000)] + [1.998] * 300 + [2.298] * 300
    reports = []
    for block, angle in enumerate(angles):
        re, im = _godard_spectrum(angle)
        model.feedback(block & 0xFF, re, im, re, im, hold=300 <= block < 310)
        reports.append(model.report)
    turned = reports[999] - reports[500]
    stepped = reports[-1] - reports[1299]
    print(f"tr report: {turned} over 500 turning blocks, {stepped} across the step", flush=True)

    # A difference of reports follows the phase in 2^-12 cycles, held blocks only delay it
    assert abs(turned - 0.002 * 500 * 4096) <= 8
    assert abs(stepped - 0.3 * 4096) <= 8
    assert reports[305] == reports[299]


def test_timing_phase_report_follows_the_sampling_phase():
    # Interpolants moved later by d turn the Godard phase by -0.75 d cycles, so U falls by 3072 d
    model = tr.Tr()
    nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
    rng = np.random.default_rng(3)
    spectrum = (rng.standard_normal(256) + 1j * rng.standard_normal(256)) * 400
    reports = []
    for block in range(400):
        d = 0.0 if block < 200 else 0.27
        moved = spectrum * np.exp(2j * np.pi * nu * d / 256)
        re = np.round(moved.real).astype(np.int64)
        im = np.round(moved.imag).astype(np.int64)
        model.feedback(block & 0xFF, re, im, re, im)
        reports.append(model.report)
    assert abs((reports[-1] - reports[199]) + 3072 * 0.27) <= 16
def test_search_flag():
    unit = tr.Tr()
    unit._queue(2, 100)
    unit._queue(6, 120, search=False)
    samples = [np.arange(160 * 70) % 300 - 150 for _ in range(4)]
    unit.push(*samples)
    flags = []
    while True:
        out = unit.next_block()
        if out is None:
            break
        flags.append(out["search"])
    print(f"tr: search flags {flags}")

    # Check that the preset entry sets the flag and a restart entry clears it, each from its own block
    first, restart = 2 + tr.EP_TR, 6 + tr.EP_TR
    assert len(flags) > restart
    assert not any(flags[:first]) and all(flags[first:restart]) and not any(flags[restart:])
    unit = tr.Tr()
    unit.queue[0] = 50
    unit.search_queue[0] = True
    unit.push(*samples)
    assert unit.next_block()["search"]
    unit.overflow()
    unit.push(*samples)
    assert not unit.next_block()["search"]
