"""Control unit model (rk_ctl)"""

import importlib.util
from pathlib import Path

import numpy as np

from . import fixed

OKAY = 0
SLVERR = 2
COUNT_MAX = 0xFFFFFFFF
SOFT_RST_CYCLES = 64
FROZEN_BLOCKS = 8
STATUS_BITS = {"FRAME_LOCK": 0, "EQ_LOCK": 1, "CYCLE_SLIP": 2, "CLIP": 3, "LOS": 4,
               "ELASTIC_OVF": 5, "SINGULAR": 6, "FRAME_LOSS": 7}
SPECIAL = ("CMD", "STATUS", "LIVE", "CMD_TAG", "CD_DATA", "W_DATA", "BUILD", "ID")


def _load_registers():
    # The register table lives with its generator, which is part of the map's definition
    path = Path(__file__).resolve().parents[3] / "scripts" / "gen_regs.py"
    spec = importlib.util.spec_from_file_location("rk_gen_regs", path)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    return module.REGISTERS


REGISTERS = {name: {"offset": offset, "access": access, "fields": fields}
             for name, offset, access, _, fields in _load_registers()}
BY_OFFSET = {reg["offset"]: name for name, reg in REGISTERS.items()}


def _mask(fields):
    value = 0
    for _, msb, lsb, _, _ in fields:
        value |= ((1 << (msb - lsb + 1)) - 1) << lsb
    return value


def _reset(fields):
    value = 0
    for _, msb, lsb, reset, _ in fields:
        value |= (reset or 0) << lsb
    return value


def _strobe_mask(strb):
    return sum(0xFF << (8 * i) for i in range(4) if (strb >> i) & 1)


def field(value, name, register):
    """Value of ``register.name`` in a register word."""
    for fname, msb, lsb, _, _ in REGISTERS[register]["fields"]:
        if fname == name:
            return (value >> lsb) & ((1 << (msb - lsb + 1)) - 1)
    raise KeyError(f"{register}.{name}")


class Ctl:
    """Transaction-level rk_ctl: the register file, commands and tags, status and counters.

    :meth:`write` and :meth:`read` perform one AXI access and return the
    response (and the data). The datapath side is given through
    :meth:`set_next_tags`, :meth:`done` (``commit``, ``cd_swap`` or
    ``mimo_swap``), :meth:`event` (counter and status inputs), ``los``,
    ``upd_busy`` and ``read_weight`` (a callable that returns the active
    weight (re, im) of a bin and entry), and :meth:`cdc_block` (the firmware
    freeze of each block on cdc_*). :meth:`cfg` returns the active
    configuration as ``<register>_<field>`` in lower case.
    Commands performed in one call get one tag, and ``commands`` keeps
    them as (kind, tag) pairs for the datapath model.
    """

    def __init__(self, lane_samples=16, block_beats=4):
        self.build = lane_samples | (block_beats << 8)
        self.hw_reset()

    def hw_reset(self):
        self.value = {name: _reset(reg["fields"]) for name, reg in REGISTERS.items()}
        self.shadow = {name: self.value[name] for name, reg in REGISTERS.items() if reg["access"] == "RWS"}
        self.value["BUILD"] = self.build
        self.value["STATUS"] = 0
        self.banks = [[(0, 0)] * 256, [(0, 0)] * 256]
        self.bank_sel = 0
        self.pending = {"commit": False, "cd_swap": False, "mimo_swap": False}
        self.tags = {"commit": 0, "cd_swap": 0, "mimo_swap": 0, "freeze": 0}
        self.frozen_blocks = 0
        self.next_tags = {"tr": 0, "cdc": 0}
        self.soft_rst_left = 0
        self.los = False
        self.upd_busy = False
        self.read_weight = None
        self.commands = []
        self.weight_writes = []
        self.lock = {"frame": False, "eq": False, "clip": False}

    # Datapath side

    def dp_reset_active(self):
        return not field(self.value["CTRL"], "DP_EN", "CTRL") or self.soft_rst_left > 0

    def set_next_tags(self, tr_tag, cdc_tag):
        """Next tags of the tr_* and cdc_* streams (0 while the datapath is in reset)."""
        self.next_tags = {"tr": int(tr_tag) & 0xFF, "cdc": int(cdc_tag) & 0xFF}

    def tick(self, cycles=1):
        """Let cycles pass for the soft reset counter."""
        self.soft_rst_left = max(0, self.soft_rst_left - cycles)

    def _start_dp_reset(self):
        for kind in self.pending:
            self.pending[kind] = False
        self.next_tags = {"tr": 0, "cdc": 0}
        self.frozen_blocks = 0

    def cdc_block(self, frozen):
        """Beat 0 of a block on cdc_*, with the firmware freeze that applies to it."""
        self.frozen_blocks = min(FROZEN_BLOCKS, self.frozen_blocks + 1) if frozen else 0

    def upd_frozen(self):
        """The firmware freeze holds and covers the last FROZEN_BLOCKS blocks on cdc_*."""
        return bool(field(self.value["CTRL"], "UPD_FREEZE", "CTRL")) and self.frozen_blocks == FROZEN_BLOCKS

    def done(self, kind):
        """A done pulse: ``commit`` (commit_done), ``cd_swap`` or ``mimo_swap``."""
        if kind == "cd_swap" and self.pending["cd_swap"]:
            self.bank_sel ^= 1
            self.count("CNT_CD_SWAP")
        if kind == "mimo_swap":
            self.count("CNT_MIMO_SWAP")
        self.pending[kind] = False

    def count(self, name, increment=1):
        self.value[name] = min(COUNT_MAX, self.value[name] + int(increment))

    def set_status(self, name):
        self.value["STATUS"] |= 1 << STATUS_BITS[name]

    def event(self, name, value=1):
        """Event and status inputs named as the ev_* ports without the prefix."""
        simple = {"stuff": "CNT_STUFF", "tr_slip": "CNT_TR_SLIP", "block": "CNT_BLOCK", "frame": "CNT_FRAME",
                  "frame_miss": "CNT_FRAME_MISS", "update": "CNT_UPDATE", "tr_repeat": "CNT_TR_REPEAT"}
        if name in simple:
            if value:
                self.count(simple[name])
        elif name == "ovf":
            if value:
                self.count("CNT_OVF")
                self.set_status("ELASTIC_OVF")
        elif name == "clip_count":
            for index, register in enumerate(("CNT_CLIP_XI", "CNT_CLIP_XQ", "CNT_CLIP_YI", "CNT_CLIP_YQ")):
                self.count(register, (int(value) >> (8 * index)) & 0xFF)
        elif name in ("clip_status", "frame_lock", "eq_lock"):
            key = {"clip_status": "clip", "frame_lock": "frame", "eq_lock": "eq"}[name]
            if value and not self.lock[key]:
                self.set_status({"clip": "CLIP", "frame": "FRAME_LOCK", "eq": "EQ_LOCK"}[key])
            self.lock[key] = bool(value)
        elif name == "los_status":
            self.los = bool(value)
        elif name == "los":
            if value:
                self.count("CNT_LOS")
                self.set_status("LOS")
        elif name == "frame_loss":
            if value:
                self.set_status("FRAME_LOSS")
        elif name in ("cycle_slip", "singular"):
            bits = bin(int(value) & 3).count("1")
            if bits:
                self.count("CNT_CYCLE_SLIP" if name == "cycle_slip" else "CNT_SINGULAR", bits)
                self.set_status("CYCLE_SLIP" if name == "cycle_slip" else "SINGULAR")
        elif name == "nco_step":
            self.value["TR_NCO"] = int(value) & 0xFFFFFFFF
        elif name == "freq_word":
            self.value["FREQ"] = int(value) & 0x1FFFFF
        elif name == "phase_mon":
            self.value["CPR_PHASE"] = int(value) & 0xFFFF
        elif name == "frame_pos":
            frame_sym, ref_tag, last_tag = value
            self.value["FRAME_POS"] = (int(frame_sym) & 0x7F) | (((int(last_tag) - int(ref_tag)) % 128) << 8)
        else:
            raise KeyError(name)

    # Views

    def freeze(self):
        return bool(field(self.value["CTRL"], "UPD_FREEZE", "CTRL")) or self.los

    def live(self):
        bits = [self.lock["frame"], self.lock["eq"], self.lock["clip"], self.los,
                self.pending["cd_swap"], self.pending["mimo_swap"], self.pending["commit"],
                self.soft_rst_left > 0, self.bank_sel, self.freeze(), False, self.upd_frozen()]
        return sum(int(bool(bit)) << index for index, bit in enumerate(bits))

    def irq(self):
        return bool(self.value["STATUS"] & field(self.value["IRQ_EN"], "MASK", "IRQ_EN"))

    def cfg(self):
        """Active configuration as {"<register>_<field>": value} in lower case."""
        out = {}
        for name, reg in REGISTERS.items():
            if reg["access"] != "RWS":
                continue
            for fname, msb, lsb, _, _ in reg["fields"]:
                out[f"{name}_{fname}".lower()] = (self.value[name] >> lsb) & ((1 << (msb - lsb + 1)) - 1)
        out["ctrl_upd_freeze"] = field(self.value["CTRL"], "UPD_FREEZE", "CTRL")
        return out

    def cd_bank(self, bank):
        """(re, im) arrays of one coefficient bank."""
        values = np.array(self.banks[bank], dtype=np.int64)
        return values[:, 0].copy(), values[:, 1].copy()

    # AXI accesses

    def read(self, addr):
        """Return (data, resp) of a read."""
        name = BY_OFFSET.get(int(addr) & 0xFFC)
        if name is None or int(addr) & 3:
            return 0, SLVERR
        reg = REGISTERS[name]
        if name == "CMD":
            return 0, OKAY
        if name == "LIVE":
            return self.live(), OKAY
        if name == "CTRL":
            value = self.value["CTRL"] & ~2 | (2 if self.soft_rst_left > 0 else 0)
            return value, OKAY
        if name == "CD_DATA":
            bin_index = field(self.value["CD_ADDR"], "BIN", "CD_ADDR")
            re, im = self.banks[self.bank_sel ^ 1][bin_index]
            self.value["CD_ADDR"] = (bin_index + 1) & 0xFF
            return (re & 0x3FFF) | ((im & 0x3FFF) << 16), OKAY
        if name == "W_DATA":
            if self.dp_reset_active():
                return 0, SLVERR
            address = self.value["W_ADDR"]
            bin_index, entry = address & 0xFF, (address >> 8) & 3
            re, im = self.read_weight(bin_index, entry) if self.read_weight else (0, 0)
            self.value["W_ADDR"] = (address & 0x300) | ((bin_index + 1) & 0xFF)
            return (int(re) & 0x3FFF) | ((int(im) & 0x3FFF) << 16), OKAY
        if reg["access"] == "RWS":
            return self.shadow[name], OKAY
        return self.value[name] & _mask(reg["fields"]), OKAY

    def write(self, addr, data, strb=0xF, upd_swap_req=False):
        """Perform one write; returns the response.

        ``upd_swap_req`` marks a swap request of rk_upd in the same cycle as a
        ``CMD`` write, which then shares the command's tag.
        """
        name = BY_OFFSET.get(int(addr) & 0xFFC)
        if name is None or int(addr) & 3:
            return SLVERR
        reg = REGISTERS[name]
        data = int(data) & 0xFFFFFFFF
        bytes_mask = _strobe_mask(strb)
        if reg["access"] == "RO":
            return SLVERR
        if name in ("CMD", "CD_DATA", "W_DATA") and strb != 0xF:
            return SLVERR
        if name == "CMD":
            return self._command(data, upd_swap_req)
        if name == "CD_DATA":
            if self.pending["cd_swap"]:
                return SLVERR
            bin_index = field(self.value["CD_ADDR"], "BIN", "CD_ADDR")
            coef = (int(fixed.wrap(data & 0x3FFF, 14)), int(fixed.wrap((data >> 16) & 0x3FFF, 14)))
            self.banks[self.bank_sel ^ 1][bin_index] = coef
            self.value["CD_ADDR"] = (bin_index + 1) & 0xFF
            return OKAY
        if name == "W_DATA":
            return self._weight_write(data)
        mask = _mask(reg["fields"]) & bytes_mask
        if name == "STATUS":
            self.value["STATUS"] &= ~(data & mask)
            return OKAY
        if reg["access"] == "RWS":
            self.shadow[name] = (self.shadow[name] & ~mask) | (data & mask)
            return OKAY
        if name == "CTRL":
            return self._ctrl(data, mask)
        self.value[name] = (self.value[name] & ~mask) | (data & mask)
        return OKAY

    def _ctrl(self, data, mask):
        was_reset = self.dp_reset_active()
        was_frozen = field(self.value["CTRL"], "UPD_FREEZE", "CTRL")
        keep = self.value["CTRL"] & ~(mask & 0x5)
        self.value["CTRL"] = keep | (data & mask & 0x5)
        if field(self.value["CTRL"], "UPD_FREEZE", "CTRL") != was_frozen:
            self._allocate({"commit": False, "cd_swap": False, "mimo_swap": False}, False, freeze=True)
        if mask & 2 and data & 2:
            self.soft_rst_left = SOFT_RST_CYCLES
        if self.dp_reset_active() and not was_reset:
            self._start_dp_reset()
        return OKAY

    def _weight_write(self, data):
        if not field(self.value["CTRL"], "DP_EN", "CTRL"):
            return SLVERR
        if not self.upd_frozen() or self.upd_busy or self.pending["mimo_swap"]:
            return SLVERR
        address = self.value["W_ADDR"]
        bin_index, entry = address & 0xFF, (address >> 8) & 3
        self.weight_writes.append((bin_index, entry, int(fixed.wrap(data & 0x3FFF, 14)),
                                   int(fixed.wrap((data >> 16) & 0x3FFF, 14))))
        self.value["W_ADDR"] = (address & 0x300) | ((bin_index + 1) & 0xFF)
        return OKAY

    def _command(self, data, upd_swap_req=False):
        wants = {"commit": bool(data & 1), "cd_swap": bool(data & 2), "mimo_swap": bool(data & 4)}
        if any(wants[kind] and self.pending[kind] for kind in wants):
            return SLVERR
        if wants["mimo_swap"] and not self.upd_frozen():
            return SLVERR
        if data & 8:
            for name in REGISTERS:
                if name.startswith("CNT_"):
                    self.value[name] = 0
        self._allocate(wants, upd_swap_req)
        return OKAY

    def swap_request(self):
        """upd_swap_req alone in a cycle (ignored while a weight swap is pending)."""
        if not self.pending["mimo_swap"]:
            self._allocate({"commit": False, "cd_swap": False, "mimo_swap": False}, True)

    def _allocate(self, wants, upd_swap_req, freeze=False):
        mimo = wants["mimo_swap"] or (upd_swap_req and not self.pending["mimo_swap"])
        if not (wants["commit"] or wants["cd_swap"] or mimo or freeze):
            return

        # A commit, CD swap or freeze starts at rk_cdc's input, a weight swap alone at rk_mimo's
        stream = "tr" if wants["commit"] or wants["cd_swap"] or freeze else "cdc"
        tag = self.next_tags[stream]
        if wants["commit"]:
            for name in self.shadow:
                self.value[name] = self.shadow[name]
        for kind, wanted in (("commit", wants["commit"]), ("cd_swap", wants["cd_swap"]), ("mimo_swap", mimo)):
            if wanted:
                self.pending[kind] = True
                self.tags[kind] = tag
                self.commands.append((kind, tag))
        if freeze:
            self.tags["freeze"] = tag
            self.commands.append(("freeze", tag))
        self.value["CMD_TAG"] = (self.tags["cd_swap"] | (self.tags["mimo_swap"] << 8) | (self.tags["commit"] << 16)
                                 | (self.tags["freeze"] << 24))


# Performance monitor

SNR_WINDOW_BLOCKS = 64
PILOT_WINDOW_BLOCKS = 256
NOISE_EFFECT = 48
LOCK_PILOT_ERRORS = 8
LEVELS_16QAM = np.array([-768, -256, 256, 768], dtype=np.int64)
EQ_WINDOW_BLOCKS = 32
EQ_SHIFT = 4
EQ_RADIUS = 3379
EQ_DISTANCE_MIN = -4096
EQ_DISTANCE_MAX = 4095
EQ_WINDOW_SYMBOLS = EQ_WINDOW_BLOCKS * 120
EQ_LOCK_LEVEL = EQ_WINDOW_SYMBOLS * EQ_RADIUS ** 2 // 3
EQ_RELEASE_LEVEL = 3 * EQ_WINDOW_SYMBOLS * EQ_RADIUS ** 2 // 8


def decision_error_power(re, im, dec, known, qam16):
    """Sum over a block of the squared decision errors of both dimensions, each error saturated to 12 bits."""
    total = 0
    for shift, value in ((0, re), (2, im)):
        code = (fixed.as_int(dec) >> shift) & 3
        qpsk = np.where(code >= 2, 572, -572)
        level = np.where(known | (not qam16), qpsk, LEVELS_16QAM[code])
        error = np.clip(fixed.as_int(value) - level, -2048, 2047)
        total += int(np.sum(error * error))
    return total


def output_spread(re, im):
    """Sum over a block of the squared distances of the output power from the Godard radius.

    The power is taken from the top 8 bits of both parts, in units of 2^8 squared LSBs, and each distance
    is saturated to 13 bits.
    """
    a = fixed.as_int(re) >> EQ_SHIFT
    b = fixed.as_int(im) >> EQ_SHIFT
    distance = np.clip(a * a + b * b - EQ_RADIUS, EQ_DISTANCE_MIN, EQ_DISTANCE_MAX)
    return int(np.sum(distance * distance))


def eq_lock_step(lock, spread):
    """Equalizer lock after a window of 32 tags, from the spread of both polarizations."""
    if all(value <= EQ_LOCK_LEVEL for value in spread):
        return True
    if any(value > EQ_RELEASE_LEVEL for value in spread):
        return False
    return lock


def select_eq_lock(qam16, power_lock, mimo_lock):
    """Equalizer lock of the status for a block of the given mode.

    A DP-16QAM block takes the power lock as it stands once the block has passed the monitor, and a
    DP-QPSK block rk_mimo's lock after that block. At a change to DP-16QAM the status therefore holds
    rk_mimo's lock of the last DP-QPSK block until the first DP-16QAM block has passed the monitor, in
    both builds.
    """
    return bool(power_lock) if qam16 else bool(mimo_lock)


def _shift_round(value, exponent):
    if exponent <= 7:
        return value << (7 - exponent)
    return ((value >> (exponent - 8)) + 1) >> 1


def noise_results(total):
    """(scale, snr) of a window sum: 2^24 over the noise variance, and Es/N0 with 8 fraction bits."""
    from .cdiv import recip

    clamped = max(int(total), 1 << 13)
    exponent = clamped.bit_length() - 14
    inverse = int(recip(np.array([clamped >> exponent]))[0])
    product = 15 * inverse
    scale = min(_shift_round(product, exponent), 0xFFFF)
    return scale, _shift_round(5 * product, exponent)


def pilot_errors(dec, pol, tag, frame_lock, frame_sym, frame_ref_tag):
    """(bit errors, bits) of the pilot of a block for polarization ``pol`` ("x" or "y")."""
    from . import frame

    frame_block = (int(tag) - int(frame_ref_tag)) % frame.FRAME_BLOCKS
    if not frame_lock or frame_block < frame.FIRST_PILOT_BLOCK or int(frame_sym) >= 120:
        return 0, 0
    ref_re, ref_im = frame.pilot(pol, frame_block)
    code = int(fixed.as_int(dec)[int(frame_sym)])
    errors = int(((code >> 1) & 1) == int(ref_re < 0)) + int(((code >> 3) & 1) == int(ref_im < 0))
    return errors, 2


class Monitor:
    """Block-level performance monitor of rk_ctl.

    :meth:`block` takes each block that leaves rk_cpr with the mode rk_demap
    applies to it. It returns the pilot bit errors of the block and, when a
    noise window closes, the estimate for rk_demap as (tag, scale_x,
    scale_y). ``reports`` holds the MON_* register fields, ``cpr_lock``
    the live CPR lock and ``eq_lock`` the equalizer lock judged on the
    spread of the output power, in both modes. :meth:`dp_reset` restarts the windows and
    keeps the reports.
    """

    def __init__(self):
        self.reports = {"snr_x": 0, "snr_y": 0, "noise_x": 0, "noise_y": 0, "est_x": 0, "est_y": 0,
                        "errors_x": 0, "errors_y": 0, "bits": 0, "snr_windows": 0, "pilot_windows": 0}
        self.dp_reset()

    def dp_reset(self):
        self.window = [0, 0]
        self.pilot = [0, 0, 0]
        self.lock_errors = [0, 0]
        self.lock_held = False
        self.cpr_lock = False
        self.eq_sums = [0, 0]
        self.eq_lock = False

    def block(self, tag, x_re, x_im, y_re, y_im, dec_x, dec_y, qam16, frame_lock, frame_sym, frame_ref_tag,
              frame_conf=None):
        from . import cpr

        tag = int(tag) & 0xFF
        known = cpr.known_symbols(tag, frame_lock, frame_sym, frame_ref_tag)
        power = [decision_error_power(x_re, x_im, dec_x, known, qam16),
                 decision_error_power(y_re, y_im, dec_y, known, qam16)]
        out = {"tag": tag, "power": power, "estimate": None, "window": None}

        # Sum the noise window of 64 tags
        if tag % SNR_WINDOW_BLOCKS == 0:
            self.window = [0, 0]
        self.window = [self.window[0] + power[0], self.window[1] + power[1]]
        if tag % SNR_WINDOW_BLOCKS == SNR_WINDOW_BLOCKS - 1:
            (scale_x, snr_x), (scale_y, snr_y) = (noise_results(total) for total in self.window)
            self.reports.update(snr_x=snr_x, snr_y=snr_y, noise_x=self.window[0] >> 4,
                                noise_y=self.window[1] >> 4, est_x=scale_x, est_y=scale_y,
                                snr_windows=(self.reports["snr_windows"] + 1) & 0xFFFF)
            out["estimate"] = ((tag + NOISE_EFFECT) & 0xFF, scale_x, scale_y)
            out["window"] = dict(self.reports, sums=tuple(self.window))

        # Count pilot bits over 256 tags and lock errors over 64, under confirmed frame lock only
        conf = frame_lock if frame_conf is None else frame_conf
        errors_x, bits = pilot_errors(dec_x, "x", tag, conf, frame_sym, frame_ref_tag)
        errors_y, _ = pilot_errors(dec_y, "y", tag, conf, frame_sym, frame_ref_tag)
        out["pilot_errors"] = (errors_x, errors_y)
        if tag == 0:
            self.pilot = [0, 0, 0]
        self.pilot = [self.pilot[0] + errors_x, self.pilot[1] + errors_y, self.pilot[2] + bits]
        if tag == PILOT_WINDOW_BLOCKS - 1:
            self.reports.update(errors_x=self.pilot[0], errors_y=self.pilot[1], bits=self.pilot[2],
                                pilot_windows=(self.reports["pilot_windows"] + 1) & 0xFFFF)
        if tag % SNR_WINDOW_BLOCKS == 0:
            self.lock_errors = [0, 0]
            self.lock_held = bool(conf)
        else:
            self.lock_held = self.lock_held and bool(conf)
        self.lock_errors = [self.lock_errors[0] + errors_x, self.lock_errors[1] + errors_y]
        if tag % SNR_WINDOW_BLOCKS == SNR_WINDOW_BLOCKS - 1:
            self.cpr_lock = self.lock_held and max(self.lock_errors) <= LOCK_PILOT_ERRORS
        out["cpr_lock"] = self.cpr_lock

        # Judge the equalizer lock over 32 tags
        spread = [output_spread(x_re, x_im), output_spread(y_re, y_im)]
        if tag % EQ_WINDOW_BLOCKS == 0:
            self.eq_sums = [0, 0]
        self.eq_sums = [self.eq_sums[i] + spread[i] for i in range(2)]
        if tag % EQ_WINDOW_BLOCKS == EQ_WINDOW_BLOCKS - 1:
            self.eq_lock = eq_lock_step(self.eq_lock, self.eq_sums)
            out["eq_window"] = tuple(self.eq_sums)
        out["eq_lock"] = self.eq_lock
        return out

    def registers(self):
        """MON_* register values."""
        r = self.reports
        return {"MON_SNR_X": r["snr_x"], "MON_SNR_Y": r["snr_y"], "MON_NOISE_X": r["noise_x"] & 0xFFFFFFFF,
                "MON_NOISE_Y": r["noise_y"] & 0xFFFFFFFF, "MON_SCALE": r["est_x"] | (r["est_y"] << 16),
                "MON_PILOT_X": r["errors_x"] | (r["bits"] << 16), "MON_PILOT_Y": r["errors_y"] | (r["bits"] << 16),
                "MON_WIN": r["snr_windows"] | (r["pilot_windows"] << 16)}
