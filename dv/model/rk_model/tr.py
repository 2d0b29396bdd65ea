"""Timing recovery model (rk_tr)"""

import importlib.util
from pathlib import Path

import numpy as np

from . import fixed

BLOCK = 160
FRAC_BITS = 24
DELTA_MAX = 8389
EP_TR = 50
QUEUE = 64
CORDIC_T = np.array([4369, 2579, 1363, 692, 347, 174, 87, 43, 22, 11], dtype=np.int64)
ACQ_LAG = 4
CHECK_BLOCKS = 16
STEP_WAIT = 2 * EP_TR
HALF_STEP = 11184811
REPEAT_LAG = 2
PULL_BLOCKS = 192
WAIT, ACQUIRE, SETTLE, TRACK = "WAIT", "ACQUIRE", "SETTLE", "TRACK"
TED_BINS = np.arange(128, 192)
REPORT_SHIFT = 5
REPORT_WIDTH = 20
REPORT_T = np.array([512, 302, 160, 81, 41, 20, 10, 5, 3, 1], dtype=np.int64)
LATENCY = 11
TAPS = 6
REACH = TAPS // 2


def _kernel():
    """Quantized Farrow coefficients [order][pair] from the generator of rtl/rk_tr_farrow_tab.vh."""
    path = Path(__file__).resolve().parents[3] / "scripts" / "gen_tr_farrow.py"
    spec = importlib.util.spec_from_file_location("rk_gen_tr_farrow", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.table()


KERNEL = _kernel()


def positions(base, phase, delta, block=0):
    """Base samples p and fractional positions mu of the 160 interpolants of a block.

    ``base`` is S[m], ``phase`` phi[m] (24-bit fraction) and ``delta`` the
    step offset in 2^-24 samples per interpolant.
    """
    j = np.arange(BLOCK, dtype=np.int64)
    q = int(phase) + j * int(delta)
    p = BLOCK * block + int(base) + j + (q >> FRAC_BITS)
    mu = (q & ((1 << FRAC_BITS) - 1)) >> 14
    return p, mu


def farrow(taps, mu):
    """Six-tap cubic Farrow interpolant, 12-bit (four times the sample).

    ``taps`` holds x[p-2] to x[p+3], ``mu`` the 10-bit fractional position.
    """
    taps = [fixed.as_int(v) for v in taps]
    w = fixed.as_int(mu) - 512
    sums = [taps[REACH - 1 + k] + taps[REACH - k] for k in range(1, REACH + 1)]
    diffs = [taps[REACH - 1 + k] - taps[REACH - k] for k in range(1, REACH + 1)]
    branch = []
    for order in range(4):
        pairs = sums if order % 2 == 0 else diffs
        total = sum(int(KERNEL[order, k]) * pairs[k] for k in range(REACH))
        branch.append(fixed.rsat(total, 10, 14))
    h2 = fixed.rsat(branch[2] * 1024 + w * branch[3], 10, 14)
    h1 = fixed.rsat(branch[1] * 1024 + w * h2, 10, 14)
    return fixed.rsat(branch[0] * 1024 + w * h1, 10, 12)


def interpolate(stream, p, mu, offset=0):
    """Interpolants of one real stream at base samples ``p``.

    ``stream`` holds input samples from index ``offset`` on; samples before
    0 count as zero.
    """
    stream = fixed.as_int(stream)
    index = p - offset

    def take(shift):
        where = index + shift
        return np.where(where + offset < 0, 0, stream[np.maximum(where, 0)])

    return farrow([take(shift) for shift in range(1 - REACH, REACH + 1)], mu)


def bit_length(value):
    value = int(value)
    return (value if value >= 0 else -value - 1).bit_length()


def normalize(re, im, width=14):
    """Leading-one shift of a complex integer to ``width`` bits (arithmetic shift)."""
    shift = max(0, max(bit_length(re), bit_length(im)) - (width - 1))
    return int(re) >> shift, int(im) >> shift


def godard(x_re, x_im, y_re, y_im):
    """Godard sum G over bins 128..191 of both polarizations, exact (re, im)."""
    total_re = 0
    total_im = 0
    for re, im in ((x_re, x_im), (y_re, y_im)):
        re = fixed.as_int(re)
        im = fixed.as_int(im)
        a_re, a_im = re[TED_BINS], im[TED_BINS]
        b_re, b_im = re[TED_BINS - 64], im[TED_BINS - 64]
        total_re += int(np.sum(a_re * b_re + a_im * b_im))
        total_im += int(np.sum(a_im * b_re - a_re * b_im))
    return total_re, total_im


def cordic_delta(ax, ay, base=0):
    """Preset from the normalized average step (ax, ay) on top of ``base``, limited to ±8389."""
    if ax <= 0:
        return DELTA_MAX if ay >= 0 else -DELTA_MAX
    x, y, z = int(ax), int(ay), int(base)
    for step in range(10):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + int(CORDIC_T[step])
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - int(CORDIC_T[step])
    return max(-DELTA_MAX, min(DELTA_MAX, z))


def report_angle(fx, fy):
    """Angle of (fx, fy) in 2^-12 cycles, 0 to 4095, by a half turn and ten CORDIC iterations."""
    x, y, z = int(fx), int(fy), 0
    if x < 0:
        x, y, z = -x, -y, 2048
    for step in range(10):
        if y >= 0:
            x, y, z = x + (y >> step), y - (x >> step), z + int(REPORT_T[step])
        else:
            x, y, z = x - (y >> step), y + (x >> step), z - int(REPORT_T[step])
    return z % 4096


def wrap(value, width):
    """``value`` modulo 2^width, read as signed."""
    value = int(value) & ((1 << width) - 1)
    return value - (1 << width) if value >> (width - 1) else value


def clamp(value, limit):
    return max(-limit, min(limit, value))


DEFAULT_CFG = {"kp_wide": 8, "ki_wide": 13, "kp_narrow": 8, "ki_narrow": 15, "acq_log2": 5,
               "gear_blocks": 0}


class Tr:
    """Block-level rk_tr.

    Feed corrected samples with :meth:`push` (any number per call, the four
    real streams). :meth:`next_block` returns the next interpolant block
    when its samples are in (a dict with ``tag``, ``x_re x_im y_re y_im``
    of 160 interpolants, ``delta``, ``stuff``, ``slip``, ``restart`` and
    ``los``, the flag that :meth:`push_los` gave the group of the block's
    first base sample), or
    None. :meth:`feedback` takes the CD spectrum of a block (rk_cdc output)
    with the configuration and ``hold`` sampled with its beat 0 and runs the
    loop. Results take effect ``EP_TR`` blocks later.
    """

    def __init__(self, cfg=None):
        self.cfg = dict(DEFAULT_CFG)
        if cfg:
            self.cfg.update(cfg)
        self.reset()

    def reset(self):
        self.samples = [np.zeros(0, dtype=np.int64) for _ in range(4)]
        self.offset = 0
        self.block = 0
        self.base = 0
        self.phase = 0
        self.delta = 0
        self.queue = {}
        self.half_queue = {}
        self.search_queue = {}
        self.half = False
        self.search = False
        self.restart_next = False
        self.repeats = 0
        self._loop_reset(0)
        self.held = False
        self.group_los = []
        self.report_f = (0, 0)
        self.report_angle = 0
        self.report = 0

    def _loop_reset(self, start_tag, keep_integ=False):
        self.state = WAIT
        self.start_tag = start_tag & 0xFF
        self.acc = (0, 0)
        self.history = []
        if not keep_integ:
            self.integ = 0
        self.tracked = 0
        self._check_reset()

    def _check_reset(self):
        self.check_plus = 0
        self.check_minus = 0
        self.check_count = 0
        self.stepped = False
        self.check_wait = 0
        self.block_wait = 0
        self.repeat_tag = None

    def push(self, x_re, x_im, y_re, y_im):
        for index, values in enumerate((x_re, x_im, y_re, y_im)):
            self.samples[index] = np.concatenate([self.samples[index], fixed.as_int(values)])

    def push_los(self, flags):
        """Loss-of-signal flags of the next input groups, one per group of 160 samples."""
        self.group_los.extend(bool(f) for f in flags)

    def _block_los(self):
        # The flag of the group that holds the first base sample
        group = (BLOCK * self.block + self.base) // BLOCK
        return 0 <= group < len(self.group_los) and self.group_los[group]

    def available(self):
        return self.offset + self.samples[0].size

    def next_block(self):
        tag = self.block & 0xFF

        # Take this block's delta and half-symbol step from the queue
        if tag in self.queue:
            self.delta = self.queue.pop(tag)
            self.half = self.half_queue.pop(tag, False)
            self.search = self.search_queue.pop(tag, True)
        p, mu = positions(self.base, self.phase, self.delta, self.block)
        if p.max() + REACH >= self.available():
            return None

        out = {"tag": tag, "delta": self.delta, "restart": self.restart_next, "los": self._block_los(),
               "search": self.search}
        self.restart_next = False
        for name, stream in zip(("x_re", "x_im", "y_re", "y_im"), self.samples):
            out[name] = interpolate(stream, p, mu, self.offset)

        # Advance the NCO
        total = (self.base << FRAC_BITS) + self.phase + BLOCK * self.delta
        if self.half:
            total += HALF_STEP if self.delta >= 0 else -HALF_STEP
            self.half = False
        new_base = total >> FRAC_BITS
        move = new_base - self.base
        self.base, self.phase = new_base, total & ((1 << FRAC_BITS) - 1)
        out["stuff"] = move == 1
        out["slip"] = move == -1
        self.block += 1

        # Keep the samples that later blocks can still reach
        keep_from = BLOCK * self.block + self.base - REACH
        drop = keep_from - self.offset
        if drop > 0:
            self.samples = [s[drop:] for s in self.samples]
            self.offset += drop
        return out

    def backlog(self):
        """Written samples from the read position of the next block onward (full-width elastic stage)."""
        return self.available() - (BLOCK * self.block + self.base - (REACH - 1))

    def overflow(self, drop=2 * BLOCK):
        """Elastic overflow: skip ``drop`` samples, delta 0 from the next block, restart acquisition there."""
        self.base += drop
        self.queue = {}
        self.half_queue = {}
        self.search_queue = {}
        self.half = False
        self.search = False
        self.delta = 0
        self.restart_next = True
        self._loop_reset(self.block)

    def feedback(self, tag, x_re, x_im, y_re, y_im, hold=False, cfg=None):
        """Run the loop on the CD spectrum of block ``tag``; returns the queued (tag, delta) or None."""
        tag = int(tag) & 0xFF
        if cfg:
            self.cfg.update(cfg)
        cfg = self.cfg
        result = None

        # Count down the blocks after a half-symbol step, held ones included
        self.block_wait = self.check_wait
        self.check_wait = max(0, self.check_wait - 1)

        # Stop updates while held
        if hold:
            self.held = True
            self.repeat_tag = None
            return None

        # Filter and unwrap the phase of the Godard sum for the timing phase report
        g_re, g_im = godard(x_re, x_im, y_re, y_im)
        gn = normalize(g_re, g_im)
        f_re = wrap(self.report_f[0] + gn[0] - (self.report_f[0] >> REPORT_SHIFT), REPORT_WIDTH)
        f_im = wrap(self.report_f[1] + gn[1] - (self.report_f[1] >> REPORT_SHIFT), REPORT_WIDTH)
        self.report_f = (f_re, f_im)
        angle = report_angle(*normalize(f_re, f_im))
        self.report = wrap(self.report + wrap(angle - self.report_angle, 12), REPORT_WIDTH)
        self.report_angle = angle

        # Track resumes on its held state with a new window, and an unfinished acquisition starts again
        if self.held:
            self.held = False
            self.check_plus = 0
            self.check_minus = 0
            self.check_count = 0
            if self.state != TRACK:
                self._loop_reset((tag + EP_TR) & 0xFF, keep_integ=True)
                return self._queue(tag, self.integ >> 16, search=False)

        # Repeat the preset from the held integrator
        if self.state == TRACK and tag == self.repeat_tag:
            self.repeats += 1
            self._loop_reset((tag + EP_TR) & 0xFF, keep_integ=True)
            return self._queue(tag, self.integ >> 16, search=False)

        if self.state == WAIT and tag == self.start_tag:
            self.state = ACQUIRE
            self.acq_left = 1 << int(cfg["acq_log2"])
            self.acc = (0, 0)
            self.history = []
        elif self.state == ACQUIRE:
            # Accumulate the phase advance over four blocks
            if len(self.history) >= ACQ_LAG:
                p_re, p_im = self.history[-ACQ_LAG]
                self.acc = (self.acc[0] + gn[0] * p_re + gn[1] * p_im,
                            self.acc[1] + gn[1] * p_re - gn[0] * p_im)
            self.acq_left -= 1
            if self.acq_left == 0:
                ax, ay = normalize(*self.acc)
                preset = cordic_delta(ax, ay, self.integ >> 16)
                self.integ = preset << 16
                self.state = SETTLE
                self.track_tag = (tag + EP_TR) & 0xFF
                self.tracked = 0
                result = self._queue(tag, preset)
        elif self.state == SETTLE and tag == self.track_tag:
            self.state = TRACK
            self._check_reset()
        if self.state == TRACK:
            self.tracked += 1
            wide = self.tracked <= int(cfg["gear_blocks"])
            kp = int(cfg["kp_wide"] if wide else cfg["kp_narrow"])
            ki = int(cfg["ki_wide"] if wide else cfg["ki_narrow"])
            # Blocks measured before a step that act after it see G turned by half a turn
            err = -gn[1] if self.block_wait > EP_TR else gn[1]
            self.integ = clamp(self.integ + (err << (16 - ki)), DELTA_MAX << 16)
            prop = err << (19 - kp)
            result = self._queue(tag, clamp((self.integ + prop) >> 16, DELTA_MAX))
            self._check(tag, gn)
        self.history = (self.history + [gn])[-ACQ_LAG:]
        return result

    def _check(self, tag, gn):
        # Skip the blocks up to the first one measured after the loop acted on the step
        if self.block_wait:
            return

        # Sum 2 Re + Im and 2 Re - Im over the window
        self.check_plus += 2 * int(gn[0]) + int(gn[1])
        self.check_minus += 2 * int(gn[0]) - int(gn[1])
        self.check_count += 1
        if self.check_count < CHECK_BLOCKS:
            return

        # Within the pull-in time a window beyond 117 degrees steps once and then repeats the preset,
        # after it a window beyond 90 degrees repeats the preset
        late = self.tracked > int(self.cfg["gear_blocks"]) + PULL_BLOCKS
        negative = self.check_plus < 0 and self.check_minus < 0
        if late and self.check_plus + self.check_minus < 0:
            self.repeat_tag = (tag + REPEAT_LAG) & 0xFF
        elif negative and self.stepped:
            self.repeat_tag = (tag + REPEAT_LAG) & 0xFF
        elif negative:
            self.half_queue[(tag + EP_TR) & 0xFF] = True
            self.check_wait = STEP_WAIT
            self.stepped = True
        self.check_plus = 0
        self.check_minus = 0
        self.check_count = 0

    def _queue(self, tag, delta, search=True):
        # Blocks from a preset on carry the search flag, and a restart of acquisition clears it
        target = (tag + EP_TR) & 0xFF
        self.queue[target] = int(delta)
        self.search_queue[target] = search
        return target, int(delta)
