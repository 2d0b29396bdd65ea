"""Adaptation engine model (rk_upd)"""

import numpy as np

from . import cpr, fft, fixed, frame, hest, mimo, sync

SNAPSHOT_EVERY = 8
KEEP_FIRST = mimo.KEEP_FIRST
WRITE_AFTER = 112
SWAP_REQ_AFTER = 119
EP_UPD = 120
WRITE_AFTER_CARRIER = 160
SWAP_REQ_AFTER_CARRIER = 167
EP_UPD_CARRIER = 168
ROUTE_GAP = EP_UPD_CARRIER - EP_UPD
LOCK_DELAY = 80
HEST_LOCK_DELAY = 160
HEST_RECORD_DELAY = 48
HEST_EQ_FROM = 64
HEST_RECORD_SLOTS = 64
HEST_CONF_FROM = 224
ERROR_SCALE = 0x44
TAP_SCALE = 0x5A
SPAN_SCALE = 0x00
SPAN_LAGS = np.r_[0:7, 250:256]
RING_SLOTS = 64
ENTRY_ROWS = ((0, 0), (0, 1), (1, 0), (1, 1))

# Codes of UPD_CFG.ERR_MODE, every other code acts as constant-modulus
ERR_CONST = 0
ERR_RADIUS = 1
ERR_DECISION = 2


def sync_word(peak):
    """Coarse word of a detection peak, as rk_sync forms it at lock."""
    return sync.coarse_word(*peak)


def neg14(value):
    """sat_14(-v), so -8192 becomes 8191."""
    return fixed.sat(-fixed.as_int(value), 14)


def back_error(ex_re, ex_im, ey_re, ey_im, r_re, r_im):
    """Error at the tracker input, R^H e, as exact sums (a_x, b_x, a_y, b_y)."""
    r_re = fixed.as_int(r_re)
    r_im = fixed.as_int(r_im)
    xx, xy, yx, yy = mimo.XX, mimo.XY, mimo.YX, mimo.YY
    a_x = r_re[xx] * ex_re + r_im[xx] * ex_im + r_re[yx] * ey_re + r_im[yx] * ey_im
    b_x = r_re[xx] * ex_im - r_im[xx] * ex_re + r_re[yx] * ey_im - r_im[yx] * ey_re
    a_y = r_re[xy] * ex_re + r_im[xy] * ex_im + r_re[yy] * ey_re + r_im[yy] * ey_im
    b_y = r_re[xy] * ex_im - r_im[xy] * ex_re + r_re[yy] * ey_im - r_im[yy] * ey_re
    return a_x, b_x, a_y, b_y


def radius_mode(err_mode, qam16):
    """True when a snapshot takes the radius-directed error, which differs from constant-modulus in 16QAM only."""
    return bool(qam16) and int(err_mode) == ERR_RADIUS


def blind_error(z_re, z_im, qam16, radius=False):
    """Blind error (e_re, e_im) of rk_upd: the tracker's in QPSK, rounded one bit further in 16QAM.

    With ``radius`` (16QAM only) the radius is that of the nearest ring.
    """
    if radius and qam16:
        z_re = fixed.as_int(z_re)
        z_im = fixed.as_int(z_im)
        d = mimo.lock_error(z_re, z_im, True)
    else:
        d, _, _ = mimo.blind_error(z_re, z_im, qam16)
    shift = 11 if qam16 else 10
    return (fixed.rsat(fixed.as_int(z_re) * d, shift, 14), fixed.rsat(fixed.as_int(z_im) * d, shift, 14))


# Levels of the decision codes, and the gain of the error against the corrected symbol
LEVELS = {False: np.array([-frame.LEVEL, 0, 0, frame.LEVEL]), True: np.array([-768, -256, 256, 768])}
CARRIER_GAIN = {False: 4, True: 2}
KNOWN = {pol: frame.frame_symbols(pol)[:2] for pol in ("x", "y")}


def carrier_reference(c_re, c_im, pol, tag, frame_lock, frame_sym, frame_ref_tag, qam16):
    """Reference (r_re, r_im) and known mask of one polarization of rk_cpr's block ahead of the line.

    Known symbols take the training or pilot symbol, and every other symbol the level of its decision.
    """
    r_re = LEVELS[bool(qam16)][cpr.decide(c_re, qam16)]
    r_im = LEVELS[bool(qam16)][cpr.decide(c_im, qam16)]
    known = cpr.known_symbols(tag, frame_lock, frame_sym, frame_ref_tag)
    if frame_lock:
        _, index = frame.frame_position(tag, frame_ref_tag, frame_sym)
        r_re = np.where(known, KNOWN[pol][0][index], r_re)
        r_im = np.where(known, KNOWN[pol][1][index], r_im)
    return r_re, r_im, known


def turn_back(u_re, u_im, phi):
    """Turn the error by the phase ``phi`` (2^-16 cycles) that rk_cpr removed from the symbol."""
    a = ((fixed.as_int(phi) + 32) >> 6) & 1023
    quarter = a >> 8
    c = cpr.ROT_C[a & 255]
    s = cpr.ROT_S[a & 255]
    v_re = fixed.as_int(u_re)
    v_im = fixed.as_int(u_im)
    for turn in range(1, 4):
        turned = quarter >= turn
        v_re, v_im = np.where(turned, neg14(v_im), v_re), np.where(turned, v_re, v_im)
    return fixed.rsat(v_re * c - v_im * s, 12, 14), fixed.rsat(v_re * s + v_im * c, 12, 14)


def carrier_frames(core, snapshot, decided):
    """Error frames of a carrier snapshot from rk_cpr's block ``core`` ahead of the line.

    ``snapshot`` holds the tracker matrix and the mode taken at the snapshot, and ``decided`` is true when
    the symbols that are not known take the decision-directed error.
    """
    errors = []
    frame_info = (core["frame_lock"], core["frame_sym"], core["frame_ref_tag"])
    for pol in ("x", "y"):
        c_re = fixed.as_int(core[pol + "_re"])
        c_im = fixed.as_int(core[pol + "_im"])
        r_re, r_im, known = carrier_reference(c_re, c_im, pol, core["tag"], *frame_info, snapshot["qam16"])
        errors.extend(carrier_error(c_re, c_im, core["phase_" + pol], r_re, r_im, known | bool(decided),
                                    snapshot["qam16"], snapshot["radius"]))
    return frames_of_error(*errors, snapshot["r_re"], snapshot["r_im"])


def carrier_error(c_re, c_im, phi, r_re, r_im, use_reference, qam16, radius=False):
    """Error (e_re, e_im) at the tracker output of a carrier-route snapshot.

    Symbols with ``use_reference`` take g (c - r), the others the blind error of the mode on c, and both
    are turned back by ``phi``.
    """
    gain = CARRIER_GAIN[bool(qam16)]
    b_re, b_im = blind_error(c_re, c_im, qam16, radius)
    u_re = np.where(use_reference, fixed.sat(gain * (fixed.as_int(c_re) - r_re), 14), b_re)
    u_im = np.where(use_reference, fixed.sat(gain * (fixed.as_int(c_im) - r_im), 14), b_im)
    return turn_back(u_re, u_im, phi)


class UpdateLock:
    """Update lock, judged on rk_cpr's blocks ahead of the line over windows of 64 tags.

    :meth:`block` takes each block with its corrected symbols (re, im per polarization), decision codes
    and frame values, and returns the lock of the last complete window. A window locks when every block
    holds confirmed frame lock (``frame_conf``), each polarization has at most 8 pilot bit errors, counted
    under the confirmed lock as rk_ctl counts them, and the decision error power of both polarizations
    times 2 (QPSK) or 8 (16QAM) lies below the symbol energy of every symbol. The reference of that power
    takes the known symbols under ``frame_lock``, as the carrier error does. ``frame_conf`` left at None
    stands for ``frame_lock``.
    """

    WINDOW = 64
    PILOT_ERRORS = 8
    RATIO = {False: 2, True: 8}
    ENERGY = {False: 2 * frame.LEVEL ** 2, True: 655360}

    def __init__(self):
        self.lock = False
        self.held = False
        self.errors = [0, 0]
        self.power = 0
        self.count = 0
        self.results = [False] * 4

    def at(self, tag):
        """U(s): the result of the window that holds tag s - 80, the last one that ended 17 or more blocks
        before block s."""
        return self.results[((int(tag) - LOCK_DELAY) & 0xFF) >> 6]

    def converged(self, tag):
        """Lock that the H path reads at every block ``tag``: the result of the window that holds tag
        ``tag - 160``, which is complete at full width by then."""
        return self.results[((int(tag) - HEST_LOCK_DELAY) & 0xFF) >> 6]

    def block(self, tag, symbols, codes, frame_lock, frame_sym, frame_ref_tag, qam16, frame_conf=None):
        from . import ctl

        tag = int(tag) & 0xFF
        confirmed = bool(frame_lock if frame_conf is None else frame_conf)
        if tag % self.WINDOW == 0:
            self.held = confirmed
            self.errors = [0, 0]
            self.power = 0
            self.count = 0
        else:
            self.held = self.held and confirmed

        # Count pilot bit errors and the decision error power
        for number, pol in enumerate(("x", "y")):
            c_re, c_im = (fixed.as_int(part) for part in symbols[number])
            r_re, r_im, _ = carrier_reference(c_re, c_im, pol, tag, frame_lock, frame_sym, frame_ref_tag, qam16)
            self.power += int(np.sum((c_re - r_re) ** 2 + (c_im - r_im) ** 2))
            self.count += c_re.size
            self.errors[number] += ctl.pilot_errors(codes[number], pol, tag, confirmed, frame_sym, frame_ref_tag)[0]

        # Decide at the end of the window
        if tag % self.WINDOW == self.WINDOW - 1:
            quiet = self.power * self.RATIO[bool(qam16)] < self.ENERGY[bool(qam16)] * self.count
            self.lock = self.held and max(self.errors) <= self.PILOT_ERRORS and quiet
            self.results[tag >> 6] = self.lock
        return self.lock


def step_shift(mu_shift, qam16):
    """Shift of the weight step: one less in 16QAM, whose error is halved, down to 0."""
    mu_shift = int(mu_shift)
    return mu_shift - 1 if qam16 and mu_shift > 0 else mu_shift


def error_frames(zx_re, zx_im, zy_re, zy_im, r_re, r_im, qam16, radius=False):
    """192-point error frames c_x and c_y, each (re, im), from the tracker outputs of a block."""
    ex_re, ex_im = blind_error(zx_re, zx_im, qam16, radius)
    ey_re, ey_im = blind_error(zy_re, zy_im, qam16, radius)
    return frames_of_error(ex_re, ex_im, ey_re, ey_im, r_re, r_im)


def frames_of_error(ex_re, ex_im, ey_re, ey_im, r_re, r_im):
    """192-point error frames from the error at the tracker output, taken back through the tracker."""
    a_x, b_x, a_y, b_y = back_error(ex_re, ex_im, ey_re, ey_im, r_re, r_im)
    frames = []
    for a, b in ((a_x, b_x), (a_y, b_y)):
        re = np.zeros(mimo.INV_BINS, dtype=np.int64)
        im = np.zeros(mimo.INV_BINS, dtype=np.int64)
        re[KEEP_FIRST:KEEP_FIRST + mimo.SYMBOLS] = fixed.rsat(a, 12, 14)
        im[KEEP_FIRST:KEEP_FIRST + mimo.SYMBOLS] = fixed.rsat(-b, 12, 14)
        frames.append((re, im))
    return frames


def error_bin():
    """m(k): the 192-point error bin of each of the 256 bins."""
    k = np.arange(mimo.BINS)
    return np.where(k < 128, k, k - 64)


def gradient(o_x, o_y, x_re, x_im, y_re, y_im):
    """Conjugated gradients h (re, im), shape (4, 256), entries xx xy yx yy."""
    m = error_bin()
    errors = (o_x, o_y)
    spectra = ((fixed.as_int(x_re), fixed.as_int(x_im)), (fixed.as_int(y_re), fixed.as_int(y_im)))
    h_re = np.empty((4, mimo.BINS), dtype=np.int64)
    h_im = np.empty((4, mimo.BINS), dtype=np.int64)
    for entry, (row, col) in enumerate(ENTRY_ROWS):
        o_re = errors[row][0][m]
        o_im = errors[row][1][m]
        s_re, s_im = spectra[col]
        h_re[entry] = fixed.rsat(o_re * s_re - o_im * s_im, 9, 14)
        h_im[entry] = fixed.rsat(o_re * s_im + o_im * s_re, 9, 14)
    return h_re, h_im


def constrain(h_re, h_im):
    """Projected gradients P (re, im), shape (4, 256), from the conjugated gradients."""
    a_re, a_im, _ = fft.fwd256(h_re, h_im, TAP_SCALE)
    q_re = np.zeros_like(a_re)
    q_im = np.zeros_like(a_im)
    q_re[:, SPAN_LAGS] = a_re[:, SPAN_LAGS]
    q_im[:, SPAN_LAGS] = neg14(a_im[:, SPAN_LAGS])
    p_re, p_im, _ = fft.fwd256(q_re, q_im, SPAN_SCALE)
    return p_re, p_im


def snapshot_gradient(x_re, x_im, y_re, y_im, zx_re, zx_im, zy_re, zy_im, r_re, r_im, qam16, radius=False):
    """Projected gradient P (re, im), (4, 256), of one snapshot block.

    ``x_*``/``y_*``: CD spectrum of the block (256 bins, natural order).
    ``z*``: tracker output symbols (120 each). ``r_re``/``r_im``: tracker
    matrix of the block (4 entries).
    """
    frames = error_frames(zx_re, zx_im, zy_re, zy_im, r_re, r_im, qam16, radius)
    return frames_gradient(frames, x_re, x_im, y_re, y_im)


def frames_gradient(frames, x_re, x_im, y_re, y_im):
    """Projected gradient P (re, im), (4, 256), from the two error frames and the CD spectrum."""
    spectra = []
    for re, im in frames:
        o_re, o_im, _ = fft.inv192(re, im, ERROR_SCALE)
        spectra.append((o_re, o_im))
    h_re, h_im = gradient(spectra[0], spectra[1], x_re, x_im, y_re, y_im)
    return constrain(h_re, h_im)


def new_weights(w_re, w_im, p_re, p_im, mu_shift):
    """W_new = sat_14(W - rnd_mu(P)) for every entry and bin."""
    return (fixed.sat(fixed.as_int(w_re) - fixed.rnd(p_re, int(mu_shift)), 14),
            fixed.sat(fixed.as_int(w_im) - fixed.rnd(p_im, int(mu_shift)), 14))


# Turn the training-derived weights by the timing advance, which rk_upd_hest_advance builds. Switch it
# off only for a study of the weights without the turn, because the RTL always turns them.
HEST_TIMING_TURN = True


class Upd:
    """Block-level rk_upd.

    :meth:`process` is called once per block in cd_* order with the CD
    spectrum, the rk_mimo outputs of the same block (tracker output and
    matrix), ``freeze``, ``qam16`` and ``mu_shift`` as at beat 0 on cd_*, and
    a callable ``active`` that returns rk_mimo's active bank (re, im), (4,
    256), as it stands for this block. It returns a dict: ``snapshot``
    (this block started one), ``write`` ((re, im) written into the shadow
    bank during this block, or None), ``update_event``, ``swap_req``
    (rk_ctl gives the swap the tag of the next block), ``swap_train`` (the
    swap carries training-derived weights), ``hest_drop``, ``hest_refuse`` (the estimate ends without a
    swap because the blind weights have converged) and ``hest_reason``, None or the cause of the end of an
    estimate in this block: ``"window"`` and ``"eq"`` for a refusal, and ``"conf"``, ``"freeze"``,
    ``"abort"``, ``"ring"``, ``"late"`` and ``"report"`` for a drop.

    :meth:`detection` takes each rk_sync result with its detection report
    and peak. While searching, a detection starts an H estimate from the CD
    spectra of blocks r to r + 2. The estimate is formed when the peak with
    tag r arrives, written at block r + P - 8 and swapped in at block r + P
    (``hest.EP_HEST``). Without that peak by block r + P - 8 it is dropped.
    A drop report abandons the estimate at once, and the same result can start
    the next one. :meth:`lock` takes ``frame_lock`` of each p_* block, and a
    falling lock restarts the search.

    ``link_locked`` is set in every call of :meth:`process` whose read of :meth:`UpdateLock.converged`
    shows a locked window, and only :meth:`reset` clears it. :meth:`block_conf` and :meth:`block_eq_lock`
    keep the confirmed frame lock and rk_mimo's equalizer lock of each block in a record of 64 slots by tag,
    and every block t of an estimate reads the slot of block t - 48. At block t = r + n an estimate is
    refused when ``link_locked`` holds (counting the block whose read sets it) or, for n >= 64, when the
    equalizer lock of block t - 48 is set, so no training-derived swap is taken once any window has locked
    until the reset or once rk_mimo's equalizer lock has held after a block from r + 16 on. The full-width
    report comes as late as block r + 50, so from n = 64 on every read is made in both builds. From n = 224 on, an
    estimate that is not refused is dropped at the first block whose read shows the confirmed lock clear.
    A freeze at a block drops the estimate ahead of both, and every read ends at the write block.

    With ``carrier_route`` the route of each snapshot waits for :meth:`route`, which takes the frame lock
    of its block, and a carrier snapshot waits for rk_cpr's block of its tag in :meth:`carrier`. Without
    it every snapshot takes the tracker route.
    """

    def __init__(self, carrier_route=False):
        self.carrier_route = carrier_route
        self.reset()

    def reset(self):
        self.pending = []
        self.waiting = {}
        self.carrier_wait = {}
        self.last_carrier = None
        self.update_lock = UpdateLock()
        self.routes = {"tracker": 0, "carrier": 0, "decision": 0, "skipped": 0}
        self.ring = {}
        self.phases = {}
        self.timing_turn = HEST_TIMING_TURN
        self.last_lock = False
        self.search = True
        self.estimate = None
        self.drop_event = False
        self.drop_reason = None
        self.last_tag = None
        self.link_locked = False
        self.conf_record = [False] * HEST_RECORD_SLOTS
        self.eq_record = [False] * HEST_RECORD_SLOTS

    def block_conf(self, tag, frame_conf):
        """Keep the confirmed frame lock of block ``tag``, as rk_upd samples ``y_frame_lock`` with its beat 0."""
        self.conf_record[int(tag) % HEST_RECORD_SLOTS] = bool(frame_conf)

    def block_eq_lock(self, tag, eq_lock):
        """Keep rk_mimo's equalizer lock after block ``tag``."""
        self.eq_record[int(tag) % HEST_RECORD_SLOTS] = bool(eq_lock)

    def block_record(self, tag):
        """(confirmed frame lock, equalizer lock) in the slot of block ``tag``."""
        slot = int(tag) % HEST_RECORD_SLOTS
        return self.conf_record[slot], self.eq_record[slot]

    def phase(self, tag, value):
        """Keep the timing phase report of rk_tr for block ``tag`` in its slot of the last 64 blocks."""
        tag = int(tag) & 0xFF
        self.phases[tag % hest.PHASE_SLOTS] = (tag, int(value))
        state = self.estimate
        if state is not None and state["phase"] is None and ((state["ref"] + hest.PHASE_LAG) & 0xFF) == tag:
            state["phase"] = int(value)

    def _phase_of(self, tag):
        entry = self.phases.get(tag % hest.PHASE_SLOTS)
        return entry[1] if entry is not None and entry[0] == tag else None

    def lock(self, frame_lock):
        """Look at ``frame_lock`` of one p_* block."""
        if self.last_lock and not frame_lock:
            self.search = True
        self.last_lock = bool(frame_lock)

    def detection(self, found, hest_en=False, freeze=False):
        """Take one rk_sync result; returns True when it starts an estimate."""

        # Abandon the estimate in flight at once on a drop
        if found["det_drop"]:
            if self.estimate is not None:
                if not self.estimate["drop"]:
                    self.drop_event = True
                    self.drop_reason = "abort"
                self.estimate = None
            self.search = True
        start = found["det_valid"] and self.search and hest_en and not freeze and self.estimate is None
        if start:
            self.search = False
            ref = int(found["det_tag"]) & 0xFF

            # A training block that has not reached cd_* in the model's block order is taken when it comes,
            # because the hardware writes it into the ring before rk_sync can report the training
            ahead = [self.last_tag is not None and 0 < ((ref + q - self.last_tag) & 0xFF) <= 2 for q in range(3)]
            spectra = [None if later else self.ring.get((ref + q) & 0xFF) for q, later in enumerate(ahead)]
            self.estimate = {"ref": ref, "count": None, "h": None, "drop": False, "drop_event": False,
                             "sym": found["det_sym"], "spectra": spectra, "wait": True,
                             "phase": self._phase_of((ref + hest.PHASE_LAG) & 0xFF)}
            if any(spectrum is None and not later for spectrum, later in zip(spectra, ahead)):
                self.estimate["drop"] = True
                self.estimate["drop_event"] = True
                self.estimate["reason"] = "ring"
                self.estimate["spectra"] = None

        # Form the estimate when the peak of its detection arrives
        peak = found.get("det_peak")
        state = self.estimate
        if peak is not None and state is not None and state["wait"] and (int(peak["tag"]) & 0xFF) == state["ref"]:
            state["wait"] = False
            if state["spectra"] is not None:
                state["word"] = sync_word(peak["peak"])
                self._form_estimate()
        return start

    def _form_estimate(self):
        state = self.estimate
        if all(spectrum is not None for spectrum in state["spectra"]):
            state["h"] = hest.estimate(state["spectra"], state["sym"], state["word"])

    def _hest_step(self, tag, freeze, active, out):
        """Advance the estimate by one block; returns True while blind snapshots must wait."""
        state = self.estimate
        if state["count"] is None:
            state["count"] = (tag - state["ref"]) % 256
        else:
            state["count"] += 1
        if freeze and not state["drop"]:
            state["drop"] = True
            state["drop_event"] = True
            state["reason"] = "freeze"
        if state["drop_event"]:
            self._end(out, state["reason"])
            state["drop_event"] = False
        count = state["count"]
        judged = count <= hest.EP_HEST - 8
        conf, eq = self.block_record((tag - HEST_RECORD_DELAY) & 0xFF)

        # Keep converged blind weights, so the estimate ends without a swap
        if judged and not state["drop"]:
            if self.link_locked:
                reason = "window"
            elif count >= HEST_EQ_FROM and eq:
                reason = "eq"
            else:
                reason = None
            if reason is not None:
                state["drop"] = True
                state["refused"] = True
                self._end(out, reason, refuse=True)

        # Drop an estimate whose confirmed frame lock did not hold since its training
        if judged and count >= HEST_CONF_FROM and not state["drop"] and not conf:
            state["drop"] = True
            self._end(out, "conf")

        # Drop an estimate whose peak has not come by its write block
        if count == hest.EP_HEST - 8 and not state["drop"] and state["h"] is None:
            state["drop"] = True
            self._end(out, "late")
        advance = None
        if count == hest.EP_HEST - 8 and not state["drop"] and self.timing_turn:
            swap_phase = self._phase_of((state["ref"] + hest.EP_HEST - hest.PHASE_BACK + hest.PHASE_LAG) & 0xFF)
            if swap_phase is None or state["phase"] is None:
                state["drop"] = True
                self._end(out, "report")
            else:
                advance = swap_phase - state["phase"]
        if count == hest.EP_HEST - 8 and not state["drop"]:
            w_re, w_im = active()
            if advance is None:
                state["new"] = hest.new_weights(*state["h"], w_re, w_im)
            else:
                state["new"] = hest.new_weights(*state["h"], w_re, w_im, advance=advance)
            out["write"] = state["new"][:2]
        elif count == hest.EP_HEST - 1:
            if not state["drop"]:
                out["swap_req"] = True
                out["swap_train"] = True
            elif not state.get("refused"):
                self.search = True
            self.estimate = None
        return state["drop"] is False and count >= hest.EP_HEST - 127

    @staticmethod
    def _end(out, reason, refuse=False):
        out["hest_drop"] = True
        out["hest_refuse"] = out.get("hest_refuse", False) or refuse
        if out.get("hest_reason") is None:
            out["hest_reason"] = reason

    def process(self, tag, x_re, x_im, y_re, y_im, zx_re, zx_im, zy_re, zy_im, r_re, r_im,
                freeze=False, qam16=False, mu_shift=10, active=None, err_mode=ERR_CONST):
        tag = int(tag) & 0xFF
        out = {"tag": tag, "snapshot": False, "write": None, "update_event": False, "swap_req": False,
               "swap_train": False, "hest_drop": False, "hest_refuse": False, "hest_reason": None}

        # Keep the CD spectrum for an estimate
        self.ring[tag] = {"x_re": np.array(x_re), "x_im": np.array(x_im),
                          "y_re": np.array(y_re), "y_im": np.array(y_im)}
        self.ring.pop((tag - RING_SLOTS) & 0xFF, None)
        self.last_tag = tag

        # Fill in training blocks that came after the report
        state = self.estimate
        if state is not None and state["spectra"] is not None and state["h"] is None:
            for q in range(3):
                if state["spectra"][q] is None and ((state["ref"] + q) & 0xFF) == tag:
                    state["spectra"][q] = self.ring[tag]
            if "word" in state:
                self._form_estimate()

        # Note a locked window at every block
        if self.update_lock.converged(tag):
            self.link_locked = True

        # Run the training path while an estimate is in flight
        if self.drop_event:
            self._end(out, self.drop_reason)
            self.drop_event = False
        hold = False
        if self.estimate is not None:
            hold = self._hest_step(tag, freeze, active, out)

        # Serve earlier snapshots in their write window
        for update in list(self.pending):
            if tag == (update["tag"] + update["write_after"]) & 0xFF:
                if freeze:
                    self.pending.remove(update)
                    continue
                w_re, w_im = active()
                out["write"] = new_weights(w_re, w_im, update["p_re"], update["p_im"], update["mu"])
                out["update_event"] = True
                update["written"] = True
            elif tag == (update["tag"] + update["swap_after"]) & 0xFF:
                self.pending.remove(update)
                if update.get("written") and not freeze:
                    out["swap_req"] = True

        # Cancel the carrier job of tag s when the H path holds block s + 48, so that its write cannot meet
        # the training write
        if tag % SNAPSHOT_EVERY == 0 and hold:
            cancelled = (tag - ROUTE_GAP) & 0xFF
            self.carrier_wait.pop(cancelled, None)
            self.pending = [update for update in self.pending
                            if not (update["tag"] == cancelled and update["write_after"] == WRITE_AFTER_CARRIER)]

        # Take a snapshot of this block, whose route waits for the frame lock of the block
        if tag % SNAPSHOT_EVERY == 0 and not freeze and not hold:
            self.waiting[tag] = {"tag": tag, "x": (np.array(x_re), np.array(x_im), np.array(y_re), np.array(y_im)),
                                 "z": (np.array(zx_re), np.array(zx_im), np.array(zy_re), np.array(zy_im)),
                                 "r_re": np.array(r_re), "r_im": np.array(r_im), "qam16": bool(qam16),
                                 "radius": radius_mode(err_mode, qam16), "err_mode": int(err_mode),
                                 "mu": step_shift(mu_shift, qam16)}
            out["snapshot"] = True
            if not self.carrier_route:
                self.route(tag, False)
        return out

    def route(self, tag, frame_lock):
        """Choose the route of the snapshot of ``tag`` on the frame lock of its block, as rk_sync presents it
        with beat 0 of the block on eq_*. Call it once per block after :meth:`process`."""
        tag = int(tag) & 0xFF
        if self.last_carrier is not None and (tag - self.last_carrier) % 256 > ROUTE_GAP:
            self.last_carrier = None
        snapshot = self.waiting.pop(tag, None)
        if snapshot is None:
            return None
        if frame_lock:
            self.carrier_wait[tag] = snapshot
            self.last_carrier = tag
            self.routes["carrier"] += 1
            return "carrier"

        # Skip a tracker snapshot within 48 blocks after a carrier snapshot
        if self.last_carrier is not None:
            self.routes["skipped"] += 1
            return "skipped"
        p_re, p_im = snapshot_gradient(*snapshot["x"], *snapshot["z"], snapshot["r_re"], snapshot["r_im"],
                                       snapshot["qam16"], snapshot["radius"])
        self.pending.append({"tag": tag, "p_re": p_re, "p_im": p_im, "mu": snapshot["mu"],
                             "write_after": WRITE_AFTER, "swap_after": SWAP_REQ_AFTER})
        self.routes["tracker"] += 1
        return "tracker"

    def carrier(self, core):
        """Take rk_cpr's block ahead of its delay line, finish the carrier snapshot of the same tag and
        judge the update lock on it."""
        tag = int(core["tag"]) & 0xFF
        snapshot = self.carrier_wait.pop(tag, None)
        if snapshot is not None:
            decided = self.update_lock.at(tag) and snapshot["err_mode"] == ERR_DECISION
            frames = carrier_frames(core, snapshot, decided)
            p_re, p_im = frames_gradient(frames, *snapshot["x"])
            self.pending.append({"tag": tag, "p_re": p_re, "p_im": p_im, "mu": snapshot["mu"],
                                 "write_after": WRITE_AFTER_CARRIER, "swap_after": SWAP_REQ_AFTER_CARRIER})
            self.routes["decision"] += int(decided)
        symbols = [(core["x_re"], core["x_im"]), (core["y_re"], core["y_im"])]
        self.update_lock.block(tag, symbols, (core["dec_x"], core["dec_y"]), core["frame_lock"],
                               core["frame_sym"], core["frame_ref_tag"], core["qam16"], core["frame_conf"])
