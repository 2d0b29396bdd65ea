#!/usr/bin/env python3
"""Write rk_tr unit test vectors and expected interpolants."""

import argparse
import os
import sys

import numpy as np

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))
import tr_ref  # noqa: E402

CD_LATENCY = {1: 22, 4: 27}

# case: symbols, line offset (ppm, symbol clock slower), CD rotation, hold
# after the preset, blocks checked bit for bit
CASES = {
    'nominal': dict(symbols=30000, ppm=0.0, rotation=None, freeze=False, check=200),
    'preset': dict(symbols=60000, ppm=0.0, rotation='stuff', freeze=True, check=600),
    'presetn': dict(symbols=40000, ppm=0.0, rotation=300.0, freeze=True, check=300, noise=1000),
    'hold': dict(symbols=60000, ppm=0.0, rotation=300.0, freeze=False, check=450, noise=1000,
                 hold=((10, 20), (220, 270)), follow=True),
    'repeat': dict(symbols=80000, ppm=0.0, rotation=300.0, freeze=False, check=600, noise=500, follow=True,
                   miss=40.0),
    'unstable': dict(symbols=80000, ppm=0.0, rotation=136.0, freeze=False, check=600, follow=True, start=18.0),
    'ninety': dict(symbols=80000, ppm=0.0, rotation=136.0, freeze=False, check=600, follow=True, start=322.0,
                   miss=7.0),
    'stalled': dict(symbols=80000, ppm=0.0, rotation=136.0, freeze=False, check=600, follow=True, miss=-8.0,
                    start=335.0),
    'holdstep': dict(symbols=80000, ppm=0.0, rotation=300.0, freeze=False, check=600, noise=500, follow=True,
                     miss=40.0, start=180.0, hold=((140, 210),)),
    'long0': dict(symbols=1000000, ppm=0.0, rotation=None, freeze=False, check=100),
    'long400': dict(symbols=1000000, ppm=400.0, rotation=400.0, freeze=True, check=100),
    'overflow': dict(symbols=600000, ppm=-600.0, rotation=-600.0, freeze=True, check=0),
    'pull400': dict(symbols=150000, ppm=400.0, rotation='loop', freeze=False, check=0, gear=128),
    'pullm400': dict(symbols=150000, ppm=-400.0, rotation='loop', freeze=False, check=0, gear=128),
    'pull400n': dict(symbols=150000, ppm=400.0, rotation='loop', freeze=False, check=0, gear=0),
    'pullm400n': dict(symbols=150000, ppm=-400.0, rotation='loop', freeze=False, check=0, gear=0),
}
# Mean step error over 64 blocks: first frame after the preset, and settled
PULL_TOLERANCE = 450
SETTLED_TOLERANCE = 150
STUFF_BLOCK = 154
ACQ_BLOCKS = 32


def group_flags(count):
    """Loss-of-signal flags of the input groups: runs of 37 groups, every third one set."""
    return (np.arange(count) // 37) % 3 == 1


def block_flags(moves, groups):
    """Flag of each block: the flag of the group that holds its first base sample."""
    starts = 160 * np.arange(len(moves)) + np.concatenate([[0], np.cumsum(moves)[:-1]]).astype(np.int64)
    return [bool(groups[start // 160]) if start >= 0 else False for start in starts]


def line_samples(symbols, ppm, rng):
    """Raised-cosine QPSK at 4/3 samples per symbol, symbol clock slow by ppm."""
    sym = ((rng.integers(0, 2, (2, symbols)) * 2 - 1)
           + 1j * (rng.integers(0, 2, (2, symbols)) * 2 - 1)) / np.sqrt(2)
    count = int(symbols * 4 / 3 * (1 + ppm * 1e-6)) - 64
    times = np.arange(count) * 0.75 / (1 + ppm * 1e-6)
    out = np.zeros((2, count), complex)
    span, beta = 24, 0.1
    centre = np.floor(times).astype(np.int64)
    for tap in range(-span, span + 1):
        index = centre + tap
        valid = (index >= 0) & (index < symbols)
        t = times - index
        denom = 1 - (2 * beta * t) ** 2
        pulse = np.sinc(t) * np.where(np.abs(denom) < 1e-9, np.pi / 4,
                                      np.cos(np.pi * beta * t) / np.where(np.abs(denom) < 1e-9, 1, denom))
        out += np.where(valid, sym[:, np.clip(index, 0, symbols - 1)] * pulse, 0)
    scale = 143 / np.sqrt(np.mean(out.real ** 2))
    streams = np.stack([out[0].real, out[0].imag, out[1].real, out[1].imag]) * scale
    return np.clip(np.round(streams), -512, 511).astype(np.int64)


def cd_blocks(count, rotation_rad, noise=0.0, rng=None):
    """Synthetic CD spectrum: bins 128 and 64 of X carry G = A^2 exp(j*r*t)."""
    t = np.arange(count)
    amp = 3000
    re = amp * np.cos(rotation_rad * t)
    im = amp * np.sin(rotation_rad * t)
    if noise:
        re = re + rng.normal(0.0, noise, count)
        im = im + rng.normal(0.0, noise, count)
    re = np.clip(np.round(re), -8191, 8191).astype(np.int64)
    im = np.clip(np.round(im), -8191, 8191).astype(np.int64)
    return re, im, np.full(count, amp, np.int64)


def following_cd_blocks(count, rotation_rad, holds, noise, rng, miss_rad=0.0, start_rad=0.0):
    """Synthetic CD spectrum that turns by the line rotation less the loop's own step in each block.

    ``miss_rad`` adds to the rotation over the first acquisition window, so the first preset misses the line.
    ``start_rad`` is the phase of G at block 0.
    """
    amp = 3000
    noise_re = rng.normal(0.0, noise, count)
    noise_im = rng.normal(0.0, noise, count)
    loop = tr_ref.Loop()
    table = {}
    halves = set()
    delta = 0
    phase = start_rad
    re = np.zeros(count, np.int64)
    im = np.zeros(count, np.int64)
    for t in range(count):
        delta = table.get(t, delta)
        re[t] = np.clip(np.round(amp * np.cos(phase) + noise_re[t]), -8191, 8191)
        im[t] = np.clip(np.round(amp * np.sin(phase) + noise_im[t]), -8191, 8191)
        result = loop.block(t, re[t] * amp, im[t] * amp, holds[t])
        if result is not None:
            table[result[0]] = result[1]
            if len(result) > 2 and result[2]:
                halves.add(result[0])
        phase += rotation_rad - 240 * np.pi * delta * 2.0 ** -24
        if t < ACQ_BLOCKS:
            phase += miss_rad

        # A half-symbol step turns the spectrum by half a turn from the next block on
        if t in halves:
            phase += np.pi
    return re, im, np.full(count, amp, np.int64)


def run_loop(cd, holds, count):
    """Loop results of the CD blocks and the blocks that repeat the preset."""
    loop = tr_ref.Loop()
    results = []
    repeats = []
    re, im, ref = cd
    for t in range(count):
        g_re, g_im = re[t] * ref[t], im[t] * ref[t]
        before = loop.repeats
        result = loop.block(t, g_re, g_im, holds[t])
        if result is not None:
            results.append(result)
        if loop.repeats != before:
            repeats.append(t)
    return results, repeats


def compare_with_model(samples, cd, holds, out, moves, groups, flags, repeats):
    """Check the expected blocks bit for bit against the project model."""
    sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), '..', '..', 'model'))
    from rk_model import tr  # noqa: E402
    model = tr.Tr()
    model.push_los(groups)
    model.push(*samples)
    zero = np.zeros(256, np.int64)
    reports = []
    for m in range(len(out)):
        block = model.next_block()
        if block is None:
            raise SystemExit(f'gen: rk_model.tr stops at block {m}')
        got = np.stack([block['x_re'], block['x_im'], block['y_re'], block['y_im']])
        move = 1 if block['stuff'] else -1 if block['slip'] else 0
        if not np.array_equal(got, out[m]) or move != moves[m] or block['los'] != flags[m]:
            raise SystemExit(f'gen: rk_model.tr differs from the page reading in block {m}')
        if cd is not None and m < len(cd[0]):
            x_re, x_im = zero.copy(), zero.copy()
            x_re[128], x_im[128], x_re[64] = cd[0][m], cd[1][m], cd[2][m]
            model.feedback(m, x_re, x_im, zero, zero, hold=bool(holds[m]))
            reports.append((m & 0xFF, model.report & 0xFFFFF))
    if cd is not None and model.repeats != repeats:
        raise SystemExit(f'gen: rk_model.tr repeats the preset {model.repeats} times, the page reading {repeats}')
    print(f'gen: rk_model.tr agrees bit for bit on {len(out)} blocks')
    return reports


def hex_word(values, width):
    word = 0
    for value in values:
        word = (word << width) | (int(value) & ((1 << width) - 1))
    return word


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument('--out', required=True)
    parser.add_argument('--lane-samples', type=int, required=True)
    parser.add_argument('--block-beats', type=int, required=True)
    parser.add_argument('--case', default='nominal')
    args = parser.parse_args()
    case = CASES[args.case]
    os.makedirs(args.out, exist_ok=True)
    if case['rotation'] == 'loop' and args.block_beats != 4:
        raise SystemExit('gen: the closed loop needs rk_cdc, which only the reduced build carries')
    rng = np.random.default_rng(7)

    print(f'gen: case {args.case}, {case["symbols"]} symbols at {case["ppm"]} ppm')
    samples = line_samples(case['symbols'], case['ppm'], rng)
    beat = args.lane_samples
    usable = samples.shape[1] // beat * beat
    samples = samples[:, :usable]
    blocks = usable // 160 - 2
    print(f'gen: {usable} samples, up to {blocks} blocks')

    # CD stream and hold pattern
    holds = np.zeros(blocks + 1, bool)
    closed = case['rotation'] == 'loop'
    if case['rotation'] is None or closed:
        rotation = 0.0
        cd = None
    else:
        if case['rotation'] == 'stuff':
            # Pick the rotation that puts the first stuff in the chosen block
            rotation = None
            for ppm in np.arange(50.0, 400.0, 0.25):
                trial = 240 * np.pi * ppm * 1e-6
                cd = cd_blocks(blocks + 1, trial)
                res, _ = run_loop(cd, np.r_[np.zeros(33, bool), np.ones(blocks - 32, bool)], blocks + 1)
                deltas = tr_ref.apply_results(res, STUFF_BLOCK + 1)
                _, moves = tr_ref.interpolate(samples[:, :160 * (STUFF_BLOCK + 4)], deltas,
                                              halves=tr_ref.half_blocks(res))
                if len(moves) > STUFF_BLOCK and 1 in moves and moves.index(1) == STUFF_BLOCK:
                    rotation = trial
                    break
            assert rotation is not None, 'no rotation puts the stuff in the chosen block'
            print(f'gen: rotation {rotation:.5f} rad per block puts the first stuff in block {STUFF_BLOCK}')
        else:
            rotation = 240 * np.pi * case['rotation'] * 1e-6
        if case['freeze']:
            holds[33:] = True
        for first, end in case.get('hold', ()):
            holds[first:end] = True
            print(f'gen: loop held on the CD blocks {first} to {end - 1}')
        if case.get('follow'):
            miss = 240 * np.pi * case.get('miss', 0.0) * 1e-6
            start = np.radians(case.get('start', 0.0))
            cd = following_cd_blocks(blocks + 1, rotation, holds, case.get('noise', 0.0), np.random.default_rng(11),
                                     miss, start)
        else:
            cd = cd_blocks(blocks + 1, rotation, case.get('noise', 0.0), np.random.default_rng(11))

    if cd is None:
        results, repeat_blocks = [], []
    else:
        results, repeat_blocks = run_loop(cd, holds, blocks + 1)
    repeats = len(repeat_blocks)
    deltas = tr_ref.apply_results(results, usable // 160 + 2)
    print(f'gen: {len(results)} loop results, {repeats} repeated presets, delta at the end {deltas[-1]}')
    if repeats:
        print(f'gen: preset repeated at blocks {repeat_blocks}')

    expect_overflow = args.case == 'overflow'
    if expect_overflow or closed:
        out, moves = np.zeros((0, 4, 160), np.int64), []
    else:
        out, moves = tr_ref.interpolate(samples, deltas, halves=tr_ref.half_blocks(results))
    steps = sorted(block - tr_ref.EFFECT for block in tr_ref.half_blocks(results))
    print(f'gen: {len(steps)} half-symbol steps, decided at blocks {steps}')
    print(f'gen: model gives {len(moves)} blocks, {moves.count(1)} stuffs, {moves.count(-1)} slips')
    groups = group_flags(usable // 160 + 1)
    flags = block_flags(moves, groups)
    print(f'gen: {int(np.sum(groups))} input groups and {sum(flags)} blocks flagged for loss of signal')
    reports = []
    if len(out):
        reports = compare_with_model(samples, cd, holds, out[:min(len(out), 1200)], moves, groups, flags, repeats)

    # Timing phase reports of rk_model.tr, one per CD block in order
    with open(os.path.join(args.out, 'phase.hex'), 'w') as f:
        for tag, value in reports:
            f.write(f'{tag:02x} {value:05x}\n')
    print(f'gen: {len(reports)} timing phase reports expected')

    # Input beats, the group flag in bit 40
    with open(os.path.join(args.out, 'input.hex'), 'w') as f:
        for n in range(usable):
            f.write(f'{(int(groups[n // 160]) << 40) | hex_word(samples[:, n], 10):011x}\n')

    # CD blocks and holds, by block index
    with open(os.path.join(args.out, 'cd.hex'), 'w') as f:
        for t in range(blocks + 1):
            if cd is None:
                f.write('0 0 0 0\n')
            else:
                f.write(f'{cd[0][t] & 0x3fff:04x} {cd[1][t] & 0x3fff:04x} '
                        f'{cd[2][t] & 0x3fff:04x} {int(holds[t]):x}\n')

    # Expected interpolants and moves
    check = min(case['check'], len(out))
    with open(os.path.join(args.out, 'expect.hex'), 'w') as f:
        for m in range(check):
            for j in range(160):
                f.write(f'{hex_word(out[m, :, j], 12):012x}\n')
    with open(os.path.join(args.out, 'moves.hex'), 'w') as f:
        for move, flag in zip(moves, flags):
            f.write(f'{(move & 3) | (int(flag) << 2):x}\n')
    with open(os.path.join(args.out, 'params.txt'), 'w') as f:
        use_cd = 2 if closed else int(cd is not None)
        line_delta = round(case['ppm'] * 1e-6 * 2 ** 24)
        f.write(f'{usable} {len(moves)} {check} {CD_LATENCY[args.block_beats]} '
                f'{use_cd} {int(expect_overflow)} {line_delta} {PULL_TOLERANCE} {SETTLED_TOLERANCE} '
                f'{case.get("gear", 0)} {repeats}\n')
    print('gen: done')


if __name__ == '__main__':
    main()
