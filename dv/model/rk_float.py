"""Rockford-DSP floating-point model"""
from collections import deque

import numpy as np

import rk_ideal
from rk_model import cdc, chain, cpr, ctl, demap, fixed, frame, ingest, mimo, sync, tr, upd

# Values are kept in the LSB units of the bit-exact datapath, so that every threshold,
# ring radius and loop gain of the register file applies unchanged. Rounding and word
# widths are dropped. Limiters that the algorithms rely on (the sign reduction of
# the frame search, the clipped BPS distance, the NCO and step limits) are kept.

TWO_PI = 2 * np.pi


def shift_sum(scale):
    return sum(int(shift) for shift in fft_stage_shifts(scale))


def fft_stage_shifts(scale):
    return [(int(scale) >> (2 * stage)) & 3 for stage in range(4)]


def fwd256(samples, scale):
    return np.fft.fft(samples, axis=-1) / 2.0 ** shift_sum(scale)


def inv192(bins, scale):
    return np.fft.ifft(bins, axis=-1) * 192 / 2.0 ** shift_sum(scale)


# Interpolation kernel

KERNEL_REACH = 6
KERNEL_AMPLITUDES = (150, 200, 250, 300, 350, 400)
MU_STEPS = 1 << 10


def measure_kernel():
    """Farrow branches (4, taps) and first tap offset, measured from tr.interpolate.

    Every tap offset is driven by an impulse at every fractional position, for several
    amplitudes of both signs, and a cubic in mu is fitted per tap. The float kernel is
    therefore whatever kernel the bit-exact model has.
    """
    offsets = np.arange(-KERNEL_REACH, KERNEL_REACH + 1)
    mu = np.arange(MU_STEPS)
    centre = 4 * KERNEL_REACH
    response = np.zeros((offsets.size, MU_STEPS))
    count = 0
    for amplitude in KERNEL_AMPLITUDES:
        for sign in (1, -1):
            stream = np.zeros(8 * KERNEL_REACH, dtype=np.int64)
            stream[centre] = sign * amplitude
            for row, offset in enumerate(offsets):
                p = np.full(MU_STEPS, centre - offset, dtype=np.int64)
                response[row] += tr.interpolate(stream, p, mu) / (sign * amplitude)
            count += 1
    response /= count
    used = np.flatnonzero(np.abs(response).max(axis=1) > 1e-3)
    first, last = used[0], used[-1]
    branches = np.array([np.polyfit(mu / MU_STEPS, response[row], 3)[::-1] for row in range(first, last + 1)]).T
    return branches, int(offsets[first])


KERNEL, KERNEL_FIRST = measure_kernel()


def interpolate(stream, p, mu, offset=0):
    """Float Farrow interpolants of one complex stream at base samples p and fractions mu."""
    taps = KERNEL.shape[1]
    index = p[:, None] + KERNEL_FIRST + np.arange(taps)[None, :] - offset
    values = np.where(index + offset < 0, 0.0, stream[np.clip(index, 0, stream.size - 1)])
    powers = mu[:, None] ** np.arange(4)[None, :]
    weights = powers @ KERNEL
    return np.sum(values * weights, axis=-1)


# Front end


class Ingest:
    """rk_ingest in float: deskew by whole samples, DC removal, Gram-Schmidt and gain loops."""

    def __init__(self, cfg):
        self.cfg = dict(cfg)
        self.exact = ingest.Ingest(cfg)
        self.dc = {lane: 0.0 for lane in ingest.LANES}
        self.rho = {"x": 0.0, "y": 0.0}
        self.gain = {lane: float(ingest.GAIN_RESET) for lane in ingest.LANES}
        self.sums = []
        self.history = {lane: np.zeros(ingest.HISTORY) for lane in ingest.LANES}

    def process(self, xi, xq, yi, yq):
        cfg = self.cfg
        codes = {"xi": xi, "xq": xq, "yi": yi, "yq": yq}

        # Take clip and loss-of-signal figures from the codes, which are exact anyway
        status = self.exact.process(xi, xq, yi, yq)

        # Update the loops from the sums of 32 groups ago
        if len(self.sums) >= ingest.EP_GROUPS:
            old = self.sums[-ingest.EP_GROUPS]
            for lane in ingest.LANES:
                self.dc[lane] += old["dc"][lane] / 2.0 ** cfg["dc_shift"]
                self.gain[lane] = max(0.0, self.gain[lane] + old["gain"][lane] / 2.0 ** cfg["gain_shift"])
            for pol in ("x", "y"):
                self.rho[pol] += old["iq"][pol] / 2.0 ** cfg["iq_shift"]

        # Deskew and correct
        out = {}
        sums = {"dc": {}, "iq": {}, "gain": {}}
        skewed = {}
        for index, lane in enumerate(ingest.LANES):
            delay = 8 + min(max(int(cfg["deskew_int"][index]), -8), 8)
            fraction = int(cfg["deskew_frac"][index])
            stream = np.concatenate([self.history[lane], np.asarray(codes[lane], dtype=float)])
            start = ingest.HISTORY - delay
            a = stream[start:start + ingest.GROUP]
            b = stream[start - 1:start - 1 + ingest.GROUP]
            skewed[lane] = 16 * a + fraction * (b - a)
            self.history[lane] = stream[-ingest.HISTORY:]
        for pol in ("x", "y"):
            lane_i, lane_q = pol + "i", pol + "q"
            d_i = skewed[lane_i] - self.dc[lane_i] / 256.0
            d_q = skewed[lane_q] - self.dc[lane_q] / 256.0
            q_q = d_q - d_i * self.rho[pol] / 256.0 / 4096.0
            y_i = d_i * self.gain[lane_i] / 2048.0 / 4096.0
            y_q = q_q * self.gain[lane_q] / 2048.0 / 4096.0
            out[pol] = y_i + 1j * y_q
            sums["dc"][lane_i] = np.sum(d_i)
            sums["dc"][lane_q] = np.sum(d_q)
            sums["iq"][pol] = np.sum(y_i * y_q)
            sums["gain"][lane_i] = ingest.GAIN_TARGET - np.sum(y_i * y_i)
            sums["gain"][lane_q] = ingest.GAIN_TARGET - np.sum(y_q * y_q)
        self.sums = (self.sums + [sums])[-ingest.EP_GROUPS:]
        out["los_status"] = status["los_status"]
        out["group_los"] = status["group_los"]
        return out


# Timing recovery

def normalize(value):
    """Leading-one shift of a complex value to 14 bits, as tr.normalize without the floor."""
    largest = max(abs(value.real), abs(value.imag))
    if largest < 2.0 ** 13:
        return complex(value)
    return value / 2.0 ** (int(np.floor(np.log2(largest))) - 12)


CORDIC_GAIN = tr.CORDIC_T[0] / np.arctan(1.0)
IDEAL_REACH = 32


class Tr:
    """rk_tr in float: Farrow interpolator, NCO, feed-forward preset, PI loop and half-symbol step."""

    def __init__(self, cfg, ideal=None):
        self.cfg = dict(tr.DEFAULT_CFG)
        self.cfg.update(cfg)
        self.ideal = ideal
        self.samples = [np.zeros(0, dtype=complex), np.zeros(0, dtype=complex)]
        self.offset = 0
        self.block = 0
        self.base = 0
        self.phase = 0.0
        self.delta = 0.0
        self.queue = {}
        self.half_queue = {}
        self.search_queue = {}
        self.search = False
        self.half = False
        self.held = False
        self.group_los = []
        self.repeats = 0
        self._loop_reset(0)

    def _loop_reset(self, start_tag, keep_integ=False):
        self.state = tr.WAIT
        self.start_tag = start_tag & 0xFF
        self.acc = 0j
        self.history = []
        if not keep_integ:
            self.integ = 0.0
        self.tracked = 0
        self._check_reset()

    def _check_reset(self):
        self.check_plus = 0.0
        self.check_minus = 0.0
        self.check_count = 0
        self.stepped = False
        self.check_wait = 0
        self.block_wait = 0
        self.repeat_tag = None

    def push(self, x, y, los=False):
        self.samples = [np.concatenate([self.samples[0], x]), np.concatenate([self.samples[1], y])]
        self.group_los.append(bool(los))

    def next_block(self):
        if self.ideal is not None:
            return self._ideal_block()
        tag = self.block & 0xFF
        if tag in self.queue:
            self.delta = self.queue.pop(tag)
            self.half = self.half_queue.pop(tag, False)
            self.search = self.search_queue.pop(tag, True)

        # Place the 160 interpolants of the block
        q = self.phase + np.arange(tr.BLOCK) * self.delta / 2.0 ** tr.FRAC_BITS
        whole = np.floor(q).astype(np.int64)
        p = tr.BLOCK * self.block + self.base + np.arange(tr.BLOCK) + whole
        mu = q - whole
        if p.max() + tr.REACH >= self.offset + self.samples[0].size:
            return None
        # Flag the block with the group of its first base sample
        group = (tr.BLOCK * self.block + self.base) // tr.BLOCK
        los = 0 <= group < len(self.group_los) and self.group_los[group]
        out = {"tag": tag, "delta": self.delta, "los": los, "search": self.search,
               "x": interpolate(self.samples[0], p, mu, self.offset),
               "y": interpolate(self.samples[1], p, mu, self.offset)}

        # Advance the NCO
        total = self.base + self.phase + tr.BLOCK * self.delta / 2.0 ** tr.FRAC_BITS
        if self.half:
            total += (tr.HALF_STEP if self.delta >= 0 else -tr.HALF_STEP) / 2.0 ** tr.FRAC_BITS
            self.half = False
        new_base = int(np.floor(total))
        move = new_base - self.base
        self.base, self.phase = new_base, total - new_base
        out["stuff"] = move == 1
        out["slip"] = move == -1
        self.block += 1

        # Drop samples that no later block reaches
        drop = tr.BLOCK * self.block + self.base + KERNEL_FIRST - 1 - self.offset
        if drop > 0:
            self.samples = [s[drop:] for s in self.samples]
            self.offset += drop
        return out

    def _ideal_block(self):
        # Place the interpolants at the known symbol times with a long windowed sinc
        start, ratio = self.ideal
        first = start + tr.BLOCK * self.block * ratio - self.offset
        if first + tr.BLOCK * ratio + IDEAL_REACH >= self.samples[0].size:
            return None
        out = {"tag": self.block & 0xFF, "delta": 0.0, "los": False, "search": True, "stuff": False, "slip": False,
               "x": rk_ideal.resample(self.samples[0], first, ratio, tr.BLOCK, taps=IDEAL_REACH),
               "y": rk_ideal.resample(self.samples[1], first, ratio, tr.BLOCK, taps=IDEAL_REACH)}
        self.block += 1

        # Keep the samples that the next block reaches
        drop = int(np.floor(first + tr.BLOCK * ratio)) - IDEAL_REACH - 1
        if drop > 0:
            self.samples = [s[drop:] for s in self.samples]
            self.offset += drop
        return out

    def feedback(self, tag, x, y, hold=False):
        cfg = self.cfg
        if self.ideal is not None:
            return

        # Count down the blocks after a half-symbol step, held ones included
        self.block_wait = self.check_wait
        self.check_wait = max(0, self.check_wait - 1)

        if hold:
            self.held = True
            self.repeat_tag = None
            return
        if self.held:
            self.held = False
            self.check_plus = 0.0
            self.check_minus = 0.0
            self.check_count = 0
            if self.state != tr.TRACK:
                self._loop_reset((tag + tr.EP_TR) & 0xFF, keep_integ=True)
                self._queue(tag, self.integ / 2.0 ** 16, search=False)
                return

        # Repeat the preset from the held integrator when the loop did not pull in
        if self.state == tr.TRACK and tag == self.repeat_tag:
            self.repeats += 1
            self._loop_reset((tag + tr.EP_TR) & 0xFF, keep_integ=True)
            self._queue(tag, self.integ / 2.0 ** 16, search=False)
            return

        # Sum the Godard products over bins 128 to 191 and their partners 64 below
        bins = tr.TED_BINS
        godard = np.sum(x[bins] * np.conj(x[bins - 64])) + np.sum(y[bins] * np.conj(y[bins - 64]))
        gn = normalize(godard)

        if self.state == tr.WAIT and tag == self.start_tag:
            self.state = tr.ACQUIRE
            self.acq_left = 1 << int(cfg["acq_log2"])
            self.acc = 0j
            self.history = []
        elif self.state == tr.ACQUIRE:
            if len(self.history) >= tr.ACQ_LAG:
                self.acc += gn * np.conj(self.history[-tr.ACQ_LAG])
            self.acq_left -= 1
            if self.acq_left == 0:
                average = normalize(self.acc)
                if average.real <= 0:
                    preset = tr.DELTA_MAX if average.imag >= 0 else -tr.DELTA_MAX
                else:
                    angle = CORDIC_GAIN * np.arctan2(average.imag, average.real)
                    preset = float(np.clip(self.integ / 2.0 ** 16 + angle, -tr.DELTA_MAX, tr.DELTA_MAX))
                self.integ = preset * 2.0 ** 16
                self.state = tr.SETTLE
                self.track_tag = (tag + tr.EP_TR) & 0xFF
                self.tracked = 0
                self._queue(tag, preset)
        elif self.state == tr.SETTLE and tag == self.track_tag:
            self.state = tr.TRACK
            self._check_reset()
        if self.state == tr.TRACK:
            self.tracked += 1
            wide = self.tracked <= int(cfg["gear_blocks"])
            kp = int(cfg["kp_wide"] if wide else cfg["kp_narrow"])
            ki = int(cfg["ki_wide"] if wide else cfg["ki_narrow"])
            # Blocks measured before a step that act after it see G turned by half a turn
            error = -gn.imag if self.block_wait > tr.EP_TR else gn.imag
            limit = tr.DELTA_MAX * 2.0 ** 16
            self.integ = float(np.clip(self.integ + error * 2.0 ** (16 - ki), -limit, limit))
            proportional = error * 2.0 ** (19 - kp)
            self._queue(tag, float(np.clip((self.integ + proportional) / 2.0 ** 16, -tr.DELTA_MAX, tr.DELTA_MAX)))
            self._check(tag, gn)
        self.history = (self.history + [gn])[-tr.ACQ_LAG:]

    def _check(self, tag, gn):
        # Step or repeat the preset on a window far from lock
        if self.block_wait:
            return
        self.check_plus += 2 * gn.real + gn.imag
        self.check_minus += 2 * gn.real - gn.imag
        self.check_count += 1
        if self.check_count < tr.CHECK_BLOCKS:
            return
        late = self.tracked > int(self.cfg["gear_blocks"]) + tr.PULL_BLOCKS
        negative = self.check_plus < 0 and self.check_minus < 0
        if late and self.check_plus + self.check_minus < 0:
            self.repeat_tag = (tag + tr.REPEAT_LAG) & 0xFF
        elif negative and self.stepped:
            self.repeat_tag = (tag + tr.REPEAT_LAG) & 0xFF
        elif negative:
            self.half_queue[(tag + tr.EP_TR) & 0xFF] = True
            self.check_wait = tr.STEP_WAIT
            self.stepped = True
        self.check_plus = 0.0
        self.check_minus = 0.0
        self.check_count = 0

    def _queue(self, tag, delta, search=True):
        self.queue[(tag + tr.EP_TR) & 0xFF] = delta
        self.search_queue[(tag + tr.EP_TR) & 0xFF] = search


# CD filter, equalizer and tracker

TRK_ONE = float(mimo.TRK_ONE)


def cd_spectrum(old, new, table, scale):
    """Overlap-save window of 96 old and 160 new interpolants, forward transform and CD table."""
    return fwd256(np.concatenate([old[-cdc.OLD:], new]), scale) * table


def equalize(x, y, weights, scale):
    """Butterfly with weights (4, 256) in LSBs of 4096, fold 256 onto 192, inverse and keep 120."""
    w = weights / 4096.0
    kept = slice(mimo.KEEP_FIRST, mimo.KEEP_FIRST + mimo.SYMBOLS)
    out = []
    for u in (w[mimo.XX] * x + w[mimo.XY] * y, w[mimo.YX] * x + w[mimo.YY] * y):
        folded = np.concatenate([u[0:64], u[64:128] + u[128:192], u[192:256]])
        out.append(inv192(folded, scale)[kept])
    return out


def blind_error(z, qam16, radius=False):
    if radius and qam16:
        d = lock_error(z, qam16)
    else:
        d = (np.abs(z) ** 2 - (mimo.RADIUS_16QAM if qam16 else mimo.RADIUS_QPSK)) / 256.0
    return d, z * d / 1024.0


def lock_error(z, qam16):
    if not qam16:
        return blind_error(z, qam16)[0]
    power = np.abs(z) ** 2
    ring = np.where(power < mimo.RING_EDGES[0], mimo.RING_16QAM[0],
                    np.where(power < mimo.RING_EDGES[1], mimo.RING_16QAM[1], mimo.RING_16QAM[2]))
    return (power - ring) / 256.0


def rotation_skew(ex, ey, zx, zy):
    """Skew-Hermitian part (C - C^H) / 2 of the correlation C = sum e z^H, as a 2 x 2 matrix."""
    correlation = np.array([[np.sum(ex * np.conj(zx)), np.sum(ex * np.conj(zy))],
                            [np.sum(ey * np.conj(zx)), np.sum(ey * np.conj(zy))]])
    return (correlation - correlation.conj().T) / 2


def rotation_gradient(ex, ey, zx, zy, r):
    """16QAM tracker gradient (C - C^H) R / 2 with C the sum of e z^H, entries xx xy yx yy."""
    return (rotation_skew(ex, ey, zx, zy) @ (r.reshape(2, 2) / 4096.0)).ravel()


# Tracker loops, the second-order loop as built and the first-order loop for studies
SECOND_ORDER_LOOP = {"rate_shift": 8, "leak_to": "polar", "leak": 8}
FIRST_ORDER_LOOP = {}


# Tracker preset at a training-derived swap: inverse of the training matrix, rate and stored updates
PRESET_INVERSES = ("exact", "scaled", "power", "hermitian")
PRESET_DEFAULT = {"inverse": "power", "rate": "turned", "slots": "dropped", "back": 0, "rate_back": 0}
PRESET_BUILT = dict(PRESET_DEFAULT, back=mimo.PRESET_BACK, rate_back=mimo.PRESET_RATE_BACK)


def preset_inverse(matrix, kind):
    """Inverse of a 2x2 tracker matrix: exact, M^H / |det M|, M^H over half its power, or M^H alone.

    The last three are exact for a multiple of a unitary matrix. Half the power needs no square root.
    """
    if kind == "exact":
        return np.linalg.inv(matrix)
    if kind == "scaled":
        return matrix.conj().T / abs(np.linalg.det(matrix))
    if kind == "power":
        return matrix.conj().T / (np.sum(np.abs(matrix) ** 2) / 2)
    return matrix.conj().T


class Mimo:
    """rk_mimo in float: butterfly, fold, inverse, discard and the per-block tracker.

    ``loop`` selects the tracker loop for studies. None is the second-order loop as built
    (``SECOND_ORDER_LOOP``), and an empty dict (``FIRST_ORDER_LOOP``) is the first-order loop. With
    ``rate_shift`` the loop is second order. A rate term takes every unfrozen update scaled by 2^-rate_shift
    and is added to each later update. In QPSK the rate is a matrix step that takes the leak as well, unless
    ``rate_input`` is "gradient". In 16QAM it is a skew matrix that is added to the skew part of the block
    before the product with R. ``leak`` replaces the leak shift of 12, ``leak_to`` "polar" pulls the matrix
    toward the nearest unitary matrix, by (A A^H - I) A / 2, instead of identity, and ``handover`` folds the
    tracker matrix into the weights at every swap.

    ``preset`` selects the tracker at a training-derived swap. None sets it to identity. Otherwise
    ``capture`` keeps the matrix M of the training block, and the swap sets the matrix
    to A(swap) M(training)^-1, with the inverse taken as ``inverse`` names it (PRESET_INVERSES). ``rate`` "kept"
    leaves the rate as it stands and "turned" multiplies a QPSK rate by the same inverse. ``slots``
    "dropped" discards the stored updates and "turned" multiplies them by the inverse. ``back`` takes the
    matrix that was applied that many blocks before the swap in place of A(swap), and ``rate_back`` the
    rate after the update of the block that many blocks before. The default is the built preset
    (PRESET_BUILT), and a dict names the changes to the study base PRESET_DEFAULT.
    """

    def __init__(self, qam16, scale, loop=None, preset="built"):
        self.shadow = np.zeros((4, mimo.BINS), dtype=complex)
        self.active = np.zeros((4, mimo.BINS), dtype=complex)
        self.loop = dict(SECOND_ORDER_LOOP if loop is None else loop)
        if preset == "built":
            self.preset = dict(PRESET_BUILT)
        else:
            self.preset = None if preset is None else dict(PRESET_DEFAULT, **preset)
        self.reset(qam16, scale)

    def reset(self, qam16, scale):
        self.override = True
        self.qam16 = bool(qam16)
        self.scale = scale
        self.swaps = fixed.TagQueue()
        self.exchanges = fixed.TagQueue()
        self.acc = np.array([TRK_ONE, 0, 0, TRK_ONE], dtype=complex)
        self.slots = np.zeros((mimo.EP_TRK, 4), dtype=complex)
        self.rate = np.zeros(4, dtype=complex)
        self.history = np.zeros((256, 4), dtype=complex)
        self.rate_history = np.zeros((256, 4), dtype=complex)
        self.captured = None
        self.response = None
        self.powers = []
        self.blocks = 0
        self.eq_lock = False

    def read_active(self):
        if self.override:
            weights = np.zeros((4, mimo.BINS), dtype=complex)
            weights[mimo.XX] = mimo.ONE
            weights[mimo.YY] = mimo.ONE
            return weights
        return self.active.copy()

    def swap(self, tag, train=False):
        self.swaps.add(tag, "train" if train else True)

    def capture(self, training_tag, response=None):
        """Keep the matrix applied to the training block, which must lie within the last 256 blocks.

        ``response`` is the blind response G at the training (2x2, which output carries which sequence and
        its phase). The preset then turns in the frame of the new weights, G_s^-1 M(s) M(r)^-1 G, where G_s
        is G with the rows of every later row exchange traded.
        """
        self.captured = self.history[int(training_tag) & 0xFF].copy()
        self.response = None if response is None else [np.array(response), np.array(response)]

    def _preset(self, tag, freeze):
        """Turn the tracker by the inverse of its matrix at the training block."""
        training = self.captured.reshape(2, 2) / TRK_ONE
        self.captured = None
        inverse = preset_inverse(training, self.preset["inverse"])
        slot = tag % mimo.EP_TRK
        current = self.acc + (0 if freeze else self.slots[slot])
        if self.preset["back"]:
            current = self.history[(tag - self.preset["back"]) & 0xFF]
        left, right = np.eye(2), np.eye(2)
        framed = self.response is not None
        if framed:
            left, right = np.linalg.inv(self.response[0]), self.response[1]
            self.response = None
        self.acc = (left @ current.reshape(2, 2) @ inverse @ right).ravel()
        if self.preset["slots"] == "turned":
            self.slots = (self.slots.reshape(-1, 2, 2) @ inverse).reshape(-1, 4)
            self.slots[slot] = 0
        else:
            self.slots[...] = 0
        if self.preset["rate"] == "turned" and not self.qam16:
            rate = self.rate
            if self.preset["rate_back"]:
                rate = self.rate_history[(tag - self.preset["rate_back"]) & 0xFF]
            self.rate = (left @ rate.reshape(2, 2) @ inverse @ right).ravel()
        elif self.qam16 and framed:
            # Move the skew rate into the frame of the new outputs, where it acts from the left
            self.rate = (left @ self.rate.reshape(2, 2) @ np.linalg.inv(left)).ravel()

    def fold(self):
        """Move the tracker matrix into the active weights and divide it out of the tracker."""
        matrix = (self.acc / TRK_ONE).reshape(2, 2)
        weights = self.active.reshape(2, 2, mimo.BINS)
        self.active[...] = np.einsum("rk,kcb->rcb", matrix, weights).reshape(4, mimo.BINS)
        self.acc = np.array([TRK_ONE, 0, 0, TRK_ONE], dtype=complex)
        self.slots = (self.slots.reshape(-1, 2, 2) @ np.linalg.inv(matrix)).reshape(-1, 4)
        if not self.qam16:
            self.rate = (self.rate.reshape(2, 2) @ np.linalg.inv(matrix)).ravel()

    def exchange(self, tag):
        self.exchanges.add(tag, True)

    def process(self, tag, x, y, freeze, trk_shift, eq_lock_thresh):
        swap_value = self.swaps.take(tag)
        if swap_value is not None:
            self.active[...] = self.shadow
            self.override = False
            if swap_value is True and self.loop.get("handover"):
                self.fold()
        exchange = self.exchanges.take(tag) is not None
        preset = False
        if swap_value == "train":
            if self.preset is not None and self.captured is not None:
                self._preset(tag, freeze)
                preset = True
            else:
                self.acc = np.array([TRK_ONE, 0, 0, TRK_ONE], dtype=complex)
                self.slots[...] = 0
            exchange = False

        if exchange:
            if self.response is not None:
                self.response[0] = self.response[0][::-1]
            rows = [mimo.YX, mimo.YY, mimo.XX, mimo.XY]
            self.acc = self.acc[rows]
            self.slots = self.slots[:, rows]
            self.rate = self.rate[rows] if not self.qam16 else self.rate[[mimo.YY, mimo.YX, mimo.XY, mimo.XX]]

        tx, ty = equalize(x, y, self.read_active(), self.scale)

        # Apply the tracker with the update due at this block
        slot = tag % mimo.EP_TRK
        if not freeze and not preset:
            self.acc = self.acc + self.slots[slot]
        self.history[tag] = self.acc
        r = self.acc / 64.0
        zx = (r[mimo.XX] * tx + r[mimo.XY] * ty) / 4096.0
        zy = (r[mimo.YX] * tx + r[mimo.YY] * ty) / 4096.0

        # Store the update for the block 16 later
        dx, ex = blind_error(zx, self.qam16)
        dy, ey = blind_error(zy, self.qam16)
        identity = np.array([TRK_ONE, 0, 0, TRK_ONE])
        scale = 2.0 ** (int(trk_shift) + 10)
        if self.loop.get("leak_to") == "polar":
            matrix = self.acc.reshape(2, 2) / TRK_ONE
            hermitian = (matrix @ matrix.conj().T - np.eye(2)) / 2
            leak = -(hermitian @ matrix).ravel() * TRK_ONE / 2.0 ** self.loop.get("leak", 12)
        else:
            leak = -(self.acc - identity) / 2.0 ** self.loop.get("leak", 12)
        rate_step = 2.0 ** -self.loop["rate_shift"] if "rate_shift" in self.loop and not freeze else 0.0
        if self.qam16:
            skew = -rotation_skew(ex, ey, zx, zy).ravel() / scale
            self.rate = self.rate + rate_step * skew
            step = (skew + self.rate).reshape(2, 2) @ (r.reshape(2, 2) / 4096.0)
            self.slots[slot] = step.ravel() + leak
        else:
            gradient = np.array([np.sum(ex * np.conj(tx)), np.sum(ex * np.conj(ty)),
                                 np.sum(ey * np.conj(tx)), np.sum(ey * np.conj(ty))])
            step = -gradient / scale
            taken = step if self.loop.get("rate_input") == "gradient" else step + leak
            self.rate = self.rate + rate_step * taken
            self.slots[slot] = step + leak + self.rate
        self.rate_history[tag] = self.rate

        # Judge the lock window
        d = np.concatenate([lock_error(zx, self.qam16), lock_error(zy, self.qam16)])
        self.powers = (self.powers + [np.sum((d / 16.0) ** 2) / 256.0])[-mimo.LOCK_BLOCKS:]
        self.blocks += 1
        total = sum(self.powers)
        if self.blocks < mimo.LOCK_BLOCKS:
            self.eq_lock = False
        elif total < mimo.LOCK_BLOCKS * eq_lock_thresh:
            self.eq_lock = True
        elif total >= 2 * mimo.LOCK_BLOCKS * eq_lock_thresh:
            self.eq_lock = False
        return {"t": (tx, ty), "z": (zx, zy), "r": r, "eq_lock": self.eq_lock}


# Frequency-domain update

# Gain of the decision error against the carrier-corrected error, close to the gain of the
# constant-modulus error on a common gain error (about 5 for QPSK)
DECISION_GAIN = 4.0

# Update lock windows: tags per window, pilot bit errors per polarization, and the ratio of
# symbol energy to decision error power that a window must exceed
UPDATE_LOCK_BLOCKS = 64
UPDATE_LOCK_ERRORS = 8
UPDATE_LOCK_RATIO = {False: 2, True: 8}
UPDATE_LOCK_ENERGY = {False: 2 * frame.LEVEL ** 2, True: 655360}
ERRORS = ("blind", "route", "decision", "locked", "power", "corrected", "normalized")

# Step normalization of the study: the bin power is averaged over 16 snapshots, and the
# scale of a bin is limited to 8 times that of the mean power
POWER_AVERAGE = 1.0 / 16
SCALE_LIMIT = 8.0


def known_frame(pol):
    re, im, _ = frame.frame_symbols(pol)
    return re + 1j * im


KNOWN = {pol: known_frame(pol) for pol in ("x", "y")}


def decide(c, qam16):
    """Nearest symbol of the mode, per dimension: +-572 for QPSK, +-256 and +-768 for 16QAM."""
    def one(part):
        if not qam16:
            return np.where(part < 0, -frame.LEVEL, frame.LEVEL)
        return np.where(part < -512, -768, np.where(part < 0, -256, np.where(part < 512, 256, 768)))

    return one(c.real) + 1j * one(c.imag)


def reference_symbols(c, pol, tag, frame_info, qam16):
    """Known symbol under frame lock, the decision elsewhere, and the mask of known symbols."""
    known = cpr.known_symbols(tag, *frame_info)
    reference = np.where(known, decide(c, False), decide(c, qam16))
    if frame_info[0]:
        _, index = frame.frame_position(tag, frame_info[2], frame_info[1])
        reference = np.where(known, KNOWN[pol][index], reference)
    return reference, known


def decision_error(z, c, reference):
    """Error of the carrier-corrected symbol c against its reference, turned back to the tracker output z."""
    safe = np.where(c == 0, 1.0, c)
    turn = np.where(c == 0, 1.0, z / safe)
    return DECISION_GAIN * (c - reference) * turn


def snapshot_gradient(x, y, zx, zy, r, qam16, errors=None, bin_scale=None, radius=False):
    """Projected gradient (4, 256) of one snapshot, as upd.snapshot_gradient in float.

    ``errors`` replaces the blind error at the tracker output when given, as (ex, ey), and
    ``bin_scale`` (256) weights the gradient of every bin ahead of the constraint.
    """
    # Halve the 16QAM error as rk_upd does, with the step shift one less to match
    halve = 2.0 if qam16 else 1.0
    if errors is None:
        errors = (blind_error(zx, qam16, radius)[1], blind_error(zy, qam16, radius)[1])
    ex = errors[0] / halve
    ey = errors[1] / halve
    xx, xy, yx, yy = mimo.XX, mimo.XY, mimo.YX, mimo.YY
    back_x = np.conj(r[xx]) * ex + np.conj(r[yx]) * ey
    back_y = np.conj(r[xy]) * ex + np.conj(r[yy]) * ey
    spectra = []
    for back in (back_x, back_y):
        frame_values = np.zeros(mimo.INV_BINS, dtype=complex)
        frame_values[upd.KEEP_FIRST:upd.KEEP_FIRST + mimo.SYMBOLS] = np.conj(back) / 4096.0
        spectra.append(inv192(frame_values, upd.ERROR_SCALE))
    m = upd.error_bin()
    inputs = (x, y)
    h = np.empty((4, mimo.BINS), dtype=complex)
    for entry, (row, col) in enumerate(upd.ENTRY_ROWS):
        h[entry] = spectra[row][m] * inputs[col] / 512.0
    if bin_scale is not None:
        h = h * bin_scale
    taps = fwd256(h, upd.TAP_SCALE)
    kept = np.zeros_like(taps)
    kept[:, upd.SPAN_LAGS] = np.conj(taps[:, upd.SPAN_LAGS])
    return fwd256(kept, upd.SPAN_SCALE)


class UpdateLock:
    """Lock of the update, judged on rk_cpr's stream ahead of its delay line over windows of 64 tags.

    A window locks when every block holds confirmed frame lock, each polarization has at most 8 pilot bit errors
    and the decision error power of both polarizations lies below the symbol energy by the ratio of the
    mode (2 for QPSK, 8 for 16QAM).
    """

    def __init__(self, pilots=True):
        self.pilots = pilots
        self.lock = False
        self.held = False
        self.errors = [0, 0]
        self.power = 0.0
        self.count = 0
        self.ratios = []
        self.results = [False] * 4

    def block(self, core, qam16):
        tag = core["tag"]
        frame_info = (core["frame_lock"], core["frame_sym"], core["frame_ref_tag"])
        confirmed = bool(core.get("frame_conf", frame_info[0]))
        if tag % UPDATE_LOCK_BLOCKS == 0:
            self.held = confirmed
            self.errors = [0, 0]
            self.power = 0.0
            self.count = 0
        else:
            self.held = self.held and confirmed

        # Count pilot bit errors and the decision error power
        block, _ = frame.frame_position(tag, frame_info[2], frame_info[1])
        for number, pol in enumerate(("x", "y")):
            reference, _ = reference_symbols(core[pol], pol, tag, frame_info, qam16)
            self.power += np.sum(np.abs(core[pol] - reference) ** 2)
            self.count += reference.size
            if frame_info[0] and block >= frame.FIRST_PILOT_BLOCK and frame_info[1] < cpr.SYMBOLS:
                pilot = KNOWN[pol][block * cpr.SYMBOLS]
                seen = core[pol][frame_info[1]]
                wrong = ((seen.real < 0) != (pilot.real < 0), (seen.imag < 0) != (pilot.imag < 0))
                self.errors[number] += sum(int(value) for value in wrong)

        # Decide at the end of the window
        if tag % UPDATE_LOCK_BLOCKS == UPDATE_LOCK_BLOCKS - 1:
            energy = UPDATE_LOCK_ENERGY[bool(qam16)] * self.count
            self.ratios.append((10 * np.log10(energy / max(self.power, 1e-9)), self.held, max(self.errors)))
            quiet = self.power * UPDATE_LOCK_RATIO[bool(qam16)] < energy
            clean = max(self.errors) <= UPDATE_LOCK_ERRORS or not self.pilots
            self.lock = self.held and clean and quiet
            self.results[(int(tag) >> 6) & 3] = self.lock
        return self.lock



class Upd:
    """rk_upd in float: one snapshot in eight, shadow write and swap request.

    ``err_mode`` is the code of ``UPD_CFG.ERR_MODE``. Code 1 takes the radius of the nearest 16QAM
    ring in place of the constant modulus, code 2 the decision-directed error, and every other code
    the constant-modulus error.

    With ``error`` = "blind" every snapshot takes the blind error of its mode at the tracker output,
    as the RTL builds it. "route" is the rule of the specification: a snapshot whose block holds
    frame lock waits for rk_cpr's block of the same tag and takes effect ``upd.EP_UPD_CARRIER`` blocks
    after it. Its known symbols take the error against the training or pilot, and the other symbols
    take the decision error in mode 2 while the last complete window of ``UpdateLock`` before the
    snapshot was locked, and the blind error of the mode otherwise. A snapshot without frame lock
    takes the blind error at the tracker output, and none is taken within ``upd.ROUTE_GAP`` blocks
    after a snapshot that waited for rk_cpr.

    The other errors are study variants in which every snapshot waits for rk_cpr at the effect point
    of ``upd.WRITE_AFTER``. With "decision" known symbols take the error against the training or
    pilot while frame lock is held, and the other symbols take the decision error under the update
    lock. "locked" takes the known symbols only under that lock as well, "power" judges the lock
    without the pilot bit errors, "corrected" judges it on the blocks that leave the delay line, and
    "normalized" adds to "decision" a step that every bin divides by its own input power.
    """

    def __init__(self, error="blind", err_mode=0):
        if error not in ERRORS:
            raise ValueError(f"unknown update error {error}")
        self.error = error
        self.err_mode = int(err_mode)
        self.pending = []
        self.waiting = {}
        self.update_lock = UpdateLock(pilots=error != "power")
        self.counts = {"blind": 0, "decision": 0, "known": 0, "carrier": 0, "skipped": 0}
        self.power = None
        self.qam16 = False
        self.last_carrier = None

    def radius(self, qam16):
        return bool(qam16) and self.err_mode == upd.ERR_RADIUS

    def frame(self, tag, frame_lock):
        """Give the route rule the frame lock that rk_cpr takes with beat 0 of the block of ``tag``."""
        if self.error != "route":
            return
        snapshot = self.waiting.get(tag)
        if snapshot is None:
            return
        if frame_lock:
            snapshot["update"]["write_after"] = upd.WRITE_AFTER_CARRIER
            snapshot["update"]["swap_after"] = upd.SWAP_REQ_AFTER_CARRIER
            self.last_carrier = tag
            self.counts["carrier"] += 1
            return
        del self.waiting[tag]
        if self.last_carrier is not None and (tag - self.last_carrier) % 256 <= upd.ROUTE_GAP:
            self.pending.remove(snapshot["update"])
            self.counts["skipped"] += 1
            return
        self.last_carrier = None
        snapshot["update"]["p"] = snapshot_gradient(snapshot["x"], snapshot["y"], snapshot["zx"], snapshot["zy"],
                                                    snapshot["r"], snapshot["qam16"],
                                                    radius=self.radius(snapshot["qam16"]))

    def carrier(self, core, corrected=None):
        """Take rk_cpr's block ahead of its delay line and finish the snapshot of the same tag.

        ``corrected`` is the block that leaves the delay line in the same call, on which the variant
        "corrected" judges the update lock.
        """
        if self.error == "corrected" and corrected is not None:
            self.update_lock.block(corrected, self.qam16)
        if core is None or self.error == "blind":
            return
        snapshot = self.waiting.get(core["tag"])
        if snapshot is not None and "write_after" not in snapshot["update"] and self.error == "route":
            snapshot = None
        if snapshot is not None:
            del self.waiting[core["tag"]]
        decided = self.update_lock.lock
        if self.error != "corrected":
            self.update_lock.block(core, self.qam16)
        if snapshot is None:
            return
        if self.error == "route":
            # The route rule takes the window that holds tag s - 80, which has ended 17 or more blocks before
            decided = self.update_lock.results[((int(core["tag"]) - upd.LOCK_DELAY) & 0xFF) >> 6]
            decided = decided and self.err_mode == upd.ERR_DECISION
        frame_info = (core["frame_lock"], core["frame_sym"], core["frame_ref_tag"])
        errors = []
        for pol, z in (("x", snapshot["zx"]), ("y", snapshot["zy"])):
            reference, known = reference_symbols(core[pol], pol, core["tag"], frame_info, snapshot["qam16"])
            error = decision_error(z, core[pol], reference)
            use = (known & (decided or self.error != "locked")) | decided
            errors.append(np.where(use, error, blind_error(z, snapshot["qam16"], self.radius(snapshot["qam16"]))[1]))
        self.counts["decision" if decided else "blind"] += 1
        self.counts["known"] += int(bool(frame_info[0]))
        snapshot["update"]["p"] = snapshot_gradient(snapshot["x"], snapshot["y"], snapshot["zx"], snapshot["zy"],
                                                    snapshot["r"], snapshot["qam16"], errors, snapshot["scale"])

    def _scale(self, x, y):
        if self.error != "normalized":
            return None
        power = (np.abs(x) ** 2 + np.abs(y) ** 2) / 2
        self.power = power if self.power is None else self.power + POWER_AVERAGE * (power - self.power)
        mean = np.mean(self.power)
        return np.minimum(mean / np.maximum(self.power, 1e-9), SCALE_LIMIT)

    def process(self, tag, x, y, zx, zy, r, freeze, qam16, mu_shift, active, snapshot=True, hold=False):
        """One block. ``snapshot`` low skips the snapshot of this block and ``hold`` drops an update whose
        write falls on it, as the H path asks ahead of a training-derived swap."""
        out = {"write": None, "swap_req": False}
        self.qam16 = bool(qam16)
        for update in list(self.pending):
            if tag == (update["tag"] + update.get("write_after", upd.WRITE_AFTER)) & 0xFF:
                if freeze or hold or update["p"] is None:
                    self.pending.remove(update)
                    continue
                out["write"] = active() - update["p"] / 2.0 ** update["mu"]
                update["written"] = True
            elif tag == (update["tag"] + update.get("swap_after", upd.SWAP_REQ_AFTER)) & 0xFF:
                self.pending.remove(update)
                if update.get("written") and not freeze:
                    out["swap_req"] = True
        if tag % upd.SNAPSHOT_EVERY == 0 and not freeze and snapshot:
            update = {"tag": tag, "p": None, "mu": upd.step_shift(mu_shift, qam16)}
            if self.error == "blind":
                update["p"] = snapshot_gradient(x, y, zx, zy, r, qam16, radius=self.radius(qam16))
            else:
                self.waiting[tag] = {"x": x, "y": y, "zx": zx, "zy": zy, "r": r, "qam16": qam16,
                                     "update": update, "scale": self._scale(x, y)}
            self.pending.append(update)
        return out


# Frame search and frequency

DIFF = {pol: sync.DIFF[pol][0] + 1j * sync.DIFF[pol][1] for pol in ("x", "y")}
DIFF_PEAK = {pol: sync.DIFF_PEAK[pol][0] + 1j * sync.DIFF_PEAK[pol][1] for pol in ("x", "y")}
REFS = {pol: sync.REFS[pol][0] + 1j * sync.REFS[pol][1] for pol in ("x", "y")}
ANGLE_UNIT = 2.0 ** sync.ANGLE_W / TWO_PI


def signs(value):
    """Unit signs per dimension, negative where the part is below zero."""
    return (1 - 2 * (value.real < 0)) + 1j * (1 - 2 * (value.imag < 0))


def angle(value):
    return np.angle(value) * ANGLE_UNIT


class Sync:
    """rk_sync in float: sign correlation, two-detection lock, coarse and fine words."""

    def __init__(self, thresh, miss_limit):
        self.thresh = thresh
        self.miss_limit = miss_limit
        self.prev = {"x": 0j, "y": 0j}
        self.q_hist = {pol: np.zeros(sync.TRAIN - 2, dtype=complex) for pol in ("x", "y", "sum")}
        self.r_hist = {pol: [] for pol in ("x", "y")}
        self.state = sync.SEARCH
        self.x_tag = 0
        self.x_idx = 0
        self.misses = 0
        self.pending = []
        self.exchange_tag = None
        self.frame_lock = False
        self.frame_conf = False
        self.decisions = []
        self.word_end = None
        self.measure_end = None
        self.frame_sym = 0
        self.frame_ref_tag = 0
        self.freq_word = 0.0
        self.fine_sum = 0j
        self.fine_count = 0
        self.fine_prev = None

    def _search(self, data):
        corr = {}
        total = 0j
        for out in ("x", "y"):
            a = data[out] / 128.0
            product = a * np.conj(np.concatenate([[self.prev[out]], a[:-1]]))
            total = total + product
            self.prev[out] = a[-1]
            stream = np.concatenate([self.q_hist[out], signs(product)])
            self.q_hist[out] = stream[-(sync.TRAIN - 2):]
            windows = np.lib.stride_tricks.sliding_window_view(stream, sync.TRAIN - 1)
            for seq in ("x", "y"):
                c = windows @ np.conj(DIFF[seq][1:])
                corr[out + seq] = np.maximum(np.abs(c.real), np.abs(c.imag))
            self.r_hist[out] = (self.r_hist[out] + [data[out] / 16.0])[-3:]

        # Detect on the product summed over both outputs
        stream = np.concatenate([self.q_hist["sum"], signs(total)])
        self.q_hist["sum"] = stream[-(sync.TRAIN - 2):]
        windows = np.lib.stride_tricks.sliding_window_view(stream, sync.TRAIN - 1)
        c = windows @ np.conj(DIFF["x"][1:] + DIFF["y"][1:])
        hits = np.flatnonzero(4 * np.maximum(np.abs(c.real), np.abs(c.imag)) >= self.thresh)
        if hits.size == 0:
            return None, False
        index = int(hits[0])
        return index, bool(corr["xy"][index] + corr["yx"][index] > corr["xx"][index] + corr["yy"][index])

    def _peak(self, index, crossed=False):
        start = index + 1
        total = 0j
        for out, pol in (("x", "y"), ("y", "x")) if crossed else (("x", "x"), ("y", "y")):
            r = np.concatenate(self.r_hist[out])
            u = r[start + sync.PEAK_LAG:start + sync.TRAIN] * np.conj(r[start:start + sync.TRAIN - sync.PEAK_LAG])
            total += np.sum(u * np.conj(DIFF_PEAK[pol][sync.PEAK_LAG:]))
        return total

    @staticmethod
    def _position(tag, index):
        if index < sync.SYMBOLS - 1:
            return index + 1, (tag - 2) & 0xFF
        return 0, (tag - 1) & 0xFF

    def _fine(self, tag, data):
        if not self.frame_conf:
            self.fine_prev = None
            return None
        block = (tag - self.frame_ref_tag) % sync.FRAME_BLOCKS
        zs = {pol: data[pol][self.frame_sym] * np.conj(REFS[pol][block]) / 16.0 for pol in ("x", "y")}
        if block == 0:
            self.fine_sum = 0j
            self.fine_count = 0
        elif self.fine_prev is not None and self.fine_prev[0] == block - 1:
            self.fine_sum += sum(zs[pol] * np.conj(self.fine_prev[1][pol]) for pol in ("x", "y"))
            self.fine_count += 1
        self.fine_prev = (block, zs)
        if block == sync.FRAME_BLOCKS - 1 and self.fine_count == sync.FRAME_BLOCKS - 1:
            phase = angle(self.fine_sum)
            cycles = np.floor((120 * self.freq_word - 32 * phase) / 2.0 ** 23 + 0.5)
            self.freq_word = (cycles * 2.0 ** 23 + 32 * phase) / 120.0
            return self.freq_word, (tag + sync.FREQ_BLOCKS) & 0xFF
        return None

    def process(self, tag, x, y, restart, hold, thresh, miss_limit):
        self.thresh, self.miss_limit = thresh, miss_limit
        apply_tag = (tag + sync.APPLY_BLOCKS + 1) & 0xFF
        held = restart or hold
        for entry in list(self.pending):
            if entry[0] == tag:
                lock, conf, sym, ref = entry[1]
                self.frame_lock, self.frame_conf = lock, conf
                if lock:
                    self.frame_sym, self.frame_ref_tag = sym, ref
                self.pending.remove(entry)
        out = {"frame_lock": self.frame_lock, "frame_conf": self.frame_conf, "frame_sym": self.frame_sym,
               "frame_ref_tag": self.frame_ref_tag, "exchange": None}
        data = {"x": x, "y": y}
        freq = None if held else self._fine(tag, data)
        if held:
            self.fine_prev = None
        index, crossed = self._search(data)
        if self.exchange_tag == tag:
            self.exchange_tag = None
        if self.measure_end == tag:
            self.measure_end = None
        word_end = self.word_end
        opened = len(self.decisions) <= 1

        def decide(lock, conf=False):
            position = self._position(tag, index) if lock else (None, None)
            self.pending.append((apply_tag, (lock, conf) + tuple(position)))
            self.decisions.append(tag)

        def take_first():
            nonlocal freq
            if self.measure_end is None:
                self.measure_end = (tag + sync.MEASURE_GAP) & 0xFF
                if word_end is None:
                    self.word_end = (tag + sync.FIRST_FREQ_BLOCKS) & 0xFF
                    self.freq_word = 32 * angle(self._peak(index, crossed)) / sync.PEAK_LAG
                    freq = (self.freq_word, self.word_end)
            self.state = sync.CONFIRM
            self.x_tag = (tag + sync.FRAME_BLOCKS) & 0xFF
            self.x_idx = index
            decide(True)

        # Accept the confirming training one symbol either side of the expected position
        near = False
        if self.state == sync.CONFIRM and index is not None and not crossed:
            offset = ((tag - self.x_tag + 1) & 0xFF) * sync.SYMBOLS + index - self.x_idx - sync.SYMBOLS
            near = abs(offset) <= 1
        deadline = (self.x_tag + (1 if self.x_idx == sync.SYMBOLS - 1 else 0)) & 0xFF

        # Exchange the tracker rows on a crossed first detection, so that the confirming training arrives matched
        first = (index is not None and self.state != sync.LOCK and not near and opened and not held
                 and (not crossed or self.exchange_tag is None))
        if crossed and first:
            out["exchange"] = (tag + sync.EXCHANGE_BLOCKS) & 0xFF
            self.exchange_tag = out["exchange"]
        elif crossed:
            index = None

        # Step the lock state machine
        match = tag == self.x_tag and index is not None and index == self.x_idx and not crossed
        if held:
            if self.state == sync.LOCK:
                self.word_end = (tag + sync.WORD_GUARD) & 0xFF
            if self.state != sync.SEARCH:
                decide(False)
            self.state = sync.SEARCH
            self.misses = 0
        elif self.state == sync.SEARCH:
            if first:
                take_first()
        elif self.state == sync.CONFIRM:
            if near:
                self.state = sync.LOCK
                self.misses = 0
                self.x_tag = (tag + sync.FRAME_BLOCKS) & 0xFF
                self.x_idx = index
                decide(True, True)
                if match:
                    self.freq_word = 32 * angle(self._peak(index)) / sync.PEAK_LAG
                    freq = (self.freq_word, (tag + sync.FREQ_BLOCKS) & 0xFF)
            elif first:
                take_first()
            elif tag == deadline:
                decide(False)
                self.state = sync.SEARCH
        elif tag == self.x_tag:
            self.x_tag = (self.x_tag + sync.FRAME_BLOCKS) & 0xFF
            if match:
                self.misses = 0
            else:
                self.misses += 1
                if self.misses >= max(1, self.miss_limit):
                    self.state = sync.SEARCH
                    self.misses = 0
                    self.word_end = (tag + sync.WORD_GUARD) & 0xFF
                    decide(False)
        self.decisions = [d for d in self.decisions if ((tag - d) & 0xFF) < sync.DECISION_GAP]
        if word_end == tag and self.word_end == word_end:
            self.word_end = None
        out["freq"] = freq
        return out


# Carrier recovery

COARSE_PHASES = np.exp(-1j * TWO_PI * (np.arange(cpr.COARSE) - 8) / 64)
FINE_PHASES = np.exp(-1j * TWO_PI * (np.arange(cpr.FINE) - 4) / 512)


def bps_distance(v, qam16):
    """The BPS metric without its flooring: per-dimension distance over 4, limited to 31."""
    def one(part):
        a = np.abs(part)
        qam = np.where(a < 128, np.abs(a - 64), np.abs(a - 192))
        return np.minimum(np.where(qam16, qam, np.abs(a - 143)) / 4.0, 31.0)

    return (one(v.real) ** 2 + one(v.imag) ** 2) / 8.0


def bps_estimate(r, qam16, pad, centre_fine=False):
    """Phase estimates in 2^-9 cycles on the 16 + 8 test phases, as cpr.estimate in float.

    With centre_fine set, every symbol of a fine window is turned by the coarse winner of the
    window's centre instead of its own.
    """
    u = r / 4.0
    mode = np.broadcast_to(np.asarray(qam16, dtype=bool), u.shape)
    v = u[None, :] * COARSE_PHASES[:, None]
    coarse_metric = np.where(pad[None, :], 0.0, bps_distance(v, mode[None, :]))
    best_c = np.argmin(cpr.window_sum(coarse_metric), axis=0)
    centre = np.arange(best_c.size) + cpr.HALF
    if centre_fine:
        return 8 * best_c[cpr.HALF:-cpr.HALF] + centre_fine_search(v, mode, best_c) - 68
    uc = v[best_c, centre]
    g = uc[None, :] * FINE_PHASES[:, None]
    best_f = np.argmin(cpr.window_sum(bps_distance(g, mode[None, cpr.HALF:-cpr.HALF])), axis=0)
    return 8 * best_c[cpr.HALF:-cpr.HALF] + best_f - 68


def centre_fine_search(v, mode, best_c):
    """Fine winners with the whole window turned by the coarse winner of its centre symbol."""
    span = 2 * cpr.HALF + 1
    windows = np.lib.stride_tricks.sliding_window_view(v, span, axis=1)[:, cpr.HALF:]
    count = best_c.size - 2 * cpr.HALF
    turned = windows[best_c[cpr.HALF:-cpr.HALF], np.arange(count)]
    modes = np.lib.stride_tricks.sliding_window_view(mode, span)[cpr.HALF:cpr.HALF + count]
    g = turned[None, :, :] * FINE_PHASES[:, None, None]
    return np.argmin(bps_distance(g, modes[None, :, :]).sum(axis=-1), axis=0)


class CprPolarization:
    def __init__(self):
        self.tail = np.zeros(cpr.REACH, dtype=complex)
        self.tail_mode = np.zeros(cpr.REACH, dtype=bool)
        self.tail_pad = np.ones(cpr.REACH, dtype=bool)
        self.p_last = 0
        self.k_last = 0
        self.offset = 0
        self.pending = None
        self.decided = 0
        self.group_sum = 0j
        self.group_count = 0
        self.group_valid = False
        self.window = []
        self.starts = []
        self.true_offset = 0


class Cpr:
    """rk_cpr in float: derotation, BPS over 33 symbols, prefix unwrap and pilot slip correction.

    process returns the block cpr.DELAY_BLOCKS + 1 blocks back, and core holds the block that
    left the unwrap in the same call, as in cpr.Cpr.
    """

    def __init__(self, qam16, slip_blocks_log2, centre_fine=False):
        self.qam16 = bool(qam16)
        self.slip_blocks_log2 = slip_blocks_log2
        self.centre_fine = centre_fine
        self.derotated = None
        self.word = 0.0
        self.base = 0.0
        self.freq_pending = None
        self.pol = {"x": CprPolarization(), "y": CprPolarization()}
        self.held = None
        self.line = []
        self.core = None

    def set_freq(self, word, tag):
        self.freq_pending = (word, tag)

    def process(self, tag, x, y, frame_lock, frame_sym, frame_ref_tag, frame_conf=None):
        if self.freq_pending is not None and tag == self.freq_pending[1]:
            self.word = self.freq_pending[0]
            self.freq_pending = None
        theta = self.base + np.arange(cpr.SYMBOLS) * self.word
        self.base = (self.base + cpr.SYMBOLS * self.word) % 2.0 ** cpr.PHASE_W
        turn = np.exp(-1j * TWO_PI * theta / 2.0 ** cpr.PHASE_W)
        block = {"tag": tag, "frame": (bool(frame_lock), int(frame_sym), int(frame_ref_tag) & 0xFF),
                 "conf": bool(frame_lock if frame_conf is None else frame_conf),
                 "x": x * turn, "y": y * turn}
        block["mode"] = self.qam16 & ~cpr.known_symbols(tag, *block["frame"])
        self.derotated = block
        self.core = None
        if self.held is not None:
            self.core = self._finish(self.held, block)
            self.line.append(self.core)
        self.held = block

        # Correct the block leaving the delay line
        if len(self.line) <= cpr.DELAY_BLOCKS:
            return None
        return self._correct(self.line.pop(0))

    def _correct(self, core):
        out = dict(core)
        for name, state in self.pol.items():
            if state.starts and state.starts[0][0] == core["tag"]:
                state.true_offset = state.starts.pop(0)[1]
            out[name] = core[name] * (-1j) ** ((state.true_offset - core["offset_" + name]) % 4)
        return out

    def _finish(self, block, following):
        tag = block["tag"]
        lock, frame_sym, ref_tag = block["frame"]
        out = {"tag": tag, "frame_lock": lock, "frame_conf": block["conf"], "frame_sym": frame_sym,
               "frame_ref_tag": ref_tag}
        for name, state in self.pol.items():
            r = block[name]
            stretch = np.concatenate([state.tail, r, following[name][:cpr.REACH]])
            modes = np.concatenate([state.tail_mode, block["mode"], following["mode"][:cpr.REACH]])
            pad = np.concatenate([state.tail_pad, np.zeros(cpr.SYMBOLS + cpr.REACH, dtype=bool)])
            p = bps_estimate(stretch, modes, pad, self.centre_fine)
            state.tail = r[-cpr.REACH:]
            state.tail_mode = block["mode"][-cpr.REACH:]
            state.tail_pad = np.zeros(cpr.REACH, dtype=bool)
            if state.pending is not None and state.pending[0] == tag:
                state.offset = state.pending[1]
                state.pending = None

            # Unwrap and correct
            delta = np.diff(np.concatenate([[state.p_last], p]))
            step = np.where(delta < -64, 1, np.where(delta > 64, -1, 0))
            k = (state.k_last + np.cumsum(step)) % 4
            state.p_last, state.k_last = int(p[-1]), int(k[-1])
            q = (k + state.offset) % 4
            symbols = r * np.exp(-1j * TWO_PI * p / 512) * (-1j) ** q
            out[name] = symbols
            out["offset_" + name] = state.offset
            out["slip_" + name] = self._slip(state, name, tag, block["conf"], frame_sym, ref_tag, symbols)
        return out

    def _slip(self, state, name, tag, lock, frame_sym, ref_tag, symbols):
        if not lock:
            state.group_valid = False
            state.window = [(0, 0, False)] + state.window[:cpr.LOCATE_BLOCKS - 1]
            return 0
        size = 1 << min(max(int(self.slip_blocks_log2), 1), 3)
        block = (tag - ref_tag) % sync.FRAME_BLOCKS

        # Strip the reference, turn by the slips decided but not yet applied, and keep the gain
        z = symbols[frame_sym] * np.conj(REFS[name][block]) * (-1j) ** ((state.decided - state.offset) % 4)
        state.window = [(z.real - z.imag, z.real + z.imag, True)] + state.window[:cpr.LOCATE_BLOCKS - 1]

        # Sum the group and decide
        if block % size == 0:
            state.group_sum = 0j
            state.group_count = 0
            state.group_valid = True
        state.group_sum += z
        state.group_count += 1
        if block % size != size - 1 or not state.group_valid or state.group_count != size:
            return 0
        slip = cpr.slip_quadrant(state.group_sum.real, state.group_sum.imag)
        if slip:
            state.decided = (state.decided + slip) % 4
            state.pending = ((tag + cpr.EP_SLIP) & 0xFF, state.decided)
            age = cpr.locate(state.window, slip)
            state.starts.append(((tag - age) & 0xFF, state.decided))
            state.window = [(0, 0, False)]
        return slip


class GodardLock:
    """Equalizer lock from the spread of the output power about the Godard radius, over windows of 32 tags at
    rk_cpr's output."""

    def __init__(self):
        self.sums = np.zeros(2)
        self.lock = False

    def block(self, block):
        tag = int(block["tag"])
        if tag % ctl.EQ_WINDOW_BLOCKS == 0:
            self.sums[:] = 0.0
        for index, pol in enumerate(("x", "y")):
            self.sums[index] += output_spread(block[pol])
        if tag % ctl.EQ_WINDOW_BLOCKS == ctl.EQ_WINDOW_BLOCKS - 1:
            self.lock = ctl.eq_lock_step(self.lock, self.sums)
        return self.lock


def output_spread(symbols):
    """Sum of the squared distances of the output power from the Godard radius, saturated as the monitor does,
    in the units of ctl.output_spread."""
    unit = float(1 << (2 * ctl.EQ_SHIFT))
    distance = np.clip(np.abs(symbols) ** 2 / unit - ctl.EQ_RADIUS, ctl.EQ_DISTANCE_MIN, ctl.EQ_DISTANCE_MAX)
    return float(np.sum(distance ** 2))


def llr(symbols, noise_scale, qam16):
    """Max-log LLRs (..., 4) without rounding or saturation, in the units of demap.llr."""
    scale = noise_scale if qam16 else 572 * noise_scale / 256.0
    out = np.zeros(symbols.shape + (4,))
    for column, part in enumerate((symbols.real, symbols.imag)):
        if qam16:
            sign = np.where(part > 512, 2 * part - 512, np.where(part < -512, 2 * part + 512, part))
            out[..., column + 2] = (512 - np.abs(part)) * scale / 32768.0
        else:
            sign = part
        out[..., column] = sign * scale / 32768.0
    return out


def register_word(word):
    """Frequency word as the FREQ register holds it, rounded half up and saturated to 21 bits."""
    limit = 2 ** (sync.FREQ_W - 1)
    return int(np.clip(np.floor(word + 0.5), -limit, limit - 1))


class Chain:
    """Whole receiver in float, block by block, with the schedule of chain.Chain.

    Takes the ADC codes of the four lanes and the CD table (re, im in LSBs of 4096) and
    returns per-block records: ``llr`` (dicts with ``llr_x``, ``llr_y``, ``sof``, ``sof_pos``),
    ``status`` (frame and equalizer lock, slips) and, when ``record`` names it, ``mimo`` (tracker
    outputs). Tagged commands and the H path are not
    modelled: the table is in use from block 0 and adaptation is blind, unless ``cfg`` names another
    error of ``Upd`` in ``upd_error``.

    The keyword options replace a stage by a genie or a variant for loss studies, and their
    defaults are the design. ``loop`` selects a tracker loop of ``Mimo``. ``ideal_timing`` (start,
    ratio) places interpolant n at input sample start + n * ratio. ``spectrum_genie(tag, x, y)``
    returns the equalizer input in place of the CD spectra. ``hold_tracker`` and ``hold_update``
    keep the tracker matrix and the weights at identity. ``carrier_word`` fixes the frequency word
    from block 0. ``centre_fine`` selects the fine phase search around the coarse winner of the
    centre symbol. The records ``carrier`` (derotated input of the carrier recovery) and ``cpr``
    (corrected symbols) are kept on request.

    ``firmware(chain, tag, status)`` is called after every block and can stand in for firmware. It can
    read ``freq_register`` (the ``FREQ`` word as the register gives it) and load a CD table for a swap on
    a later tag with ``swap_cd``. Without it the table of block 0 stays in use, as in the design runs.
    """

    def __init__(self, cd_table, cfg=None, loop=None, ideal_timing=None, spectrum_genie=None,
                 hold_tracker=False, hold_update=False, carrier_word=None, centre_fine=False, firmware=None):
        self.cfg = dict(chain.DEFAULT_CFG)
        if cfg:
            self.cfg.update(cfg)
        cfg = self.cfg
        self.table = (np.asarray(cd_table[0]) + 1j * np.asarray(cd_table[1])) / 4096.0
        self.ingest = Ingest(chain.ingest_cfg(cfg))
        self.tr = Tr(chain.tr_cfg(cfg), ideal=ideal_timing)
        self.mimo = Mimo(cfg["mode_qam16"], cfg["fft_scale_mimo_inv"], loop)
        self.upd = Upd(self.cfg.get("upd_error", "blind"), self.cfg["upd_cfg_err_mode"])
        self.sync = Sync(cfg["sync_cfg_thresh"], cfg["sync_cfg_miss_limit"])
        self.cpr = Cpr(cfg["mode_qam16"], cfg["cpr_cfg_slip_blocks_log2"], centre_fine)
        self.previous = None
        self.power_lock = GodardLock()
        self.waiting_status = deque()
        self.spectrum_genie = spectrum_genie
        self.hold_tracker = hold_tracker
        self.hold_update = hold_update
        self.carrier_word = carrier_word
        if carrier_word is not None:
            self.cpr.word = float(carrier_word)
        self.firmware = firmware
        self.cd_swaps = fixed.TagQueue()
        self.freq_register = 0

    def swap_cd(self, cd_table, tag):
        """Load a CD table (re, im in LSBs of 4096) into the other bank and swap to it at the block of tag."""
        self.cd_swaps.add(tag, (np.asarray(cd_table[0]) + 1j * np.asarray(cd_table[1])) / 4096.0)

    def _block(self, block, records):
        cfg = self.cfg
        tag = block["tag"]
        qam16 = bool(cfg["mode_qam16"])
        los = block["los"]
        status = {"tag": tag, "stuff_event": block["stuff"], "tr_slip_event": block["slip"], "los": los}

        # Overlap-save window, forward transform and CD coefficients
        swapped = self.cd_swaps.take(tag)
        if swapped is not None:
            self.table = swapped
            status["cd_swap"] = True
        spectra = []
        for pol in ("x", "y"):
            old = np.zeros(cdc.OLD, dtype=complex) if self.previous is None else self.previous[pol]
            spectra.append(cd_spectrum(old, block[pol], self.table, cfg["fft_scale_cd_fwd"]))
        self.previous = {"x": block["x"], "y": block["y"]}
        x, y = spectra
        self.tr.feedback(tag, x, y, hold=los)

        # Equalize, track and adapt
        if self.spectrum_genie is not None:
            x, y = self.spectrum_genie(tag, x, y)
        freeze = bool(cfg["ctrl_upd_freeze"]) or los
        eq = self.mimo.process(tag, x, y, freeze or self.hold_tracker, cfg["upd_cfg_trk_shift"],
                               cfg["upd_cfg_eq_lock_thresh"])
        status["mimo_eq_lock"] = eq["eq_lock"]
        status["eq_lock"] = ctl.select_eq_lock(qam16, self.power_lock.lock, eq["eq_lock"])
        zx, zy = eq["z"]
        if "mimo" in records:
            records["mimo"].append({"x": zx, "y": zy, "r": eq["r"], "t": eq["t"]})
        adapt = self.upd.process(tag, x, y, zx, zy, eq["r"], freeze or self.hold_update, qam16,
                                 cfg["upd_cfg_mu_shift"], self.mimo.read_active)
        if adapt["write"] is not None:
            self.mimo.shadow[...] = adapt["write"]
        if adapt["swap_req"] and not self.mimo.swaps.pending():
            self.mimo.swap((tag + 1) & 0xFF)

        # Find the frame, derotate and demap
        found = self.sync.process(tag, zx, zy, restart=False, hold=los or not block["search"],
                                  thresh=cfg["sync_cfg_thresh"], miss_limit=cfg["sync_cfg_miss_limit"])
        status["frame_lock"] = found["frame_lock"]
        status["frame_conf"] = found["frame_conf"]
        self.upd.frame(tag, found["frame_conf"])
        if found["freq"] is not None:
            self.freq_register = register_word(found["freq"][0])
        if found["freq"] is not None and self.carrier_word is None:
            self.cpr.set_freq(*found["freq"])
        if found["exchange"] is not None:
            self.mimo.exchange(found["exchange"])
        corrected = self.cpr.process(tag, zx, zy, found["frame_lock"], found["frame_sym"], found["frame_ref_tag"],
                                     frame_conf=found["frame_conf"])
        if "carrier" in records:
            records["carrier"].append({"x": self.cpr.derotated["x"], "y": self.cpr.derotated["y"]})
        records["status"].append(status)
        self.waiting_status.append(status)
        if self.firmware is not None:
            self.firmware(self, tag, status)
        core = self.cpr.core
        self.upd.carrier(core, corrected)
        if core is not None:
            records["status"][-2]["cycle_slip"] = int(core["slip_x"] != 0) + int(core["slip_y"] != 0)
        if corrected is None:
            return
        if "cpr" in records:
            records["cpr"].append({"x": corrected["x"], "y": corrected["y"]})

        # Judge the equalizer lock on the corrected block, as rk_ctl's monitor does
        power_lock = self.power_lock.block(corrected)
        judged = self.waiting_status.popleft()
        judged["eq_lock"] = ctl.select_eq_lock(qam16, power_lock, judged["mimo_eq_lock"])
        for waiting in self.waiting_status:
            waiting["eq_lock"] = ctl.select_eq_lock(qam16, power_lock, waiting["mimo_eq_lock"])
        sof, position = demap.block_sof(corrected["tag"], corrected["frame_lock"], corrected["frame_sym"],
                                        corrected["frame_ref_tag"])
        records["llr"].append({"tag": corrected["tag"], "sof": sof, "sof_pos": position, "qam16": qam16,
                               "llr_x": llr(corrected["x"], cfg["noise_scale_value"], qam16),
                               "llr_y": llr(corrected["y"], cfg["noise_scale_value"], qam16)})

    def run(self, xi, xq, yi, yq, record=("llr", "status")):
        lanes = [np.asarray(v) for v in (xi, xq, yi, yq)]
        records = {name: [] for name in set(record) | {"llr", "status"}}
        for start in range(0, lanes[0].size - ingest.GROUP + 1, ingest.GROUP):
            group = self.ingest.process(*(lane[start:start + ingest.GROUP] for lane in lanes))
            self.tr.push(group["x"], group["y"], group["group_los"])
            while True:
                block = self.tr.next_block()
                if block is None:
                    break
                self._block(block, records)
        return records
