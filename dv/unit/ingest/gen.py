#!/usr/bin/env python3
"""Write rk_ingest unit test vectors and expected outputs."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import ingest_ref  # noqa: E402

BASE = dict(ints=[0, 0, 0, 0], fracs=[0, 0, 0, 0], dc_en=0, iq_en=0, gain_en=0,
            dc_shift=6, iq_shift=8, gain_shift=8, clip_thresh=16, clip_win_log2=2,
            los_on=16, los_off=32, los_blocks=8)


def band_limited(rng, count, rms):
    """Four lanes of a low-pass Gaussian signal at the given RMS in codes."""
    spectrum = rng.standard_normal((4, count)) + 1j * rng.standard_normal((4, count))
    freq = np.fft.fftfreq(count)
    spectrum[:, np.abs(freq) > 0.375] = 0
    lanes = np.fft.ifft(spectrum, axis=1).real
    return lanes / lanes.std(axis=1, keepdims=True) * rms


def quantize(lanes):
    return np.clip(np.round(lanes), -128, 127).astype(np.int64)


def make_case(name, rng):
    cfg = dict(BASE)
    if name == 'deskew':
        cfg.update(ints=[-8, 0, 8, 3], fracs=[0, 0, 15, 9])
        codes = quantize(band_limited(rng, 160 * 200, 36))
    elif name == 'loops':
        cfg.update(dc_en=1, iq_en=1, gain_en=1, ints=[0, 1, -1, 2], fracs=[4, 0, 12, 0])
        count = 160 * 3000
        lanes = band_limited(rng, count, 1.0)
        # IQ phase skew and gain imbalance per polarization, then DC offsets
        skew = [np.radians(10), np.radians(5)]
        out = np.zeros_like(lanes)
        for pol in range(2):
            i, q = lanes[2 * pol], lanes[2 * pol + 1]
            out[2 * pol] = i
            out[2 * pol + 1] = q * np.cos(skew[pol]) + i * np.sin(skew[pol])
        out = out * np.array([30, 24, 40, 33])[:, None] + np.array([5, -3, 2, -4])[:, None]
        codes = quantize(out)
    elif name == 'clip':
        cfg.update(dc_en=1, iq_en=1, gain_en=1)
        levels = [36] * 100 + [150] * 20 + [2] * 40 + [36] * 60
        lanes = band_limited(rng, 160 * len(levels), 1.0)
        codes = quantize(lanes * np.repeat(levels, 160)[None, :])
    elif name == 'clamp':
        # Integer delays beyond +-8 take the nearest end of the range, and a loss-of-signal count of 0
        # acts as 1
        cfg.update(ints=[-16, 15, 9, -9], fracs=[0, 5, 15, 3], los_blocks=0)
        codes = quantize(band_limited(rng, 160 * 200, 36))
    elif name == 'saturate':
        # Shifts of 0 make every loop unstable, so each state runs into both of its bounds: DC offsets and
        # IQ skew of opposite signs on the two polarizations, then zeros for the top gain, then a loud signal
        cfg.update(dc_en=1, iq_en=1, gain_en=1, dc_shift=0, iq_shift=0, gain_shift=0)
        levels = np.repeat([20] * 100 + [0] * 60 + [100] * 60, 160)
        lanes = band_limited(rng, levels.size, 1.0)
        skew = np.radians(45)
        lanes[1] = lanes[1] * np.cos(skew) + lanes[0] * np.sin(skew)
        lanes[3] = lanes[3] * np.cos(skew) - lanes[2] * np.sin(skew)
        offsets = np.array([60, -60, 40, -40])[:, None] * (levels > 0)[None, :]
        codes = quantize(lanes * levels[None, :] + offsets)
    else:
        raise SystemExit(f'unknown case {name}')
    return cfg, codes


def compare_with_model(codes, cfg, out, rows):
    """Check the expected values bit for bit against the project model."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
    from rk_model import ingest  # noqa: E402
    model = ingest.Ingest({'deskew_int': tuple(cfg['ints']), 'deskew_frac': tuple(cfg['fracs']),
                           **{k: cfg[k] for k in ('dc_en', 'iq_en', 'gain_en', 'dc_shift', 'iq_shift',
                                                  'gain_shift', 'clip_thresh', 'clip_win_log2',
                                                  'los_on', 'los_off', 'los_blocks')}})
    for g in range(codes.shape[1] // 160):
        seg = slice(160 * g, 160 * g + 160)
        result = model.process(*(codes[lane, seg] for lane in range(4)))
        got = np.stack([result['x_re'], result['x_im'], result['y_re'], result['y_im']])
        if not np.array_equal(got, out[:, seg]):
            raise SystemExit(f'gen: rk_model.ingest differs from the page reading in group {g}')
        counts, status, los, event = rows[g]
        if (list(result['clip_count']) != counts or bool(result['clip_status']) != bool(status)
                or bool(result['los_status']) != bool(los) or bool(result['los_event']) != bool(event)):
            raise SystemExit(f'gen: rk_model.ingest monitor differs in group {g}')
    print('gen: rk_model.ingest agrees bit for bit')


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--lane-samples', type=int, required=True)
    parser.add_argument('--block-beats', type=int, required=True)
    parser.add_argument('--case', default='deskew')
    args = parser.parse_args()
    os.makedirs(args.out, exist_ok=True)
    rng = np.random.default_rng(11)

    cfg, codes = make_case(args.case, rng)
    groups = codes.shape[1] // 160
    print(f'gen: case {args.case}, {groups} groups, clipped codes {int((np.abs(codes + 0.5) > 127).sum())}')
    hits = {}
    out = ingest_ref.correct(codes, cfg, hits)
    rows = ingest_ref.monitor(codes, cfg)
    compare_with_model(codes, cfg, out, rows)

    # Check that every loop state meets both of its bounds
    if args.case == 'saturate':
        print('gen: groups at a loop bound: ' + ', '.join(f'{name} {count}' for name, count in sorted(hits.items())))
        missed = [f'{loop} {side}' for loop in ('dc', 'rho', 'gain') for side in ('low', 'high')
                  if not hits.get(f'{loop} {side}')]
        if missed:
            raise SystemExit(f'gen: no group meets {", ".join(missed)}')

    # Numpy checks of the model itself on the last 200 groups
    if args.case == 'loops':
        tail = out[:, -200 * 160:].astype(float)
        mean = tail.mean(axis=1)
        rms = np.sqrt((tail ** 2).mean(axis=1))
        corr = [np.mean(tail[2 * p] * tail[2 * p + 1]) / (rms[2 * p] * rms[2 * p + 1]) for p in range(2)]
        print(f'gen: settled mean {np.round(mean, 2)}, rms {np.round(rms, 1)}, IQ correlation {np.round(corr, 4)}')
        # The injected offsets are 10 to 24 output LSB; what is left is the
        # signal's own mean over 32000 samples, about 1 LSB
        assert np.all(np.abs(mean) < 3.0), 'DC not removed'
        assert np.all(np.abs(rms - 143) < 143 * 0.03), 'gain not balanced'
        assert np.all(np.abs(corr) < 0.01), 'IQ not orthogonal'
    if args.case == 'deskew':
        # Closed form: delay 8 + i whole samples, then linear interpolation
        for lane, delay in ((0, 0), (1, 8), (2, 16), (3, 11)):
            frac = cfg['fracs'][lane]
            a = codes[lane, 20 - delay:codes.shape[1] - delay]
            b = codes[lane, 19 - delay:codes.shape[1] - delay - 1]
            closed = ingest_ref.rsat(((16 - frac) * a + frac * b) * 1024, 12, 10)
            assert np.array_equal(out[lane, 20:], closed), f'deskew lane {lane}'
        print('gen: deskew matches the closed form on all four lanes')
    if args.case == 'clamp':
        # Closed form with the integer delays limited to 0 and 16 samples
        for lane, delay in ((0, 0), (1, 16), (2, 16), (3, 0)):
            frac = cfg['fracs'][lane]
            a = codes[lane, 20 - delay:codes.shape[1] - delay]
            b = codes[lane, 19 - delay:codes.shape[1] - delay - 1]
            closed = ingest_ref.rsat(((16 - frac) * a + frac * b) * 1024, 12, 10)
            assert np.array_equal(out[lane, 20:], closed), f'deskew clamp lane {lane}'
        print('gen: clamped deskew matches the closed form on all four lanes')

    with open(os.path.join(args.out, 'input.hex'), 'w') as f:
        for n in range(codes.shape[1]):
            word = 0
            for lane in range(4):
                word = (word << 8) | (int(codes[lane, n]) & 0xff)
            f.write(f'{word:08x}\n')
    with open(os.path.join(args.out, 'expect.hex'), 'w') as f:
        for n in range(out.shape[1]):
            word = 0
            for lane in range(4):
                word = (word << 10) | (int(out[lane, n]) & 0x3ff)
            f.write(f'{word:010x}\n')
    with open(os.path.join(args.out, 'monitor.hex'), 'w') as f:
        for counts, status, los, event in rows:
            word = counts[0] | counts[1] << 8 | counts[2] << 16 | counts[3] << 24
            f.write(f'{word:08x} {status:x} {los:x} {event:x}\n')
    ints = sum((v & 0x1f) << (5 * k) for k, v in enumerate(cfg['ints']))
    fracs = sum((v & 0xf) << (4 * k) for k, v in enumerate(cfg['fracs']))
    with open(os.path.join(args.out, 'params.txt'), 'w') as f:
        f.write(f"{codes.shape[1]} {groups} {ints} {fracs} {cfg['dc_en']} {cfg['iq_en']} {cfg['gain_en']} "
                f"{cfg['dc_shift']} {cfg['iq_shift']} {cfg['gain_shift']} {cfg['clip_thresh']} "
                f"{cfg['clip_win_log2']} {cfg['los_on']} {cfg['los_off']} {cfg['los_blocks']}\n")
    print(f"gen: {sum(r[3] for r in rows)} loss-of-signal events, clip status groups {sum(r[1] for r in rows)}")
    print('gen: done')


if __name__ == '__main__':
    main()
