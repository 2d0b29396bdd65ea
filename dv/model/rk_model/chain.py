"""Receiver chain model (rk_rx)"""

from collections import deque

import numpy as np

from . import cdc, cpr, ctl, demap, fixed, ingest, mimo, sync, tr, upd

GROUP = ingest.GROUP
ELASTIC_SAMPLES = 640
ELASTIC_START = tr.BLOCK + 2 * tr.REACH
EARLY_SAMPLES = 64 * GROUP
EXACT_EVENTS = ("dp_reset",)

# Active register values after rst_n, as cfg_<register>_<field>
DEFAULT_CFG = {
    "ctrl_upd_freeze": 0,
    "mode_qam16": 0, "mode_noise_ovr": 1,
    "noise_scale_value": 0x100,
    "fft_scale_cd_fwd": 0x55,
    "fft_scale_mimo_inv": 0x55,
    "deskew_xi_int": 0, "deskew_xi_frac": 0,
    "deskew_xq_int": 0, "deskew_xq_frac": 0,
    "deskew_yi_int": 0, "deskew_yi_frac": 0,
    "deskew_yq_int": 0, "deskew_yq_frac": 0,
    "ingest_cfg_dc_en": 1, "ingest_cfg_iq_en": 1, "ingest_cfg_gain_en": 1,
    "ingest_cfg_dc_shift": 6, "ingest_cfg_iq_shift": 8, "ingest_cfg_gain_shift": 8,
    "clip_cfg_thresh": 0x10, "clip_cfg_win_log2": 4,
    "los_cfg_on": 0x10, "los_cfg_off": 0x20, "los_cfg_blocks": 8,
    "tr_cfg_kp_wide": 8, "tr_cfg_ki_wide": 13, "tr_cfg_kp_narrow": 8, "tr_cfg_ki_narrow": 15,
    "tr_cfg_acq_log2": 5, "tr_cfg_gear_blocks": 0,
    "sync_cfg_thresh": 0x300, "sync_cfg_miss_limit": 3,
    "cpr_cfg_slip_blocks_log2": 3,
    "upd_cfg_mu_shift": 10, "upd_cfg_trk_shift": 6, "upd_cfg_eq_lock_thresh": 0x1800,
    "upd_cfg_hest_en": 0, "upd_cfg_err_mode": 0,
}


def _signed(value, width):
    return int(fixed.wrap(value, width))


def ingest_cfg(cfg):
    lanes = ("xi", "xq", "yi", "yq")
    return {
        "deskew_int": tuple(_signed(cfg[f"deskew_{lane}_int"], 5) for lane in lanes),
        "deskew_frac": tuple(int(cfg[f"deskew_{lane}_frac"]) for lane in lanes),
        "dc_en": cfg["ingest_cfg_dc_en"], "iq_en": cfg["ingest_cfg_iq_en"],
        "gain_en": cfg["ingest_cfg_gain_en"], "dc_shift": cfg["ingest_cfg_dc_shift"],
        "iq_shift": cfg["ingest_cfg_iq_shift"], "gain_shift": cfg["ingest_cfg_gain_shift"],
        "clip_thresh": cfg["clip_cfg_thresh"], "clip_win_log2": cfg["clip_cfg_win_log2"],
        "los_on": cfg["los_cfg_on"], "los_off": cfg["los_cfg_off"], "los_blocks": cfg["los_cfg_blocks"],
    }


def tr_cfg(cfg):
    return {name: cfg["tr_cfg_" + name] for name in tr.DEFAULT_CFG}


class Chain:
    """Whole-receiver model, block by block.

    Construct it with the active register values (``cfg``, keys as in
    ``DEFAULT_CFG``), the CD coefficient banks and the bank select as they
    stand when the datapath leaves reset. :meth:`run` takes the ADC codes
    of the four lanes from ADC sample 0 (the first sample after the datapath
    reset) and a list of control events, and returns a dict of per-block
    records.

    Each event is a dict with ``at`` (the ADC sample index from which it
    holds) and ``kind``:

    * ``commit``: ``tag`` and ``values`` (register fields that change)
    * ``cd_swap`` and ``mimo_swap``: ``tag``
    * ``cd_load``: ``re`` and ``im`` (256 each), and ``bank`` (default the
      bank that is inactive when the event is taken)
    * ``w_write``: ``entry``, ``bins``, ``re``, ``im`` into the shadow weights
    * ``freeze``: ``tag`` and ``value`` of ``CTRL.UPD_FREEZE``, which holds
      from the block with that tag on
    * ``dp_reset``: ``restart``, the ADC sample index of the first sample
      after the datapath reset. Samples from ``at`` to ``restart`` are
      dropped and every datapath unit restarts.

    The model makes a block as soon as its samples are in, some blocks
    ahead of rk_tr. Commits, swaps and bank writes are therefore taken 64
    groups before their ``at``, so they wait in the units for their tag.
    The rk_ingest part of a commit acts from ``at``.

    The records are lists, one entry per block in order: ``tr``
    (interpolants and NCO events), ``cdc`` (CD spectrum), ``mimo`` (tracker
    input and output symbols, matrix, lock), ``cpr`` (corrected symbols,
    phases, decisions, slips), ``llr`` (LLRs and frame sideband),
    ``groups`` (rk_ingest clip and loss-of-signal figures per group) and
    ``status`` (events per block). Pass ``record`` to keep only some of
    them in long runs.

    With ``elastic`` set, the chain follows the full-width elastic stage of
    rk_tr: one group is written and at most one block starts per cycle, and
    the store of 640 samples can overflow. Leave it clear for the reduced
    build, whose store never overflows. The blocks are the same either way
    until an overflow.
    """

    def __init__(self, cfg=None, cd_bank0=None, cd_bank1=None, cd_bank_sel=0,
                 record=("tr", "cdc", "mimo", "cpr", "llr", "groups", "status"), elastic=False):
        self.elastic = elastic
        self.cfg = dict(DEFAULT_CFG)
        if cfg:
            self.cfg.update(cfg)
        self.record = set(record)
        self.cdc = cdc.Cdc(self.cfg["fft_scale_cd_fwd"], cd_bank_sel)
        zeros = np.zeros(cdc.POINTS, dtype=np.int64)
        self.cdc.load_bank(0, *(cd_bank0 if cd_bank0 is not None else (zeros, zeros)))
        self.cdc.load_bank(1, *(cd_bank1 if cd_bank1 is not None else (zeros, zeros)))
        self.mimo = mimo.Mimo()
        self.monitor = ctl.Monitor()
        self.freeze_reg = bool(self.cfg["ctrl_upd_freeze"])
        self._reset_units()

    def _reset_units(self):
        cfg = self.cfg

        # A freeze request still waiting for its block holds from the reset on
        waiting = getattr(self, "block_freezes", None)
        if waiting is not None and waiting.entries:
            self.freeze_reg = waiting.entries[-1][1]
        self.ingest = ingest.Ingest(ingest_cfg(cfg))
        self.tr = tr.Tr(tr_cfg(cfg))
        self.cdc.reset(cfg["fft_scale_cd_fwd"])
        self.mimo.reset(bool(cfg["mode_qam16"]), cfg["fft_scale_mimo_inv"])
        self.upd = upd.Upd(carrier_route=True)
        self.freq_word = 0
        self.sync = sync.Sync(cfg["sync_cfg_thresh"], cfg["sync_cfg_miss_limit"])
        self.cpr = cpr.Cpr(bool(cfg["mode_qam16"]), cfg["cpr_cfg_slip_blocks_log2"])
        self.demap = demap.Demap(bool(cfg["mode_qam16"]), bool(cfg["mode_noise_ovr"]), cfg["noise_scale_value"])
        self.monitor.dp_reset()
        self.waiting_status = deque()
        self.swaps_done = 0
        self.block_cfg = dict(cfg)
        self.early_cfg = dict(cfg)
        self.block_commits = fixed.TagQueue()
        self.block_freezes = fixed.TagQueue()
        self.freeze_by_tag = {}

    # Control events

    def _apply_early(self, event):
        """Tagged requests and bank writes, registered ahead of their block."""
        kind = event["kind"]
        tag = int(event.get("tag", 0)) & 0xFF
        if kind == "commit":
            self.early_cfg.update(event["values"])
            cfg = dict(self.early_cfg)
            self.block_commits.add(tag, cfg)
            self.cdc.commit(tag, cfg["fft_scale_cd_fwd"])
            self.mimo.commit(tag, bool(cfg["mode_qam16"]), cfg["fft_scale_mimo_inv"])
            self.cpr.commit(tag, bool(cfg["mode_qam16"]))
            self.demap.commit(tag, bool(cfg["mode_qam16"]), bool(cfg["mode_noise_ovr"]), cfg["noise_scale_value"])
        elif kind == "cd_swap":
            self.cdc.swap(tag)
        elif kind == "mimo_swap":
            self.mimo.swap(tag)
        elif kind == "cd_load":
            bank = event.get("bank", self.cdc.bank ^ 1)
            self.cdc.load_bank(bank, event["re"], event["im"])
        elif kind == "w_write":
            self.mimo.write_shadow(event["entry"], event["bins"], event["re"], event["im"])
        elif kind == "freeze":
            self.block_freezes.add(tag, bool(event["value"]))
        elif kind not in EXACT_EVENTS:
            raise ValueError(f"unknown event kind {kind}")

    def _apply_exact(self, event):
        """Register values that act from a sample position."""
        kind = event["kind"]
        if kind == "commit":
            self.cfg.update(event["values"])

    # Block path

    def _block(self, block, records):
        tag = block["tag"]
        committed = self.block_commits.take(tag)
        if committed is not None:
            self.block_cfg = committed
            self.tr.cfg.update(tr_cfg(committed))
        cfg = self.block_cfg
        frozen = self.block_freezes.take(tag)
        if frozen is not None:
            self.freeze_reg = frozen
        los = block["los"]
        freeze = self.freeze_reg or los
        self.freeze_by_tag[tag] = self.freeze_reg
        status = {"tag": tag, "block_event": True, "stuff_event": block["stuff"],
                  "tr_slip_event": block["slip"], "ovf_event": block["restart"],
                  "restart": block["restart"], "los": los, "nco_step": block["delta"]}
        if "tr" in self.record:
            records["tr"].append(block)

        # Filter and close the timing loop
        spectrum = self.cdc.process(tag, block["x_re"], block["x_im"], block["y_re"], block["y_im"])
        status["cd_swap_done"] = spectrum["swap_done"]
        if "cdc" in self.record:
            records["cdc"].append(spectrum)
        repeats = self.tr.repeats
        self.tr.feedback(tag, spectrum["x_re"], spectrum["x_im"], spectrum["y_re"], spectrum["y_im"],
                         hold=los)
        status["tr_repeat_event"] = self.tr.repeats - repeats
        self.upd.phase(tag, self.tr.report)

        # Equalize and adapt
        eq = self.mimo.process(tag, spectrum["x_re"], spectrum["x_im"], spectrum["y_re"], spectrum["y_im"],
                               freeze=freeze, trk_shift=cfg["upd_cfg_trk_shift"],
                               eq_lock_thresh=cfg["upd_cfg_eq_lock_thresh"])
        status["mimo_swap_done"] = eq["swap_done"]
        if "weights" in self.record:
            if not records["weights"]:
                records["weights"].append(mimo.identity_weights())
            if eq["swap_done"]:
                records["weights"].append(self.mimo.read_active())
        status["mimo_eq_lock"] = eq["eq_lock"]
        self.upd.block_eq_lock(tag, eq["eq_lock"])
        status["qam16"] = bool(cfg["mode_qam16"])
        status["eq_lock"] = ctl.select_eq_lock(status["qam16"], self.monitor.eq_lock, eq["eq_lock"])
        if "mimo" in self.record:
            records["mimo"].append(eq)
        if "trk" in self.record:
            records["trk"].append((tag, eq["trk_re"], eq["trk_im"]))
        adapt = self.upd.process(tag, spectrum["x_re"], spectrum["x_im"], spectrum["y_re"], spectrum["y_im"],
                                 eq["x_re"], eq["x_im"], eq["y_re"], eq["y_im"], eq["trk_re"], eq["trk_im"],
                                 freeze=freeze, qam16=bool(cfg["mode_qam16"]),
                                 mu_shift=cfg["upd_cfg_mu_shift"], active=self.mimo.read_active,
                                 err_mode=cfg["upd_cfg_err_mode"])
        if adapt["write"] is not None:
            self.mimo.load_shadow(*adapt["write"])
        status["update_event"] = adapt["update_event"]
        status["hest_drop"] = adapt["hest_drop"]
        status["hest_refuse"] = adapt["hest_refuse"]
        status["hest_reason"] = adapt["hest_reason"]
        if adapt["swap_req"] and not self.mimo.swaps.pending():
            self.mimo.swap((tag + 1) & 0xFF, train=adapt["swap_train"])

        # Find the frame and recover the carrier
        found = self.sync.process(tag, eq["x_re"], eq["x_im"], eq["y_re"], eq["y_im"],
                                  restart=block["restart"], hold=los or not block["search"],
                                  thresh=cfg["sync_cfg_thresh"], miss_limit=cfg["sync_cfg_miss_limit"])
        for name in ("frame_event", "frame_miss_event", "frame_loss_event", "frame_lock", "frame_conf",
                     "frame_sym", "frame_ref_tag"):
            status[name] = found[name]
        status["freq"] = found["freq"]
        if found["freq"] is not None:
            self.cpr.set_freq(*found["freq"])
            self.freq_word = found["freq"][0]
        if found["exchange"] is not None:
            self.mimo.exchange(found["exchange"])
        status["upd_route"] = self.upd.route(tag, found["frame_conf"])
        self.upd.block_conf(tag, found["frame_conf"])

        # Pass the detection report and peak to the H path
        det = found["det"]
        status["det_first"] = det is not None and not det["confirm"]
        status["det_tag"] = det["tag"] if det else 0
        status["det_drop"] = bool(found["det_drop"])
        if status["det_first"]:
            peak = found["det_peak"]
            self.mimo.capture(det["tag"], frame=peak.get("frame") if peak and peak["tag"] == det["tag"] else None)
        report = {"det_valid": det is not None, "det_sym": det["sym"] if det else 0,
                  "det_tag": det["tag"] if det else 0, "det_drop": found["det_drop"],
                  "det_peak": found["det_peak"]}
        report_freeze = self.freeze_by_tag.get(report["det_tag"], False)
        status["hest_start"] = self.upd.detection(report, hest_en=bool(cfg["upd_cfg_hest_en"]), freeze=report_freeze)
        position = (found["frame_lock"], found["frame_sym"], found["frame_ref_tag"])
        corrected = self.cpr.process(tag, eq["x_re"], eq["x_im"], eq["y_re"], eq["y_im"], *position,
                                     slip_blocks_log2=cfg["cpr_cfg_slip_blocks_log2"],
                                     frame_conf=found["frame_conf"])
        records["status"].append(status)
        self.waiting_status.append(status)
        core = self.cpr.core
        if core is not None:
            self.upd.carrier(core)
            records["status"][-2]["cycle_slip"] = int(core["slip_x"] != 0) + int(core["slip_y"] != 0)
            records["status"][-2]["slip_x"] = int(core["slip_x"] != 0)
            records["status"][-2]["slip_y"] = int(core["slip_y"] != 0)
            records["status"][-2]["phase_mon"] = core["phase_mon"]
        if corrected is None:
            return
        if "cpr" in self.record:
            records["cpr"].append(corrected)

        # Restart the H path search when frame lock falls on the p_* stream
        self.upd.lock(corrected["frame_lock"])

        # Demap with the frame values that rk_cpr used
        llrs = self.demap.process(corrected["tag"], corrected["x_re"], corrected["x_im"],
                                  corrected["y_re"], corrected["y_im"], corrected["frame_lock"],
                                  corrected["frame_sym"], corrected["frame_ref_tag"])
        if "llr" in self.record:
            records["llr"].append(llrs)

        # Measure the block with the mode rk_demap applied to it
        measured = self.monitor.block(corrected["tag"], corrected["x_re"], corrected["x_im"], corrected["y_re"],
                                      corrected["y_im"], corrected["dec_x"], corrected["dec_y"], llrs["qam16"],
                                      corrected["frame_lock"], corrected["frame_sym"], corrected["frame_ref_tag"],
                                      frame_conf=corrected["frame_conf"])
        if measured["estimate"] is not None:
            self.demap.estimate(*measured["estimate"])

        # Give the block the equalizer lock that the status takes after it
        judged = self.waiting_status.popleft()
        if judged["tag"] != corrected["tag"]:
            raise RuntimeError(f"monitor block tag {corrected['tag']} meets status of tag {judged['tag']}")
        judged["qam16"] = bool(llrs["qam16"])
        judged["eq_lock"] = ctl.select_eq_lock(judged["qam16"], measured["eq_lock"], judged["mimo_eq_lock"])
        self._hold_waiting_lock()
        records["mon"].append(dict(tag=measured["tag"], pilot_errors=measured["pilot_errors"],
                                   cpr_lock=measured["cpr_lock"], registers=self.monitor.registers()))

    def _hold_waiting_lock(self):
        # Blocks still ahead of the monitor take its lock as it stands, which changes only on blocks that pass it
        for status in self.waiting_status:
            status["eq_lock"] = ctl.select_eq_lock(status["qam16"], self.monitor.eq_lock, status["mimo_eq_lock"])

    def _elastic_cycle(self, group, records):
        # The backlog is taken before this cycle's write, so a block never uses the beat written with it
        backlog = self.tr.backlog()
        if backlog + GROUP > ELASTIC_SAMPLES:
            self.tr.overflow()
        elif backlog >= ELASTIC_START:
            block = self.tr.next_block()
            if block is not None:
                self._block(block, records)
        self.tr.push(group["x_re"], group["x_im"], group["y_re"], group["y_im"])

    # Sample path

    def run(self, xi, xq, yi, yq, events=(), start=0):
        """Run the ADC codes of the four lanes from ADC sample ``start`` (normally 0)."""
        lanes = [fixed.as_int(v) for v in (xi, xq, yi, yq)]
        total = lanes[0].size
        events = sorted(events, key=lambda e: e["at"])
        records = {name: [] for name in ("tr", "cdc", "mimo", "cpr", "llr", "groups", "status", "mon", "weights", "trk")}
        early = 0
        exact = 0
        position = start
        while position + GROUP <= total:
            group_end = position + GROUP

            # Apply register values and resets up to this group
            restart = None
            while exact < len(events) and events[exact]["at"] <= position:
                event = events[exact]
                exact += 1
                if event["kind"] == "dp_reset":
                    restart = int(event["restart"])
                    break
                self._apply_exact(event)
            if restart is not None:
                self._hold_waiting_lock()
                self._reset_units()
                early = exact
                position = restart
                continue

            # Register tagged requests early, because the model makes blocks sooner than rk_tr
            while (early < len(events) and events[early]["at"] <= group_end + EARLY_SAMPLES
                   and events[early]["kind"] != "dp_reset"):
                self._apply_early(events[early])
                early += 1

            # Correct the group and run the blocks it completes
            group = self.ingest.process(*(lane[position:group_end] for lane in lanes),
                                        cfg=ingest_cfg(self.cfg))
            self.tr.push_los([group["group_los"]])
            if "groups" in self.record:
                records["groups"].append({k: group[k] for k in ("clip_count", "clip_status", "los_status",
                                                              "los_event", "power")})
            if self.elastic:
                self._elastic_cycle(group, records)
            else:
                self.tr.push(group["x_re"], group["x_im"], group["y_re"], group["y_im"])
                while True:
                    block = self.tr.next_block()
                    if block is None:
                        break
                    self._block(block, records)
            position = group_end
        self._hold_waiting_lock()
        return records


def counters(records):
    """Event counts of a run as the CNT_* registers would hold them (no saturation needed here)."""
    status = records["status"]
    groups = records["groups"]
    lanes = ("XI", "XQ", "YI", "YQ")
    out = {
        "CNT_STUFF": sum(s["stuff_event"] for s in status),
        "CNT_TR_SLIP": sum(s["tr_slip_event"] for s in status),
        "CNT_BLOCK": len(status),
        "CNT_OVF": sum(s["ovf_event"] for s in status),
        "CNT_TR_REPEAT": sum(s["tr_repeat_event"] for s in status),
        "CNT_CYCLE_SLIP": sum(s.get("cycle_slip", 0) for s in status),
        "CNT_LOS": sum(g["los_event"] for g in groups),
        "CNT_CD_SWAP": sum(s["cd_swap_done"] for s in status),
        "CNT_MIMO_SWAP": sum(s["mimo_swap_done"] for s in status),
        "CNT_FRAME": sum(s["frame_event"] for s in status),
        "CNT_FRAME_MISS": sum(s["frame_miss_event"] for s in status),
        "CNT_UPDATE": sum(s["update_event"] for s in status),
    }
    for index, lane in enumerate(lanes):
        out["CNT_CLIP_" + lane] = sum(g["clip_count"][index] for g in groups)
    return out


def llr_beats(records, block_beats):
    """LLR beats as rk_rx presents them for a build with ``block_beats`` beats per block.

    Returns a list of dicts with ``tag``, ``beat``, ``llr_x`` and ``llr_y``
    ((SY, 4) each), ``sof``, ``sof_pos`` and ``qam16``.
    """
    per_beat = demap.BLOCK_SYMBOLS // block_beats
    beats = []
    for block in records["llr"]:
        flags, places = demap.beat_sideband(block["sof"], block["sof_pos"], block_beats)
        for beat in range(block_beats):
            part = slice(beat * per_beat, (beat + 1) * per_beat)
            beats.append({"tag": block["tag"], "beat": beat, "llr_x": block["llr_x"][part],
                          "llr_y": block["llr_y"][part], "sof": flags[beat], "sof_pos": places[beat],
                          "qam16": block["qam16"]})
    return beats
