"""Adaptation engine model tests"""

import numpy as np

from rk_model import frame, hest, mimo, upd


def float_projection(x, y, zx, zy, r, qam16):
    """Float reference of P for one snapshot: E conj(S) projected onto lags -6..6, over 512."""
    ex_re, ex_im = upd.blind_error(zx.real.astype(np.int64), zx.imag.astype(np.int64), qam16)
    ey_re, ey_im = upd.blind_error(zy.real.astype(np.int64), zy.imag.astype(np.int64), qam16)
    e = np.stack([ex_re + 1j * ex_im, ey_re + 1j * ey_im])
    rm = r.reshape(2, 2) / 4096
    e_in = rm.conj().T @ e
    frames = np.zeros((2, 192), dtype=complex)
    frames[:, 36:156] = e_in
    spectra = np.fft.fft(frames, axis=-1)
    m = upd.error_bin()
    s = np.stack([x, y])
    out = np.empty((4, 256), dtype=complex)
    for entry, (row, col) in enumerate(upd.ENTRY_ROWS):
        g = spectra[row][m] * np.conj(s[col])
        taps = np.fft.ifft(g)
        mask = np.zeros(256)
        mask[upd.SPAN_LAGS] = 1
        out[entry] = np.fft.fft(taps * mask) / 512
    return out


def test_projection_against_float():
    rng = np.random.default_rng(23)
    x = rng.integers(-600, 601, 256) + 1j * rng.integers(-600, 601, 256)
    y = rng.integers(-600, 601, 256) + 1j * rng.integers(-600, 601, 256)
    zx = rng.integers(-900, 901, 120) + 1j * rng.integers(-900, 901, 120)
    zy = rng.integers(-900, 901, 120) + 1j * rng.integers(-900, 901, 120)
    r = np.array([4000 + 100j, 300 - 50j, -200 + 10j, 4090 + 0j])
    p_re, p_im = upd.snapshot_gradient(x.real, x.imag, y.real, y.imag, zx.real, zx.imag, zy.real, zy.imag,
                                       r.real.astype(np.int64), r.imag.astype(np.int64), False)
    ref = float_projection(x, y, zx, zy, r, False)
    got = p_re + 1j * p_im
    scale = np.abs(ref).max()
    error = np.abs(got - ref).max()
    print(f"upd: projected gradient peak {scale:.0f} LSB, worst error {error:.1f} LSB")
    assert error < 0.02 * scale + 16


def test_weight_rule():
    w_re, w_im = mimo.identity_weights()
    p_re = np.full((4, 256), 1000)
    p_im = np.full((4, 256), -512)
    new_re, new_im = upd.new_weights(w_re, w_im, p_re, p_im, 10)
    assert np.all(new_re[0] == 4095) and np.all(new_im == 0)
    new_re, new_im = upd.new_weights(w_re, w_im, p_re, p_im, 9)
    assert np.all(new_re[1] == -2) and np.all(new_im == 1)
    assert upd.neg14(-8192) == 8191


def test_timing_and_freeze():
    unit = upd.Upd()
    zeros256 = np.zeros(256, dtype=np.int64)
    zeros120 = np.full(120, 400, dtype=np.int64)
    r_re = np.array([4096, 0, 0, 4096])
    r_im = np.zeros(4, dtype=np.int64)
    active = mimo.identity_weights
    writes, requests, snaps = [], [], []
    for block in range(300):
        tag = block & 0xFF
        freeze = 150 <= block < 160
        out = unit.process(tag, zeros256, zeros256, zeros256, zeros256, zeros120, zeros120, zeros120,
                           zeros120, r_re, r_im, freeze=freeze, active=active)
        if out["write"] is not None:
            writes.append(block)
        if out["swap_req"]:
            requests.append(block)
        if out["snapshot"]:
            snaps.append(block)
    assert snaps[:3] == [0, 8, 16] and 152 not in snaps and 160 in snaps
    assert writes[:2] == [112, 120]
    assert requests[:2] == [119, 127]
    assert 152 + 112 not in writes
    # Snapshot 40 reaches its write window at 152 while frozen, so it is dropped
    assert 40 + 112 not in writes and 40 + 119 not in requests


def test_radius_error():
    rng = np.random.default_rng(5)
    levels = np.array([-768, -256, 256, 768])
    z_re = rng.choice(levels, 2000) + rng.integers(-200, 201, 2000)
    z_im = rng.choice(levels, 2000) + rng.integers(-200, 201, 2000)
    z_re[:2] = (0, 0)
    z_im[:2] = (627, 958)
    z_re[2:4] = (0, 0)
    z_im[2:4] = (626, 957)

    # Check the ring against the nearest squared radius, with the edges taken by the outer ring
    power = z_re * z_re + z_im * z_im
    rings = np.array(mimo.RING_16QAM)
    nearest = rings[np.argmin(np.abs(power[:, None] - rings) * 2 - (rings > power[:, None]), axis=1)]
    expected = np.clip((power - nearest + 128) >> 8, -8192, 8191)
    e_re, e_im = upd.blind_error(z_re, z_im, True, radius=True)
    assert np.array_equal(e_re, np.clip((z_re * expected + 1024) >> 11, -8192, 8191))
    assert np.array_equal(e_im, np.clip((z_im * expected + 1024) >> 11, -8192, 8191))
    print(f"upd: radius-directed error on {z_re.size} symbols, rings used {np.unique(nearest).tolist()}")

    # Take the constant-modulus error in QPSK and for every code but 1
    for code in range(8):
        assert upd.radius_mode(code, True) == (code == 1)
        assert not upd.radius_mode(code, False)
    qpsk = upd.blind_error(z_re, z_im, False)
    assert all(np.array_equal(a, b) for a, b in zip(qpsk, upd.blind_error(z_re, z_im, False, radius=True)))


def test_carrier_error_against_float():
    rng = np.random.default_rng(17)
    for qam16 in (False, True):
        levels = upd.LEVELS[qam16][[0, 3]] if not qam16 else upd.LEVELS[qam16]
        c = rng.choice(levels, 120) + 1j * rng.choice(levels, 120) + rng.normal(0, 60, 120) + 1j * rng.normal(0, 60, 120)
        c_re = np.round(c.real).astype(np.int64)
        c_im = np.round(c.imag).astype(np.int64)
        phi = rng.integers(0, 65536, 120)

        # Compare the decision error with g (c - r) turned back in float
        r_re, r_im, known = upd.carrier_reference(c_re, c_im, "x", 0, False, 0, 0, qam16)
        assert not known.any()
        e_re, e_im = upd.carrier_error(c_re, c_im, phi, r_re, r_im, np.ones(120, dtype=bool), qam16)
        gain = upd.CARRIER_GAIN[qam16]
        expected = gain * ((c_re - r_re) + 1j * (c_im - r_im)) * np.exp(2j * np.pi * phi / 65536)
        worst = np.max(np.abs((e_re + 1j * e_im) - expected))
        print(f"upd: {'16QAM' if qam16 else 'QPSK'} decision error turned back, worst {worst:.2f} LSB")
        assert worst < 0.02 * np.max(np.abs(expected)) + 2

        # Turn the blind error of c back to the blind error at the tracker output, up to the rounding
        z = (c_re + 1j * c_im) * np.exp(2j * np.pi * phi / 65536)
        b_re, b_im = upd.carrier_error(c_re, c_im, phi, r_re, r_im, np.zeros(120, dtype=bool), qam16)
        z_re = np.round(z.real).astype(np.int64)
        z_im = np.round(z.imag).astype(np.int64)
        t_re, t_im = upd.blind_error(z_re, z_im, qam16)
        scale = np.max(np.abs(t_re + 1j * t_im))
        worst = np.max(np.abs((b_re + 1j * b_im) - (t_re + 1j * t_im)))
        print(f"upd: blind error of c turned back, worst {worst:.1f} LSB of {scale:.0f}")
        assert worst < 0.05 * scale + 4


def test_carrier_reference_takes_the_known_symbols():
    c_re = np.full(120, 500, dtype=np.int64)
    c_im = np.full(120, -500, dtype=np.int64)
    r_re, r_im, known = upd.carrier_reference(c_re, c_im, "y", 5, True, 20, 5, False)
    assert known[20] and known.sum() == 100
    train_re, train_im, _ = frame.frame_symbols("y")
    assert np.array_equal(r_re[known], train_re[:100]) and np.array_equal(r_im[known], train_im[:100])
    assert np.all(r_re[~known] == 572) and np.all(r_im[~known] == -572)


def test_update_lock_windows():
    rng = np.random.default_rng(3)
    lock = upd.UpdateLock()

    def block(tag, noise, locked=True, level=572, confirmed=None):
        symbols = []
        codes = []
        for pol in ("x", "y"):
            c_re = rng.choice([-level, level], 120) + rng.normal(0, noise, 120).round().astype(np.int64)
            c_im = rng.choice([-level, level], 120) + rng.normal(0, noise, 120).round().astype(np.int64)
            r_re, r_im, known = upd.carrier_reference(c_re, c_im, pol, tag, locked, 0, 0, False)
            c_re = np.where(known, r_re, c_re)
            c_im = np.where(known, r_im, c_im)
            symbols.append((c_re, c_im))
            codes.append(cpr_codes(c_re, c_im))
        return lock.block(tag, symbols, codes, locked, 0, 0, False,
                          frame_conf=locked if confirmed is None else confirmed)

    def cpr_codes(c_re, c_im):
        from rk_model import cpr
        return cpr.decide(c_re, False) | (cpr.decide(c_im, False) << 2)

    # Lock on a quiet window, hold it through the next, and release on a window that loses frame lock
    states = [block(tag, 100) for tag in range(64)]
    assert not any(states[:63]) and states[63]
    states = [block(64 + tag, 100, locked=tag != 10) for tag in range(64)]
    assert all(states[:63]) and not states[63]

    # Release on a window at a tenth of the gain, whose decision error power is too high
    [block(128 + tag, 100) for tag in range(64)]
    assert lock.lock
    states = [block(192 + tag, 100, level=57) for tag in range(64)]
    print(f"upd: update lock after a window at a tenth of the gain {states[-1]}, power {lock.power} over "
          f"{lock.count} symbols")
    assert not states[-1]

    # Hold frame lock without its confirmation, then confirm it
    states = [block(tag, 100, confirmed=False) for tag in range(64)]
    assert not states[-1]
    states = [block(64 + tag, 100, confirmed=tag != 20) for tag in range(64)]
    assert not states[-1]
    states = [block(128 + tag, 100) for tag in range(64)]
    print(f"upd: update lock on a quiet window without confirmed lock False, with it {states[-1]}")
    assert states[-1]


def test_route_switch_keeps_the_updates_in_order():
    unit = upd.Upd(carrier_route=True)
    zeros256 = np.zeros(256, dtype=np.int64)
    symbols = np.full(120, 400, dtype=np.int64)
    phases = np.zeros(120, dtype=np.int64)
    r_re = np.array([4096, 0, 0, 4096])
    r_im = np.zeros(4, dtype=np.int64)
    routes, writes, requests = {}, [], []
    for block in range(520):
        tag = block & 0xFF
        locked = 200 <= block < 300
        out = unit.process(tag, zeros256, zeros256, zeros256, zeros256, symbols, symbols, symbols, symbols,
                           r_re, r_im, active=mimo.identity_weights, err_mode=upd.ERR_DECISION)
        if out["write"] is not None:
            writes.append(block)
        if out["swap_req"]:
            requests.append(block)
        routes[block] = unit.route(tag, locked)
        core = {"tag": tag, "qam16": False, "frame_lock": locked, "frame_conf": locked, "frame_sym": 0,
                "frame_ref_tag": 0,
                "x_re": symbols, "x_im": symbols, "y_re": symbols, "y_im": symbols, "phase_x": phases,
                "phase_y": phases, "dec_x": np.full(120, 15), "dec_y": np.full(120, 15)}
        unit.carrier(core)

    # Tracker to carrier keeps every update, carrier to tracker skips the snapshots within 48 blocks
    assert routes[192] == "tracker" and routes[200] == "carrier" and routes[296] == "carrier"
    assert [routes[block] for block in range(304, 345, 8)] == ["skipped"] * 6
    assert routes[352] == "tracker"
    assert 192 + 112 in writes and 200 + 160 in writes and 296 + 160 in writes and 352 + 112 in writes
    assert requests == sorted(requests)
    assert all(b - a >= 8 for a, b in zip(writes, writes[1:]))
    print(f"upd: routes switch at blocks 200 and 304, writes {writes[22:30]}")


def test_update_lock_is_read_80_tags_back():
    lock = upd.UpdateLock()
    lock.results[0] = True
    assert not lock.at(64) and not lock.at(72) and lock.at(80) and lock.at(136) and not lock.at(144)


def test_block_record_is_kept_by_tag():
    unit = upd.Upd()

    # Write blocks 0 to 299 with their own pattern, so every slot holds the last block of its tag bits 5 to 0
    for block in range(300):
        unit.block_conf(block & 0xFF, block % 3 == 0)
        unit.block_eq_lock(block & 0xFF, block % 5 == 0)
    for block in range(236, 300):
        assert unit.block_record(block & 0xFF) == (block % 3 == 0, block % 5 == 0)

    # The slot of block t - 48 is next written by block t + 16, after the read of block t
    unit.block_conf(300 & 0xFF, True)
    assert unit.block_record((300 - 48) & 0xFF) == (252 % 3 == 0, 252 % 5 == 0)
    unit.block_conf((300 + 16) & 0xFF, False)
    assert not unit.block_record((300 - 48) & 0xFF)[0]
    print(f"upd: record of 64 slots, {sum(unit.conf_record)} confirmed and {sum(unit.eq_record)} equalizer locks",
          flush=True)

    # Reset clears every slot
    unit.reset()
    assert not any(unit.conf_record) and not any(unit.eq_record)


def run_training(lock_blocks, report_block, blocks, peak=False, reports=(), eq_blocks=(), conf_clear=(),
                 freeze_blocks=()):
    """Run one training two blocks before report_block, reported after it, with a locked window read only at
    lock_blocks. Every block holds the confirmed lock but those in conf_clear, and rk_mimo's equalizer lock is
    set after the blocks in eq_blocks alone. With peak, the detection brings its peak and every block its timing
    phase, so the estimate can be swapped in. Later reports start estimates only while the path searches."""
    unit = upd.Upd()
    zeros256 = np.zeros(256, dtype=np.int64)
    samples = np.full(120, 400, dtype=np.int64)
    r_re = np.array([4096, 0, 0, 4096])
    r_im = np.zeros(4, dtype=np.int64)
    quiet = {"det_valid": False, "det_sym": 0, "det_tag": 0, "det_drop": False, "det_peak": None}
    results = []
    for block in range(blocks):
        tag = block & 0xFF
        if peak:
            unit.phase(tag, 0)

        # Show the locked window to the read of this block alone
        slot = ((tag - upd.HEST_LOCK_DELAY) & 0xFF) >> 6
        unit.update_lock.results[slot] = block in lock_blocks
        out = unit.process(tag, zeros256, zeros256, zeros256, zeros256, samples, samples, samples, samples,
                           r_re, r_im, active=mimo.identity_weights, freeze=block in freeze_blocks)
        unit.update_lock.results[slot] = False

        # Keep the equalizer lock and the confirmed lock of the block, as the chain does
        unit.block_eq_lock(tag, block in eq_blocks)
        unit.block_conf(tag, block not in conf_clear)

        # Report the training, with its peak when asked
        reported = block == report_block or block in reports
        training = (block - 2) & 0xFF
        found = dict(quiet, det_valid=reported, det_tag=training, det_sym=37)
        if reported and peak:
            found["det_peak"] = {"tag": training, "peak": (1000, 0)}
        out["start"] = unit.detection(found, hest_en=True)
        results.append(out)
    return unit, results


def estimate_end(results):
    """(block, reason, refused) of every block at which an estimate ends without a swap, and the blocks of the
    training swap requests and estimate starts."""
    ends = [(block, out["hest_reason"], out["hest_refuse"]) for block, out in enumerate(results) if out["hest_drop"]]
    swaps = [block for block, out in enumerate(results) if out["swap_train"]]
    starts = [block for block, out in enumerate(results) if out["start"]]
    return ends, swaps, starts


def test_lock_seen_before_the_report_refuses_at_the_first_block():
    unit, results = run_training({100}, 120, 700)
    refused = [block for block, out in enumerate(results) if out["hest_refuse"]]
    print(f"upd: locked window read at block 100, report after block 120, refused at {refused}", flush=True)
    assert results[120]["start"]
    assert refused == [121] and results[121]["hest_drop"] and results[121]["hest_reason"] == "window"
    assert unit.link_locked
    assert not any(out["swap_train"] for out in results)

    # The refused estimate stops no snapshot and keeps the search off
    assert all(results[block]["snapshot"] for block in range(0, 700, 8))
    assert not any(out["start"] for out in results[121:])


def test_lock_in_the_hold_refuses_and_takes_the_snapshot():
    unit, results = run_training({480}, 2, 700)
    assert results[2]["start"]
    refused = [block for block, out in enumerate(results) if out["hest_refuse"]]
    snapshots = [block for block, out in enumerate(results) if out["snapshot"]]
    print(f"upd: locked window read at block 480, refused at {refused}", flush=True)
    assert refused == [480] and results[480]["hest_drop"]
    assert unit.link_locked

    # Blocks 456 to 472 (training at block 0, hold from 449) are held, and the refusal block takes its own snapshot
    assert not set(range(456, 480, 8)) & set(snapshots)
    assert 448 in snapshots and 480 in snapshots and 488 in snapshots
    assert results[568]["write"] is None or results[568]["update_event"]
    assert not any(out["swap_train"] for out in results)


def test_reset_clears_the_lock_flag():
    unit, _ = run_training({10}, 300, 12)
    assert unit.link_locked
    unit.reset()
    assert not unit.link_locked


# Training at block 0 (reported after block 2), so block r + n is block n
TRAINING = 0
WRITE_BLOCK = TRAINING + hest.EP_HEST - 8
SWAP_REQUEST = TRAINING + hest.EP_HEST - 1


def test_equalizer_lock_before_the_training_is_ignored():
    unit, results = run_training(set(), 60, 700, peak=True, eq_blocks=set(range(58)))
    ends, swaps, starts = estimate_end(results)
    print(f"upd: equalizer lock after blocks 0 to 57, training at 58, ends {ends}, swap requested at {swaps}",
          flush=True)
    assert starts == [60] and not ends and swaps == [58 + SWAP_REQUEST]


def test_equalizer_lock_after_the_training_refuses_48_blocks_later():
    unit, results = run_training(set(), 2, 900, peak=True, eq_blocks={TRAINING + 100}, reports={700})
    ends, swaps, starts = estimate_end(results)
    print(f"upd: equalizer lock after block r + 100, ends {ends}, starts {starts}", flush=True)
    assert ends == [(TRAINING + 148, "eq", True)] and not swaps
    assert not unit.link_locked

    # A refusal keeps the search off
    assert starts == [2]


def test_equalizer_lock_at_r_520_refuses_at_the_write_block():
    unit, results = run_training(set(), 2, 700, peak=True, eq_blocks={TRAINING + 520})
    ends, swaps, _ = estimate_end(results)
    print(f"upd: equalizer lock after block r + 520, ends {ends}, swap requested at {swaps}", flush=True)
    assert ends == [(WRITE_BLOCK, "eq", True)] and not swaps
    assert results[WRITE_BLOCK]["write"] is None


def test_equalizer_lock_at_r_521_is_not_seen():
    unit, results = run_training(set(), 2, 700, peak=True, eq_blocks={TRAINING + 521})
    ends, swaps, _ = estimate_end(results)
    print(f"upd: equalizer lock after block r + 521, ends {ends}, swap requested at {swaps}", flush=True)
    assert not ends and swaps == [SWAP_REQUEST]
    assert results[WRITE_BLOCK]["write"] is not None


def test_confirmed_lock_clear_at_r_175_is_ignored():
    unit, results = run_training(set(), 2, 700, peak=True, conf_clear={TRAINING + 100, TRAINING + 175})
    ends, swaps, _ = estimate_end(results)
    print(f"upd: confirmed lock clear at blocks r + 100 and r + 175, ends {ends}, swap requested at {swaps}",
          flush=True)
    assert not ends and swaps == [SWAP_REQUEST]


def test_confirmed_lock_clear_at_r_176_drops_at_r_224():
    unit, results = run_training(set(), 2, 900, peak=True, conf_clear={TRAINING + 176}, reports={700})
    ends, swaps, starts = estimate_end(results)
    snapshots = [block for block, out in enumerate(results) if out["snapshot"]]
    print(f"upd: confirmed lock clear at block r + 176, ends {ends}, starts {starts}", flush=True)
    assert ends == [(TRAINING + 224, "conf", False)] and not swaps
    assert not unit.link_locked

    # The dropped estimate holds no snapshot, and the search starts again after the request block
    assert all(block in snapshots for block in range(0, 700, 8))
    assert starts == [2, 700]


def test_confirmed_lock_clear_at_r_520_drops_at_the_write_block():
    unit, results = run_training(set(), 2, 700, peak=True, conf_clear={TRAINING + 520})
    ends, swaps, _ = estimate_end(results)
    snapshots = [block for block, out in enumerate(results) if out["snapshot"]]
    print(f"upd: confirmed lock clear at block r + 520, ends {ends}, swap requested at {swaps}", flush=True)
    assert ends == [(WRITE_BLOCK, "conf", False)] and not swaps
    assert results[WRITE_BLOCK]["write"] is None

    # Blocks 456 to 560 are held, and the drop block takes its own snapshot
    assert not set(range(456, WRITE_BLOCK, 8)) & set(snapshots)
    assert WRITE_BLOCK in snapshots


def test_confirmed_lock_clear_after_r_520_is_not_seen():
    unit, results = run_training(set(), 2, 700, peak=True, conf_clear=set(range(TRAINING + 521, 700)))
    ends, swaps, _ = estimate_end(results)
    assert not ends and swaps == [SWAP_REQUEST]


def test_refusal_wins_over_the_confirmed_lock_drop_at_the_same_block():
    unit, results = run_training(set(), 2, 800, peak=True, eq_blocks={TRAINING + 300},
                                 conf_clear={TRAINING + 300}, reports={700})
    ends, swaps, starts = estimate_end(results)
    print(f"upd: equalizer lock and confirmed lock clear at block r + 300, ends {ends}, starts {starts}",
          flush=True)
    assert ends == [(TRAINING + 348, "eq", True)] and not swaps
    assert starts == [2]

    # The same with a locked window read at that block
    unit, results = run_training({TRAINING + 348}, 2, 800, peak=True, conf_clear={TRAINING + 300}, reports={700})
    ends, swaps, starts = estimate_end(results)
    assert ends == [(TRAINING + 348, "window", True)] and starts == [2]


def test_freeze_drops_ahead_of_a_refusal():
    unit, results = run_training(set(), 2, 800, peak=True, eq_blocks={TRAINING + 300}, conf_clear={TRAINING + 300},
                                 freeze_blocks={TRAINING + 348}, reports={700})
    ends, swaps, starts = estimate_end(results)
    print(f"upd: freeze, equalizer lock and confirmed lock clear read at block r + 348, ends {ends}, "
          f"starts {starts}", flush=True)
    assert ends == [(TRAINING + 348, "freeze", False)] and not swaps
    assert starts == [2, 700]


def test_equalizer_lock_counts_from_block_r_16():
    unit, results = run_training(set(), 2, 700, peak=True, eq_blocks=set(range(TRAINING, TRAINING + 16)))
    ends, _, _ = estimate_end(results)
    assert not ends
    unit, results = run_training(set(), 2, 700, peak=True, eq_blocks={TRAINING + 16})
    ends, _, _ = estimate_end(results)
    assert ends == [(TRAINING + 64, "eq", True)]
