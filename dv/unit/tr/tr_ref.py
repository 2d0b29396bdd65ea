"""Reference arithmetic of rk_tr, written from doc/tr.rst."""

import numpy as np

PHI_BITS = 24
DELTA_MAX = 8389
EFFECT = 50
LAG = 4
WINDOW = 16
STEP_WAIT = 100
REPEAT_LAG = 2
PULL = 192
HALF = 11184811
ATAN = [4369, 2579, 1363, 692, 347, 174, 87, 43, 22, 11]
# Kernel table C[order][pair] of the page
KERNEL = [[2536, -671, 239], [5038, -421, 79], [-1982, 2744, -994], [-3800, 1704, -322]]


def rsat(value, shift, width):
    """Round half up after a right shift, then saturate."""
    value = np.asarray(value, dtype=np.int64)
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    low, high = -(1 << (width - 1)), (1 << (width - 1)) - 1
    return np.clip(value, low, high)


def farrow(x, mu):
    """Six-tap Farrow interpolant of x[p-2] .. x[p+3], four times the sample level."""
    w = mu - 512
    branch = []
    for order in range(4):
        sign = 1 if order % 2 == 0 else -1
        total = sum(KERNEL[order][k - 1] * (x[2 + k] + sign * x[3 - k]) for k in range(1, 4))
        branch.append(rsat(total, 10, 14))
    h2 = rsat(branch[2] * 1024 + w * branch[3], 10, 14)
    h1 = rsat(branch[1] * 1024 + w * h2, 10, 14)
    return rsat(branch[0] * 1024 + w * h1, 10, 12)


def interpolate(samples, deltas, drops=None, halves=()):
    """Interpolant blocks for a delta per block.

    samples: int64 array (streams, n); deltas: one delta per block.
    drops: block index -> samples skipped before that block (overflow).
    halves: blocks that end with a half-symbol step.
    Returns (blocks (count, streams, 160), moves per block).
    """
    drops = drops or {}
    streams, count = samples.shape
    padded = np.concatenate([np.zeros((streams, 2), np.int64), samples], axis=1)
    base, phi = 0, 0
    lanes = np.arange(160, dtype=np.int64)
    blocks, moves = [], []
    for m, delta in enumerate(deltas):
        base += drops.get(m, 0)
        # A block starts once sample base + 163 is in, as in the RTL
        if 160 * m + base + 164 > count:
            break
        q = phi + lanes * delta
        whole = q >> PHI_BITS
        mu = (q & ((1 << PHI_BITS) - 1)) >> 14
        p = 160 * m + base + lanes + whole
        # padded index p + 2 holds sample p
        x = [padded[:, p + k] for k in range(6)]
        blocks.append(farrow(x, mu[None, :]))
        q_end = phi + 160 * delta
        if m in halves:
            q_end += HALF if delta >= 0 else -HALF
        move = q_end >> PHI_BITS
        base += move
        phi = q_end & ((1 << PHI_BITS) - 1)
        moves.append(int(move))
    return np.array(blocks), moves


def bit_length(value):
    value = int(value)
    if value < 0:
        value = -value - 1
    return value.bit_length()


def normalize(re, im):
    bits = max(bit_length(re), bit_length(im))
    shift = max(0, bits - 13)
    return int(re) >> shift, int(im) >> shift


def cordic(ax, ay, start=0):
    if ax <= 0:
        return DELTA_MAX if ay >= 0 else -DELTA_MAX
    x, y, z = ax, ay, start
    for i in range(10):
        if y >= 0:
            x, y, z = x + (y >> i), y - (x >> i), z + ATAN[i]
        else:
            x, y, z = x - (y >> i), y + (x >> i), z - ATAN[i]
    return max(-DELTA_MAX, min(DELTA_MAX, z))


class Loop:
    """Detector state machine and PI loop, one call per CD block."""

    def __init__(self, kp_wide=8, ki_wide=13, kp_narrow=8, ki_narrow=15,
                 acq_log2=5, gear_blocks=0):
        self.cfg = (kp_wide, ki_wide, kp_narrow, ki_narrow)
        self.acq_log2 = acq_log2
        self.gear_blocks = gear_blocks
        self.restart(0)

    def restart(self, tag):
        self.state = 'wait'
        self.start = tag
        self.held = False
        self.integ = 0
        self.count = 0
        self.track = 0
        self.window = []
        self.step = None
        self.repeat = None
        self.repeats = 0

    def block(self, block, g_re, g_im, hold):
        """Return (effect block, delta) or None."""
        gn = normalize(g_re, g_im)
        since = None if self.step is None else block - self.step
        if hold:
            self.held = True
            self.repeat = None
            return None
        if self.held:
            self.held = False
            self.window = []
            if self.state != 'track':
                self.state = 'wait'
                self.start = block + EFFECT
                return (block + EFFECT, self.integ >> 16)

        # A preset that missed starts again from the integrator
        if self.state == 'track' and block == self.repeat:
            self.repeat = None
            self.repeats += 1
            self.state = 'wait'
            self.start = block + EFFECT
            return (block + EFFECT, self.integ >> 16)
        if self.state == 'wait':
            if block == self.start:
                self.state = 'acq'
                self.count = 0
                self.length = 1 << self.acq_log2
                self.acc = [0, 0]
                self.history = [gn]
            return None
        if self.state == 'acq':
            self.count += 1
            if self.count >= LAG:
                pr, pi = self.history[-LAG]
                self.acc[0] += gn[0] * pr + gn[1] * pi
                self.acc[1] += gn[1] * pr - gn[0] * pi
            self.history.append(gn)
            if self.count == self.length:
                self.state = 'settle'
                self.start = block + EFFECT
                preset = cordic(*normalize(*self.acc), self.integ >> 16)
                self.integ = preset << 16
                return (block + EFFECT, preset)
            return None
        if self.state == 'settle':
            if block != self.start:
                return None
            self.state = 'track'
            self.track = 0
            self.window = []
            self.step = None
            self.repeat = None
            since = None
        self.track = min(self.track + 1, 511)
        kp_w, ki_w, kp_n, ki_n = self.cfg
        wide = self.gear_blocks >= self.track
        kp, ki = (kp_w, ki_w) if wide else (kp_n, ki_n)
        # The 50 blocks after a step decision act on G turned by half a turn
        err = -gn[1] if since is not None and since <= EFFECT else gn[1]
        limit = DELTA_MAX << 16
        self.integ = max(-limit, min(limit, self.integ + (err << (16 - ki))))
        prop = err << (19 - kp)
        delta = max(-DELTA_MAX, min(DELTA_MAX, (self.integ + prop) >> 16))
        return (block + EFFECT, delta, self.check(block, gn, since))

    def check(self, block, gn, since):
        """Lock check of the page: True when this block's result carries a half-symbol step."""
        if since is not None and since <= STEP_WAIT:
            return False
        self.window.append(gn)
        if len(self.window) < WINDOW:
            return False
        real = sum(re for re, _ in self.window)
        plus = sum(2 * re + im for re, im in self.window)
        minus = sum(2 * re - im for re, im in self.window)
        self.window = []

        # After the pull-in time a window beyond 90 degrees repeats the preset
        if self.track > self.gear_blocks + PULL:
            if real < 0:
                self.repeat = block + REPEAT_LAG
            return False

        # Within it the first window beyond 117 degrees steps, and any later one repeats the preset
        if plus >= 0 or minus >= 0:
            return False
        if self.step is not None:
            self.repeat = block + REPEAT_LAG
            return False
        self.step = block
        return True


def half_blocks(results):
    """Blocks that end with a half-symbol step, from the results."""
    return {result[0] for result in results if len(result) > 2 and result[2]}


def apply_results(results, count):
    """Delta per block from (effect block, delta) results."""
    table = {result[0]: result[1] for result in results}
    deltas, delta = [], 0
    for m in range(count):
        delta = table.get(m, delta)
        deltas.append(delta)
    return deltas
