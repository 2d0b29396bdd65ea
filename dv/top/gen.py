#!/usr/bin/env python3
"""Write the vectors of one rk_rx top-level case"""
import argparse
import fcntl
import hashlib
import json
import os
import pickle
import shutil
import sys
import time
from dataclasses import asdict, replace
from pathlib import Path

import numpy as np

ROOT = Path(__file__).resolve().parents[2]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_ber  # noqa: E402
import rk_channel as channel  # noqa: E402

FRAME = channel.FRAME_BLOCKS
FFT_SCALE = 0x5555

# Mean symbol energy at the equalizer output in squared LSBs (16QAM levels 256 and 768, QPSK 572)
SYMBOL_ENERGY = {"16qam": 655360, "qpsk": 654368}

# Frame offset that puts a timing stuff inside a training sequence after frame lock
FRAME_OFFSET_STUFF = 5528
STUFF_SYMBOL = 36

BASE = channel.ChannelConfig(modulation="16qam", pulse="rrc", esn0_db=16.0, cd_memory=80.0,
                             frame_offset=5000, symbols=0, seed=101)

# Channel and run plan per case, with blocks counted in the last segment
CASES = {
    "awgn_16qam": dict(channel={}, blocks=6 * FRAME),
    "awgn_qpsk": dict(channel=dict(modulation="qpsk", esn0_db=9.0), blocks=6 * FRAME, qam16=0),
    "full_width": dict(channel={}, blocks=2 * FRAME, lock=0),
    "rst_mid": dict(channel={}, blocks=6 * FRAME, event_block=FRAME + 37),
    "dprst_mid": dict(channel={}, blocks=6 * FRAME, event_block=FRAME + 37),
    "dprst_wide": dict(channel={}, blocks=6 * FRAME, event_block=FRAME + 37, gear_blocks=128),
    "cd_swap": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME),
    "mimo_swap": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME, freeze=1),
    "joint_swap": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME, freeze=1),
    "commit": dict(channel={}, blocks=6 * FRAME, event_block=5 * FRAME, fft_scale_new=0x5455),
    "awgn_16qam_radius": dict(channel={}, blocks=6 * FRAME, err_mode=1),
    "err_commit": dict(channel={}, blocks=6 * FRAME, event_block=3 * FRAME, err_mode_new=1),
    "mode_change": dict(channel=dict(modulation="qpsk", switch_symbol=5 * FRAME * 120), blocks=6 * FRAME,
                        event_block=5 * FRAME, qam16=0),
    "mon_snr9": dict(channel=dict(modulation="qpsk", esn0_db=9.0), blocks=6 * FRAME, qam16=0, noise_ovr=0),
    "mon_snr12": dict(channel=dict(modulation="qpsk", esn0_db=12.0), blocks=6 * FRAME, qam16=0, noise_ovr=0),
    "tap_read": dict(channel=dict(modulation="qpsk", esn0_db=9.0), blocks=11 * FRAME, event_block=3 * FRAME,
                     qam16=0, tap_read=1),
    "stuff_train": dict(channel=dict(modulation="qpsk", esn0_db=9.0, frame_offset=FRAME_OFFSET_STUFF),
                        blocks=6 * FRAME, qam16=0, stuff_on_training=1),
    "freeze_mid": dict(channel=dict(modulation="qpsk", esn0_db=9.0), blocks=6 * FRAME, event_block=3 * FRAME,
                       qam16=0, freeze_blocks=100),
    "hest_acq": dict(channel=dict(modulation="qpsk", esn0_db=12.0, freq_offset=2e9), blocks=8 * FRAME,
                     qam16=0, hest=1),
}

# LLR symbol of a channel symbol in the AWGN cases, from the bit-exact model (timing stuffs move it by one or two)
LLR_DELAY = 44

# Symbols of the first real training in the acquisition cases, as (block, position) at the LLR output.
# With the settings of the impaired channel the timing preset takes effect at block 178, and on the
# channel of seed 1 the model detects every training from block 156 on.
ACQ_BLOCK = 204

# Training one block earlier on the same channel, which the first detection misses, so frame lock
# waits one more frame
ACQ_BLOCK_MISSED = 155

# Reference Es/N0 in dB: the pre-FEC BER of the closed form is 1e-2
REFERENCE_BER = 1e-2
REFERENCE_ESN0 = {name: round(rk_ber.required_esn0(name, REFERENCE_BER), 2) for name in ("qpsk", "16qam")}

# Target conditions: dispersion, combined linewidth, carrier offset and rotation
TARGET = dict(cd_memory=80.0, linewidth=200e3, freq_offset=2e9, rotation_rate=1e6)

# Registers set under the target conditions (doc/specification.rst): the timing preset averages
# 2^7 blocks, the tracker runs at shift 5 for DP-QPSK and 3 for DP-16QAM, and DP-QPSK takes a lock
# threshold above its noise floor. Zero in a plan leaves the reset value.
TARGET_ACQ_LOG2 = 7
TARGET_TRK_SHIFT = {"qpsk": 5, "16qam": 3}
TARGET_EQ_LOCK_THRESH = {"qpsk": 0x2000, "16qam": 0}

# The CD table under the target conditions holds the dispersion and the excess-band taper only. A matched
# filter at the receiver bins removes one band edge of a spectrum moved by up to 4 GHz, and the Godard sum of
# rk_tr then holds too little signal for the timing preset. The equalizer takes the matched filter instead.
TARGET_CD_MATCHED = 0

# Bit errors per BER point and the Es/N0 steps around the reference
BER_ERRORS = 5000
BER_STEPS_DB = {"a": -0.5, "b": 0.0, "c": 0.5}

# Points of make ber above the reference, so that every curve within 1.5 dB of theory crosses 1e-2 between two
# of them. A receiver never beats theory, so a point below the reference cannot bracket the crossing.
BER_POINTS_DB = {"b": 0.0, "c": 0.5, "d": 1.0, "e": 1.5}

# Output block where the bit errors of a BER point start to count, four frames after the datapath starts
BER_COUNT_BLOCK = 4 * FRAME

# Firmware step of the BER points: read FREQ after frame lock, write the plan's table times the matched filter
# moved to that offset into the idle bank and swap it in. The word must hold for this many blocks from frame
# lock, so that the read cannot meet an update of the register.
FLOW_MATCHED_SWAP = 4
MF_WORD_UNIT = 2.0 ** -23
MF_HOLD_BLOCKS = 192

# Blocks from the read of FREQ to the block of the swap tag in the reduced build: 256 CD_DATA writes, the
# CMD write and the lead of the tag over the LLR output
MF_SWAP_BLOCKS = 147


def frame_offset_at(block, position):
    """Frame offset that puts a training start at LLR symbol position of the given block."""
    first = block * channel.BLOCK_SYMBOLS + position - LLR_DELAY
    return (-first) % channel.FRAME_SYMBOLS


def acquisition(modulation, seed, position, **extra):
    esn0 = REFERENCE_ESN0[modulation]
    entry = dict(channel=dict(modulation=modulation, esn0_db=esn0, seed=seed,
                              frame_offset=frame_offset_at(ACQ_BLOCK, position), **TARGET),
                 blocks=6 * FRAME, hest=1, acquire=1, lock=0, acq_log2=TARGET_ACQ_LOG2, cd_matched=TARGET_CD_MATCHED,
                 trk_shift=TARGET_TRK_SHIFT[modulation], eq_lock_thresh=TARGET_EQ_LOCK_THRESH[modulation])
    if modulation == "qpsk":
        entry["qam16"] = 0
    for key in ("blocks", "flow", "event_block", "freeze", "weights", "acquire"):
        if key in extra:
            entry[key] = extra.pop(key)
    entry["channel"].update(extra)
    return entry


def ber_case(modulation, step, rotation=True):
    """BER point: enough payload blocks after four frames of acquisition for BER_ERRORS at theory.

    Adaptation stays blind, so the floating-point model runs the same path.
    """
    esn0 = round(REFERENCE_ESN0[modulation] + {**BER_STEPS_DB, **BER_POINTS_DB}[step], 2)
    bits = channel.bits_per_symbol(modulation) * 2 * channel.BLOCK_SYMBOLS
    blocks = int(np.ceil(BER_ERRORS / (float(rk_ber.theory(modulation, esn0)) * bits) / FRAME)) * FRAME
    conditions = dict(TARGET)
    if not rotation:
        conditions["rotation_rate"] = 0.0
    entry = dict(channel=dict(modulation=modulation, esn0_db=esn0, seed=31, frame_offset=frame_offset_at(ACQ_BLOCK, 60),
                              **conditions),
                 blocks=BER_COUNT_BLOCK + blocks, acquire=1, lock=0, ber=1, acq_log2=TARGET_ACQ_LOG2,
                 cd_matched=TARGET_CD_MATCHED,
                 trk_shift=TARGET_TRK_SHIFT[modulation], eq_lock_thresh=TARGET_EQ_LOCK_THRESH[modulation],
                 flow=FLOW_MATCHED_SWAP)
    if modulation == "qpsk":
        entry["qam16"] = 0
    return entry


# Cases under impairments: acquisition, range edges, resets, decoy training, signal loss, rotation, response.
# check.py judges their locks (acquire 1) or only prints them (acquire 2), so the testbench does not.
STEP_4G = 4e9
IMPAIRED = {}
for modulation in ("qpsk", "16qam"):
    for number, (seed, position) in enumerate(((1, 3), (2, 3), (3, 3), (1, 116), (2, 116), (3, 116)), 1):
        IMPAIRED[f"acq_{modulation}_{number}"] = acquisition(modulation, seed, position)
IMPAIRED.update({
    "acq_qpsk_missed": acquisition("qpsk", 1, 3, frame_offset=frame_offset_at(ACQ_BLOCK_MISSED, 3)),
    "freq_edge_p": acquisition("qpsk", 4, 60, freq_offset=STEP_4G),
    "freq_edge_m": acquisition("qpsk", 4, 60, freq_offset=-STEP_4G),
    "freq_in_p": acquisition("qpsk", 4, 60, freq_offset=0.97 * STEP_4G),
    "freq_in_m": acquisition("qpsk", 4, 60, freq_offset=-0.97 * STEP_4G),
    "pdl_reset": acquisition("qpsk", 5, 60, pdl_db=10.0, rotation=0.5, retardance=0.3, esn0_db=12.0),
    "pdl_dprst": acquisition("qpsk", 5, 60, pdl_db=10.0, rotation=0.5, retardance=0.3, esn0_db=12.0,
                             flow=1, event_block=3 * FRAME),
    "clip_los": acquisition("qpsk", 7, 60, blocks=10 * FRAME,
                            clip_bursts=tuple((block * 160, 320, 4.0) for block in (560, 590, 620)),
                            los=((640 * 160, 64 * 160, 0.0),)),
    "rot40": acquisition("qpsk", 8, 60, rotation=np.deg2rad(40.0)),
    "resp_2g": acquisition("qpsk", 9, 60, rotation_rate=0.0, weights=1),
    "resp_4g": acquisition("qpsk", 9, 60, rotation_rate=0.0, freq_offset=STEP_4G, weights=1),
    "joint_swap_rot": acquisition("qpsk", 10, 60, flow=2, event_block=5 * FRAME, freeze=1, acquire=2),
})
for modulation in ("qpsk", "16qam"):
    for step in {**BER_STEPS_DB, **BER_POINTS_DB}:
        IMPAIRED[f"ber_{modulation}_{step}"] = ber_case(modulation, step)
        IMPAIRED[f"ber_{modulation}_static_{step}"] = ber_case(modulation, step, rotation=False)

# Long runs: the BER point at the reference Es/N0 on its own seed, four times as long, with the locks and
# polarizations printed. Their reference BER is counted over the span of the BER point (blocks 512 to the
# end of that point) and every window of 256 blocks from block 512 on must stay within twice that BER. The
# testbench dumps the unit streams, from which the locks, slips and tracker matrix of each window are printed.
SLIP_SEED = 32
SLIP_LENGTH = 4
SLIP_WINDOW_BLOCKS = 2 * FRAME
SLIP_BER_FACTOR = 2.0
for modulation in ("qpsk", "16qam"):
    entry = ber_case(modulation, "b")
    entry["channel"]["seed"] = SLIP_SEED
    entry["reference_blocks"] = entry["blocks"]
    entry["blocks"] *= SLIP_LENGTH
    del entry["ber"]
    del entry["flow"]
    entry.update(acquire=2, slips=1, unit_dump=1)
    IMPAIRED[f"slip_{modulation}"] = entry

# Dump the unit streams of the response cases, whose response is fitted at rk_cpr's output
for name in ("resp_2g", "resp_4g"):
    IMPAIRED[name]["unit_dump"] = 1
for name, entry in IMPAIRED.items():
    if name.startswith("acq_") or name.startswith("ber_") or name.startswith("slip_"):
        continue
    entry.setdefault("qam16", 0)
CASES.update(IMPAIRED)

# Throughput runs: 10^6 symbols per polarization with the line 200 ppm fast and slow, and the converter at the
# slowest clock that the contract allows, 200 ppm above 4/3 of the nominal symbol rate
CONTRACT_ADC_RATE = 4.0 / 3.0 * channel.BAUD * (1 + 200e-6)
THROUGHPUT_SYMBOLS = 10 ** 6
THROUGHPUT_BLOCKS = -(-THROUGHPUT_SYMBOLS // channel.BLOCK_SYMBOLS)
for name, ppm in (("thru_p200", 200.0), ("thru_m200", -200.0)):
    CASES[name] = dict(channel=dict(ppm=ppm, adc_rate=CONTRACT_ADC_RATE), blocks=THROUGHPUT_BLOCKS, accounting=1)

# Acquisition with the H path and the training at either end of a block, on three seeds of their own.
# The quarter turns of the locked outputs are printed. Under the target conditions the timing loop moves
# the training four symbols later before frame lock (model), so the plan places it four symbols early.
EDGE_SEEDS = (11, 12, 13)
TRAINING_SHIFT = 4
ADAPTATION = {}
for modulation in ("qpsk", "16qam"):
    for position in (0, 119):
        for seed in EDGE_SEEDS:
            entry = acquisition(modulation, seed, position - TRAINING_SHIFT)
            entry.update(quadrant=2, training_position=position)
            ADAPTATION[f"acq_{modulation}_p{position}_{seed}"] = entry

# Training at symbol 3, where the locked outputs of seeds 11 and 13 took wrong quarter turns
for seed in (11, 13):
    entry = acquisition("qpsk", seed, 119)
    entry.update(quadrant=2, training_position=3)
    ADAPTATION[f"acq_qpsk_p3_{seed}"] = entry

# Training-derived swap at the reference Es/N0. The run covers the swap at r + 576 and a noise window after it.
for modulation in ("qpsk", "16qam"):
    entry = acquisition(modulation, 14, 60, blocks=8 * FRAME)
    entry["hest_swap"] = 1
    ADAPTATION[f"hest_ref_{modulation}"] = entry

# The same checks on the channel of hest_acq, whose first detection is not dropped
ADAPTATION["hest_acq_swap"] = dict(CASES["hest_acq"], hest_swap=1)

# Training at a block that the first detection misses on the channel of seed 2, found with the model
MISSED_SEED = 2
MISSED_BLOCK = 155
entry = acquisition("qpsk", MISSED_SEED, 3, frame_offset=frame_offset_at(MISSED_BLOCK, 3))
entry["missed_block"] = MISSED_BLOCK
ADAPTATION["acq_qpsk_miss"] = entry

# Strong polarization-dependent loss, run until just after the training-derived swap. The weights are read
# before the first blind update measured after the swap can take effect. The H path takes the swap only where
# confirmed frame lock holds from the training to the window read at the write block and no update lock window
# has locked since reset. The line is therefore DP-16QAM at its reference Es/N0, whose blind equalizer does not
# converge under this loss, while its QPSK training keeps frame lock. In the model confirmed lock holds from
# block 359 past the write block (772), and every window under it counts 42 to 77 pilot bit errors per
# polarization. Equalizer lock, the polarization BER limit and the quarter turns cannot be met on such a line,
# so they are printed only.
entry = acquisition("16qam", 15, 60, pdl_db=10.0, rotation=0.5, retardance=0.3, blocks=ACQ_BLOCK + 576 + 40,
                    weights=1, acquire=2)
entry.update(fold_check=1, turns=0)
ADAPTATION["pdl_fold"] = entry

# Firmware weight swaps with adaptation running before and after: freeze, W_DATA writes, swap, resume.
# The first joins a CD swap on the rotating channel, the second leaves both 16QAM outputs at half gain.
# At reduced width the 1024 W_DATA writes keep adaptation frozen for about 550 blocks, so the run goes on
# long enough for a relock after the swap.
entry = acquisition("qpsk", 10, 60, blocks=14 * FRAME, event_block=4 * FRAME, flow=3)
entry.update(swap_cd=1, quadrant=1)
ADAPTATION["joint_swap_live"] = entry
ADAPTATION["eq_relock_16qam"] = dict(channel={}, blocks=16 * FRAME, event_block=4 * FRAME, flow=3,
                                     swap_weight=(2048, 0), relock=1)

# The same flow with both outputs mixed by 45 degrees, [[1, 1], [-1, 1]] / sqrt(2) at unit gain
MIX_WEIGHT = 2896
ADAPTATION["eq_mix_16qam"] = dict(ADAPTATION["eq_relock_16qam"], swap_weight=(MIX_WEIGHT, 0), swap_cross=MIX_WEIGHT)
CASES.update(ADAPTATION)

# Cases placed on the model's acquisition of their plain channel (place_events): a datapath reset between the
# first detection and its confirmation, a loss of signal in the first frame after lock, a freeze whose tag
# lands just after or just before the training block of the first detection, and a missed training after
# lock with SYNC_CFG.MISS_LIMIT 1, so that a second first detection comes while the estimate of the first is
# in flight. The model run that places them also gives every expected value.
PLACED = {
    "dprst_detect": acquisition("qpsk", 1, 3, flow=1, event_block=3 * FRAME),
    "los_lock": acquisition("qpsk", 7, 60, blocks=8 * FRAME),
    "freeze_take": acquisition("qpsk", 1, 3, flow=5, event_block=FRAME),
    "freeze_refuse": acquisition("qpsk", 1, 3, flow=5, event_block=FRAME),
    "det_in_flight": acquisition("qpsk", 1, 3, blocks=7 * FRAME),
}
PLACED["dprst_detect"]["place"] = "reset"
PLACED["dprst_detect"]["unit_dump"] = 1
PLACED["los_lock"]["place"] = "los"
PLACED["freeze_take"].update(place="freeze_take", freeze_blocks=FRAME // 2)
PLACED["freeze_refuse"].update(place="freeze_refuse", freeze_blocks=FRAME // 2)
PLACED["det_in_flight"].update(place="blank", miss_limit=1)
CASES.update(PLACED)

# Blocks from the rk_sync input to the LLR output in the reduced build: the slip delay line of rk_cpr and the
# pipelines of rk_cpr and rk_demap
SYNC_LEAD_BLOCKS = 32

# Blocks from the LLR block seen at a CTRL write to the block of its CMD_TAG.FREEZE tag in the reduced build
FREEZE_LEAD_BLOCKS = 40

# Freeze tag against the training block: one block after it (report taken) or this many before it (refused)
FREEZE_EARLY_BLOCKS = 4

# Loss of signal placed this many blocks after the first frame lock of the model, and its length
LOS_AFTER_LOCK = 40
LOS_BLOCKS = 48

# Worst training position of the acquisition budget with the settings of the impaired channel: the search starts
# at the effect point of the timing preset (block 178), so the training one frame before block 303 ends just
# before it and the training of block 303 is the first one found
WORST_BLOCK = 303
for modulation in ("qpsk", "16qam"):
    CASES[f"acq_{modulation}_worst"] = acquisition(modulation, 1, 3, frame_offset=frame_offset_at(WORST_BLOCK, 3))

# Polarization at 45 degrees on a clean channel with the reset settings, the first training early enough to come
# before the first weight swap (block 120), while the equalizer is still at the identity
IDENTITY_BLOCK = 100
CASES["pol45_identity"] = dict(channel=dict(modulation="qpsk", esn0_db=12.0, rotation=np.pi / 4,
                                            frame_offset=frame_offset_at(IDENTITY_BLOCK, 60)),
                               blocks=6 * FRAME, qam16=0, hest=1, acquire=1, lock=0, identity_check=1)

# DP-QPSK to DP-16QAM with a lock threshold under which rk_mimo's DP-16QAM lock stays clear, so the lock of the
# new-mode blocks ahead of the monitor differs from the monitor's own
GAP_LOCK_THRESH = 0x0800
CASES["mode_lock_gap"] = dict(CASES["mode_change"], flow=6, eq_lock_thresh=GAP_LOCK_THRESH, lock_gap=1)

# A timing slip on a training sequence, with the line 400 ppm fast against the converter of the other cases,
# beyond the clock contract, so that rk_tr slips about twice a frame
FRAME_OFFSET_SLIP = 5764
CASES["slip_train"] = dict(channel=dict(modulation="qpsk", esn0_db=9.0, ppm=400.0, frame_offset=FRAME_OFFSET_SLIP),
                           blocks=6 * FRAME, qam16=0, stuff_on_training=1, train_event="tr_slip_event")

# Print the BER of the range-edge cases, for which the specification gives no bound
for name in ("freq_edge_p", "freq_edge_m", "freq_in_p", "freq_in_m"):
    CASES[name]["ber_print"] = 1

# Print the quarter turns of the locked outputs after the joint swap with adaptation frozen throughout
CASES["joint_swap_rot"]["quadrant"] = 2

# Decoy training after the timing preset has taken effect, with the real training after it left out, so the
# confirmation of the decoy fails and the next real training locks. The unit streams are dumped, so that the
# frame position, reports, frequency words, weight swaps and equalizer output are compared with the model by tag.
DECOY_BLOCK = 188
DECOY_POSITION = 60
DECOY_BLANK = 1
CASES["false_det"] = acquisition("qpsk", 6, DECOY_POSITION,
                                 false_training=DECOY_BLOCK * channel.BLOCK_SYMBOLS + DECOY_POSITION - LLR_DELAY,
                                 blank_trainings=(DECOY_BLANK,), acquire=2)
CASES["false_det"].update(withdraw="decoy", unit_dump=1)

# Loss of signal between the first detection and its confirmation, which closes the detection
LOCK_APPLY_BLOCKS = 24
LOS_AFTER_DETECT = 16
LOS_DETECT_BLOCKS = 32
CASES["los_detect"] = acquisition("qpsk", 7, 60, blocks=8 * FRAME)
CASES["los_detect"].update(place="los_detect", withdraw="los", unit_dump=1)
# Decision-directed error (code 2) from the bring-up on the AWGN channels, committed in mid-traffic, and with a
# short loss of signal after the update lock has held, which ends frame and CPR lock. The model's records give
# the route and error of every snapshot (upd_record).
CASES["dd_qpsk"] = dict(CASES["awgn_qpsk"], err_mode=2, upd_record=1)
CASES["dd_16qam"] = dict(CASES["awgn_16qam"], err_mode=2, upd_record=1)
CASES["dd_commit"] = dict(CASES["err_commit"], err_mode_new=2, upd_record=1)
DD_LOS_BLOCK = 4 * FRAME
DD_LOS_BLOCKS = 24
CASES["dd_cpr_loss"] = dict(channel=dict(modulation="qpsk", esn0_db=9.0, los=((DD_LOS_BLOCK * 160, DD_LOS_BLOCKS * 160,
                                                                               0.0),)),
                            blocks=10 * FRAME, qam16=0, lock=0, acquire=2, err_mode=2, upd_record=1,
                            los_block=DD_LOS_BLOCK)

# Training-derived swap under the target conditions, judged like hest_ref_qpsk. hest_cross starts with the
# polarizations exchanged, so the blind outputs are crossed at the training. Its first training (block 76) is
# left out, because a detection there, ahead of the timing preset, is replaced by the next training, which
# then reads matched after the row exchange. In hest_phase the same channel with a retardance has its first
# (crossed) detection dropped by blanking the training that would confirm it, so the estimate comes from the
# next training, on outputs that the row exchange left at different phases. hest_pull places the training
# four blocks after the timing preset takes effect, while the loop pulls in.
HEST_RUN = dict(blocks=8 * FRAME, acquire=2)
HEST_CASES = {
    "hest_cross": acquisition("qpsk", 14, 60, rotation=np.pi / 2, blank_trainings=(0,), **HEST_RUN),
    "hest_phase": acquisition("qpsk", 14, 60, rotation=np.pi / 2, retardance=0.8, acquire=2, blocks=11 * FRAME),
    "hest_ppm_p": acquisition("qpsk", 14, 60, ppm=200.0, **HEST_RUN),
    "hest_ppm_m": acquisition("qpsk", 14, 60, ppm=-200.0, **HEST_RUN),
    "hest_pull": acquisition("qpsk", 1, 60, frame_offset=frame_offset_at(182, 60), **HEST_RUN),
}
HEST_CASES["hest_cross"]["hest_stimulus"] = "crossed"
HEST_CASES["hest_phase"].update(hest_stimulus="phase", place="blank_confirm")
for entry in HEST_CASES.values():
    entry.update(hest_swap=1, upd_record=1)
CASES.update(HEST_CASES)

# Training-derived swap on a static line 248 ppm slow, clean and with strong PDL, at the reset settings apart
# from UPD_CFG.HEST_EN. The blind weights are converged at the swap, so it must leave BER and locks as they were.
SWAP_LINE = dict(modulation="qpsk", ppm=-248.0, retardance=0.006, cd_memory=0.0, seed=1)
CASES["hest_swap_clean"] = dict(channel=dict(SWAP_LINE, esn0_db=12.0, rotation=0.718), blocks=10 * FRAME,
                                qam16=0, hest=1, hest_swap=1, swap_judge=1)
CASES["hest_swap_pdl"] = dict(channel=dict(SWAP_LINE, esn0_db=14.0, rotation=0.44, pdl_db=10.0), blocks=10 * FRAME,
                              qam16=0, hest=1, hest_swap=1, swap_judge=1)

# A line 76 ppm slow with 10 dB of PDL and SYNC_CFG.MISS_LIMIT 1. The training of the second frame after the first
# detected one (block 89) is sent as random QPSK symbols, so frame lock falls once there and returns at the next
# training while the estimate of block 89 is in flight. The estimate must end without a swap, and frame lock must
# hold from its return to the end of the run.
CASES["hest_swap_miss"] = dict(channel=dict(SWAP_LINE, esn0_db=14.0, ppm=-76.0, rotation=0.702, retardance=0.580,
                                            pdl_db=10.0, timing_phase=-42.760,
                                            frame_offset=-10776 % channel.FRAME_SYMBOLS, blank_trainings=(2,)),
                               blocks=9 * FRAME, qam16=0, hest=1, miss_limit=1, hest_swap=1, swap_judge=1,
                               frame_losses=1, train_swaps=0)

# Training-derived swaps on static lines whose blind weights converge between the training and the write block,
# at the reset settings apart from UPD_CFG.HEST_EN. Each case is judged against a model run of the same samples
# with HEST_EN = 0 (hest_reference). In hest_swap_late (clean, 114 ppm slow) the model detects training block 187
# and takes rk_mimo's equalizer lock at block 582, while every update lock window under confirmed lock up to tag
# 639 counts 21 or more pilot bit errors on a polarization. The window of tags 640 to 703 locks, but it is read
# only from block 800, after the write block 755. In hest_swap_fall (10 dB of PDL, 27 ppm slow, SYNC_CFG.MISS_LIMIT
# 1) the detection of training block 104 is replaced by that of block 232, equalizer lock comes at block 589, and
# the training four frames later (block 744) is sent as random QPSK symbols, so confirmed frame lock falls at block
# 771, after the window that the write block 800 reads. Its line is turned by 0.77 rad, because at 0.455 rad the
# model converges by block 207 on every seed tried (1 to 36) and refuses the estimate at block 480. The quarter
# turns are printed only, because on both lines the blind equalizer converges long after the confirmed lock, so the
# model leaves wrong quarter turns beyond the slip allowance also with HEST_EN = 0.
CASES["hest_swap_late"] = dict(channel=dict(SWAP_LINE, esn0_db=12.0, ppm=-114.0, rotation=0.776, retardance=0.218,
                                            timing_phase=-42.756, frame_offset=-7113 % channel.FRAME_SYMBOLS,
                                            seed=92),
                               blocks=10 * FRAME, qam16=0, hest=1, hest_reference=1, turns=0)
CASES["hest_swap_fall"] = dict(channel=dict(SWAP_LINE, esn0_db=14.0, ppm=-27.0, rotation=0.77, retardance=0.310,
                                            pdl_db=10.0, timing_phase=-42.728,
                                            frame_offset=-12541 % channel.FRAME_SYMBOLS, blank_trainings=(5,),
                                            seed=7),
                               blocks=10 * FRAME, qam16=0, hest=1, miss_limit=1, hest_reference=1, turns=0)

# Tracker preset against a second first detection in flight: the channel and placement of det_in_flight, run
# past the training-derived swap and judged by the swap rule
CASES["preset_in_flight"] = dict(CASES["det_in_flight"], blocks=8 * FRAME, hest_swap=1, upd_record=1,
                                 hest_stimulus="second")

# A row exchange in the blocks before the training-derived swap, from a crossed decoy found while the search
# runs with the estimate in flight (place_events)
PRESET_SWAP_BLOCKS = 576
EXCHANGE_BLOCKS = 32
EXCHANGE_BEFORE_SWAP = 10
CASES["preset_exchange"] = dict(CASES["det_in_flight"], blocks=8 * FRAME, hest_swap=1, upd_record=1,
                                hest_stimulus="exchange", place="exchange")
# Decision-directed error (UPD_CFG.ERR_MODE = 2) from the bring-up on the AWGN channels, and a loss of signal in
# mid-traffic that releases the update lock and then frame lock, so the snapshots go back to the blind error
DD_LOS_BLOCK = 2 * FRAME + 64
CASES["dd_route_qpsk"] = dict(CASES["awgn_qpsk"], err_mode=2)
CASES["dd_route_16qam"] = dict(CASES["awgn_16qam"], err_mode=2)
CASES["dd_route_los"] = dict(channel=dict(modulation="qpsk", esn0_db=9.0, los=((DD_LOS_BLOCK * 160, 32 * 160, 0.0),)),
                       blocks=6 * FRAME, qam16=0, err_mode=2)

# Clean line 136 ppm slow with the adaptation frozen, its timing phase placed so that the Godard phase at the
# first block of Track lies just past 90 degrees (90.1 degrees in the model). The first lock-check window then
# sums Re(Gn) to -1481 but lies within 135 degrees of lock. Delay and frame start found by a model sweep of that
# phase.
CASES["tr_step_clean"] = dict(channel=dict(modulation="qpsk", esn0_db=9.0, cd_memory=0.0, ppm=-136.0,
                                           timing_phase=42.0, frame_offset=-5405 % channel.FRAME_SYMBOLS),
                              blocks=5 * FRAME, qam16=0, freeze=1, tr_settle=1)

# The line of tr_step_clean 136 ppm fast on seed 7, which leaves the symbol clock 59 ppm slow against the
# converter. The Godard phase at the first block of Track is -116.6 degrees in the model, and the first lock-check
# window sums Re(Gn) to -44353 at -114.3 degrees, within 135 degrees of lock.
CASES["tr_step_fast"] = dict(CASES["tr_step_clean"], channel=dict(CASES["tr_step_clean"]["channel"], ppm=136.0,
                                                                    seed=7, timing_phase=42.1))

# Decision-directed error under HEST_EN (UPD_CFG 0x0518005A) on a turned line, a firmware freeze of 27 blocks
# and then a loss of signal that drops frame lock, so both the first lock and the relock run a frame without
# confirmation. The model's record of every carrier job is judged against the confirmed lock of its window.
CONF_FREEZE_BLOCK = 500
CONF_LOS_BLOCK = 552
CASES["dd_conf_los"] = dict(channel=dict(modulation="qpsk", esn0_db=13.0, ppm=94.0, rotation=0.212,
                                         los=((CONF_LOS_BLOCK * 160, 32 * 160, 0.0),)),
                            blocks=7 * FRAME, qam16=0, trk_shift=5, hest=1, err_mode=2, flow=5,
                            event_block=CONF_FREEZE_BLOCK - FREEZE_LEAD_BLOCKS, freeze_blocks=27, upd_record=1,
                            conf_check=1)

# Plan entries that the testbench reads
PLAN_KEYS = ("blocks", "qam16", "noise_scale", "lock", "freeze", "event_block", "fft_scale", "fft_scale_new",
             "reset_cycles", "max_cycles", "progress", "hest", "flow", "weights", "gear_blocks", "noise_ovr",
             "tap_read", "acq_log2", "trk_shift", "eq_lock_thresh", "freeze_blocks", "unit_dump", "miss_limit",
             "err_mode", "err_mode_new")

# Plan entries of the firmware swap flow
PLAN_KEYS += ("swap_cd", "swap_weight_re", "swap_weight_im", "swap_cross")

# Plan entries of the matched-filter swap that the testbench reads, filled in from the model run
PLAN_KEYS += ("mf_read_block", "mf_freq_word")

# Blocks that the weight read runs past the compared stream
WEIGHT_READ_BLOCKS = 1024

# Weight (re, im) loaded on xx and yy for the weight swap cases
SWAP_WEIGHT = (0, 4096)


def noise_scale(name):
    """NOISE_SCALE for the channel's Es/N0: 2^24 over the noise variance per real dimension."""
    config = replace(BASE, **CASES[name]["channel"])
    variance = SYMBOL_ENERGY[config.modulation] / 2 / 10 ** (config.esn0_db / 10)
    return int(round(2 ** 24 / variance))


def case_plan(name):
    if name not in CASES:
        raise SystemExit(f"unknown case {name}; known: {', '.join(CASES)}")
    entry = CASES[name]
    plan = dict(blocks=entry["blocks"], qam16=entry.get("qam16", 1), noise_scale=noise_scale(name),
                lock=entry.get("lock", 1), freeze=entry.get("freeze", 0), event_block=entry.get("event_block", 0),
                fft_scale=FFT_SCALE, fft_scale_new=entry.get("fft_scale_new", FFT_SCALE), reset_cycles=8,
                stuff_on_training=entry.get("stuff_on_training", 0), hest=entry.get("hest", 0),
                flow=entry.get("flow", 0), weights=entry.get("weights", 0), gear_blocks=entry.get("gear_blocks", 0),
                noise_ovr=entry.get("noise_ovr", 1), tap_read=entry.get("tap_read", 0),
                acq_log2=entry.get("acq_log2", 0), trk_shift=entry.get("trk_shift", 0),
                eq_lock_thresh=entry.get("eq_lock_thresh", 0), cd_matched=entry.get("cd_matched", 1),
                freeze_blocks=entry.get("freeze_blocks", 0), unit_dump=entry.get("unit_dump", 0),
                miss_limit=entry.get("miss_limit", 0),
                err_mode=entry.get("err_mode", 0), err_mode_new=entry.get("err_mode_new", entry.get("err_mode", 0)))
    if entry.get("flow") == 3:
        weight = entry.get("swap_weight", SWAP_WEIGHT)
        plan.update(swap_cd=entry.get("swap_cd", 0), swap_weight_re=weight[0], swap_weight_im=weight[1],
                    swap_cross=entry.get("swap_cross", 0))
    return plan


def case_channel(name):
    # Cover the segment, the pipeline and two frames of margin
    plan = case_plan(name)
    blocks = plan["blocks"] + 256 + 2 * FRAME + (WEIGHT_READ_BLOCKS if plan["weights"] else 0)
    if plan["flow"] == 1:
        blocks += plan["event_block"]
    return replace(BASE, symbols=blocks * channel.BLOCK_SYMBOLS, **CASES[name]["channel"])


def max_cycles(plan, lane_samples):
    cycles_per_block = 160 // lane_samples
    blocks = plan["blocks"] + plan["event_block"] + 512
    setup = (20000 + (12000 if plan["freeze"] or plan["flow"] == 2 else 0) + (20000 if plan["weights"] else 0)
             + (12000 if plan["tap_read"] else 0))
    return int(setup + 1.2 * blocks * cycles_per_block)


def adc_lines(adc, lane_samples):
    """One hex word per cycle: lanes XI XQ YI YQ from bit 0, sample i of a lane at bits 8i."""
    cycles = adc.shape[1] // lane_samples
    codes = adc[:, :cycles * lane_samples].astype(np.int64) & 0xFF
    words = codes.reshape(4, cycles, lane_samples).transpose(1, 0, 2).reshape(cycles, 4 * lane_samples)
    data = words[:, ::-1].astype(np.uint8)
    return [row.tobytes().hex() for row in data]


def cd_words(re, im):
    return [f"{((int(i) & 0x3FFF) << 16) | (int(r) & 0x3FFF):08x}" for r, i in zip(re, im)]


def cd_bank(config, plan):
    """CD coefficients that the firmware loads, with the matched filter when the plan asks for it."""
    pulse = config.pulse if plan.get("cd_matched", 1) else "rc"
    return channel.cd_table(config.cd_memory, rolloff=config.rolloff, pulse=pulse)


def matched_table(config, plan, word):
    """The plan's table times the root-raised-cosine filter moved to the offset of a FREQ word."""
    from rk_tracker_study import offset_table

    return offset_table(config, plan, word * MF_WORD_UNIT)


def plan_matched_swap(status, llr_count):
    """(read block, FREQ word, swap block) of the firmware step, from a model run without it.

    The read is planned at the LLR block that leaves as the model declares frame lock, and the word is the one
    that the register holds from then on.
    """
    lock = next((index for index, entry in enumerate(status) if entry["frame_lock"]), None)
    if lock is None:
        raise SystemExit("matched-filter swap: the model never reaches frame lock")
    lag = len(status) - llr_count
    word = None
    for entry in status[:lock + 1]:
        if entry["freq"] is not None:
            word = int(entry["freq"][0])
    updates = [index for index, entry in enumerate(status[lock + 1:lock + MF_HOLD_BLOCKS], lock + 1)
               if entry["freq"] is not None and int(entry["freq"][0]) != word]
    if word is None or updates:
        raise SystemExit(f"matched-filter swap: FREQ does not hold one word over blocks {lock} to "
                         f"{lock + MF_HOLD_BLOCKS - 1} (updates at {updates})")
    unlocked = [index for index, entry in enumerate(status[lock:lock + MF_HOLD_BLOCKS], lock)
                if not entry["frame_lock"]]
    if unlocked:
        raise SystemExit(f"matched-filter swap: frame lock drops at blocks {unlocked[:4]} after the read")
    read = lock - lag
    return read, word, read + MF_SWAP_BLOCKS


def matched_swap_events(plan, table):
    """Chain events of the planned swap: the idle bank written at the read, the swap on the tag of its block."""
    at = plan["mf_read_block"] * channel.BLOCK_SYMBOLS * 4 // 3
    return [dict(at=at, kind="cd_load", bank=0, re=table[0], im=table[1]),
            dict(at=at, kind="cd_swap", tag=plan["mf_swap_block"] & 0xFF)]


def rotate_j(re, im):
    # Multiply by j exactly, so the swap changes every block it reaches
    return -im, re


def target_registers(plan):
    """Model fields of the registers that a plan sets away from their reset values."""
    fields = {}
    if plan.get("acq_log2", 0):
        fields["tr_cfg_acq_log2"] = plan["acq_log2"]
    if plan.get("trk_shift", 0):
        fields["upd_cfg_trk_shift"] = plan["trk_shift"]
    if plan.get("eq_lock_thresh", 0):
        fields["upd_cfg_eq_lock_thresh"] = plan["eq_lock_thresh"]
    if plan.get("miss_limit", 0):
        fields["sync_cfg_miss_limit"] = plan["miss_limit"]
    if plan.get("err_mode", 0):
        fields["upd_cfg_err_mode"] = plan["err_mode"]
    return fields


def bring_up_controls(plan, cd_re, cd_im):
    """Control state at the start of a segment, as the testbench sets it during the datapath reset."""
    return dict(qam16=plan["qam16"], noise_scale=plan["noise_scale"], fft_scale=plan["fft_scale"],
                freeze=plan["freeze"], cd_bank=(cd_re, cd_im), hest=plan.get("hest", 0),
                gear_blocks=plan.get("gear_blocks", 0), noise_ovr=plan["noise_ovr"],
                acq_log2=plan.get("acq_log2", 0), trk_shift=plan.get("trk_shift", 0),
                eq_lock_thresh=plan.get("eq_lock_thresh", 0), miss_limit=plan.get("miss_limit", 0),
                err_mode=plan.get("err_mode", 0))


def model_blocks(adc, controls, commands, record=("llr",)):
    """Expected LLR blocks from the bit-exact model.

    controls is the bring-up state of the segment. commands holds chain
    events (dicts with at, kind and tag) for the requests made in the run.
    """
    from rk_model import chain

    cfg = {"mode_qam16": controls["qam16"], "noise_scale_value": controls["noise_scale"],
           "mode_noise_ovr": controls["noise_ovr"],
           "fft_scale_cd_fwd": controls["fft_scale"] & 0xFF, "fft_scale_mimo_inv": controls["fft_scale"] >> 8,
           "ctrl_upd_freeze": controls["freeze"], "upd_cfg_hest_en": controls.get("hest", 0),
           "tr_cfg_gear_blocks": controls.get("gear_blocks", 0)}
    cfg.update(target_registers(controls))
    zeros = np.zeros(256, dtype=np.int64)

    # Bank 1 is loaded and swapped in with the commit at tag 0, during the datapath reset
    model = chain.Chain(cfg=cfg, cd_bank0=(zeros, zeros), cd_bank1=controls["cd_bank"], cd_bank_sel=0,
                        record=record)
    events = [dict(at=0, kind="commit", tag=0, values={}), dict(at=0, kind="cd_swap", tag=0)]
    records = model.run(*adc, events=events + list(commands))
    print(f"gen: model update routes {model.upd.routes}", flush=True)
    model_blocks.status = records["status"]
    model_blocks.records = records
    return records["llr"]


def training_spans(blocks):
    """(first symbol, frame start block, frame start symbol) of every training sequence the model reports."""
    return [(index * channel.BLOCK_SYMBOLS + int(block["sof_pos"]), index, int(block["sof_pos"]))
            for index, block in enumerate(blocks) if block["sof"]]


def stuffs_on_training(blocks, status, last_block, event="stuff_event"):
    """(block, training symbol, frame start block, frame start symbol) of every stuff inside a training.

    The skipped sample lies at the start of the stuffed block, which leaves as LLR symbol 36 of the block
    with the same tag, because the kept interpolants trail the rk_tr blocks by 48.
    """
    landed = []
    for index, entry in enumerate(status[:last_block]):
        if not entry[event]:
            continue
        symbol = index * channel.BLOCK_SYMBOLS + STUFF_SYMBOL
        for first, start, position in training_spans(blocks):
            if first <= symbol < first + channel.TRAIN_SYMBOLS:
                landed.append((index, symbol - first, start, position))
    return landed


def steer_stuff(config, plan, controls, attempts=3, event="stuff_event"):
    """Move the frames until a stuff lands on a training sequence within the run.

    A new frame offset changes which symbols carry training, which moves the timing loop a little, so
    each move is checked with a new model run.
    """
    for attempt in range(attempts):
        tx = channel_output(config)
        blocks = model_blocks(tx.adc, controls, [], record=("llr", "groups"))
        status = model_blocks.status
        landed = stuffs_on_training(blocks, status, plan["blocks"], event)
        for block, offset, start, position in landed:
            print(f"{event} at block {block} lands on training symbol {offset} of the frame that starts at "
                  f"block {start} symbol {position} (frame offset {config.frame_offset})", flush=True)
        if landed:
            return config, tx, blocks, status

        # Centre the training of the nearest frame on a stuff of the run
        stuffs = [index * channel.BLOCK_SYMBOLS + STUFF_SYMBOL for index, entry in
                  enumerate(status[:plan["blocks"] - 1]) if entry[event]]
        spans = [first for first, start, _ in training_spans(blocks) if start < plan["blocks"] - 1]
        shifts = [symbol - first - channel.TRAIN_SYMBOLS // 2 for symbol in stuffs for first in spans]
        if not shifts:
            break
        shift = min(shifts, key=abs)
        print(f"attempt {attempt + 1}: no {event} on a training sequence with frame offset {config.frame_offset}, "
              f"moving the frames by {shift} symbols", flush=True)
        config = replace(config, frame_offset=(config.frame_offset - shift) % channel.FRAME_SYMBOLS)
    raise SystemExit(f"no {event} lands on a training sequence within {plan['blocks']} blocks after "
                     f"{attempts} frame offsets")


def expect_lines(blocks, block_beats):
    """Per beat: block beat sof sof_pos qam16 llr_x llr_y, as the LLR sink reads them."""
    sy = 120 // block_beats
    hex_digits = np.frombuffer(b"0123456789abcdef", dtype=np.uint8)
    shifts = np.array([16, 12, 8, 4, 0])

    # Pack each symbol into 20 bits, 5 hex digits, with symbol 0 at the low end of its beat
    words = {}
    for pol in ("x", "y"):
        llrs = np.array([np.asarray(block[f"llr_{pol}"], dtype=np.int64) for block in blocks]).reshape(-1, 120, 4)
        packed = ((llrs & 0x1F) << np.array([0, 5, 10, 15])).sum(axis=-1)
        packed = packed.reshape(len(blocks), block_beats, sy)[:, :, ::-1]
        text = hex_digits[(packed[..., None] >> shifts) & 0xF].reshape(len(blocks), block_beats, sy * 5)
        words[pol] = text

    lines = []
    for index, block in enumerate(blocks):
        sof, position = block["sof"], block["sof_pos"]
        for beat in range(block_beats):
            here = int(sof) and beat * sy <= position < (beat + 1) * sy
            lines.append(f"{index} {beat} {int(here)} {position - beat * sy if here else 0} "
                         f"{int(block['qam16'])} {words['x'][index, beat].tobytes().decode()} "
                         f"{words['y'][index, beat].tobytes().decode()}")
    return lines


# Per-block and per-group model events behind the CNT_* and STATUS bits that check.py compares
BLOCK_EVENTS = ("cycle_slip", "cd_swap_done", "mimo_swap_done", "frame_event", "frame_miss_event", "update_event",
                "frame_loss_event", "eq_lock", "frame_lock", "ovf_event", "slip_x", "slip_y", "det_first", "det_tag",
                "det_drop", "hest_start", "mimo_eq_lock", "qam16", "los", "tr_repeat_event", "hest_drop",
                "hest_refuse", "hest_reason")
GROUP_EVENTS = ("clip_xi", "clip_xq", "clip_yi", "clip_yq", "clip_status", "los_event")

# Causes of the end of an estimate (rk_model.upd), written as their index in the hest_reason column
HEST_REASONS = (None, "window", "eq", "conf", "freeze", "abort", "ring", "late", "report")


def event_value(entry, name):
    if name == "hest_reason":
        return HEST_REASONS.index(entry.get(name))
    return int(entry.get(name, 0))


def event_lines(records):
    """One line per block, then one per group, as check.py reads them back with read_model_events."""
    lines = [" ".join(("block",) + BLOCK_EVENTS), " ".join(("group",) + GROUP_EVENTS)]
    lines += ["b " + " ".join(str(event_value(entry, name)) for name in BLOCK_EVENTS) for entry in records["status"]]
    lines += ["g " + " ".join(str(int(value)) for value in (*group["clip_count"], group["clip_status"],
                                                            group["los_event"])) for group in records["groups"]]
    return lines


def save_corrected(path, blocks):
    """Corrected symbols of every rk_cpr output block, with the slip offset and the quarter turns of the line."""
    symbols = np.array([[block[f"{pol}_re"] + 1j * block[f"{pol}_im"] for pol in "xy"] for block in blocks],
                       dtype=np.complex64)
    offsets = np.array([[block[f"offset_{pol}"] for pol in "xy"] for block in blocks], dtype=np.int8)
    turns = np.array([[block[f"fix_{pol}"] for pol in "xy"] for block in blocks], dtype=np.int8)
    np.savez_compressed(path, symbols=symbols, offsets=offsets, turns=turns)


def save_units(path, records):
    """Equalizer input and output, frame position at rk_cpr's output and frequency words of the model by block."""
    fields = {"eq": ("x_re", "x_im", "y_re", "y_im"), "ti": ("tx_re", "tx_im", "ty_re", "ty_im")}
    streams = {name: np.array([[np.asarray(block[field]) for field in names] for block in records["mimo"]],
                              dtype=np.int16) for name, names in fields.items()}
    corrected = np.array([[block["tag"], block["frame_lock"], block["frame_sym"], block["frame_ref_tag"]]
                          for block in records["cpr"]], dtype=np.int64)
    words = np.array([[index, entry["freq"][1], entry["freq"][0]] for index, entry in enumerate(records["status"])
                      if entry["freq"] is not None], dtype=np.int64).reshape(-1, 3)
    np.savez_compressed(path, eq_tags=np.array([block["tag"] for block in records["mimo"]]), cp=corrected,
                        words=words, **streams)


def capture_estimates():
    """Keep the block, H words, weights and flags of every training-derived estimate that the model forms."""
    from rk_model import chain, hest

    kept = []
    current = [0]
    original_block = chain.Chain._block
    original = hest.new_weights

    def counted_block(self, block, records):
        current[0] = len(records["status"])
        return original_block(self, block, records)

    def new_weights(h_re, h_im, previous_re, previous_im, **options):
        result = original(h_re, h_im, previous_re, previous_im, **options)
        kept.append((current[0], np.array(h_re), np.array(h_im), result, options.get("advance")))
        return result

    chain.Chain._block = counted_block
    hest.new_weights = new_weights
    return kept


# Keys of rk_upd's block result that every model gives, so any other key names the route or error of a snapshot
UPD_RESULT_KEYS = ("tag", "snapshot", "write", "update_event", "swap_req", "swap_train", "hest_drop",
                   "hest_refuse", "hest_reason")


def output_pairing(outputs, tag, sym):
    """(crossed, phase of output Y against output X in rad) over the training that starts at symbol sym of tag.

    Each output is multiplied by the conjugate training that it carries, so the carrier, common to both outputs,
    cancels in the product of the two.
    """
    blocks = [outputs.get((tag + step) & 0xFF) for step in range(3)]
    if any(block is None for block in blocks):
        return None
    x = np.concatenate([block[0] for block in blocks])[sym:sym + channel.TRAIN_SYMBOLS]
    y = np.concatenate([block[1] for block in blocks])[sym:sym + channel.TRAIN_SYMBOLS]
    train_x, train_y = (np.conj(channel.frame_reference(pol)[0]) for pol in (0, 1))
    matched = np.sum(y * train_y * np.conj(x * train_x))
    crossed = np.sum(y * train_x * np.conj(x * train_y))
    pairing = crossed if abs(crossed) > abs(matched) else matched
    return bool(abs(crossed) > abs(matched)), float(np.angle(pairing))


def record_update_route():
    """Log what the update cases read from the model, block by block.

    Snapshots with any route or error that rk_upd's result names, the update lock of the specification on
    rk_cpr's blocks ahead of the slip delay line, detection reports with the pairing and phase of the outputs
    over their training, tracker captures, row exchanges, the tracker capture at every weight swap and the error
    of every carrier job.
    """
    from rk_model import chain, mimo, upd

    log = dict(snapshots=[], update_lock=[], reports=[], captures=[], exchanges=[], swaps=[], carrier=[])
    state = dict(index=0, lock=upd.UpdateLock(), outputs={})
    block_step = chain.Chain._block
    upd_process = upd.Upd.process
    upd_detection = upd.Upd.detection
    mimo_process = mimo.Mimo.process
    mimo_capture = mimo.Mimo.capture
    mimo_exchange = mimo.Mimo.exchange
    carrier_frames = upd.carrier_frames

    def counted_block(self, block, records):
        state["index"] = len(records["status"])
        result = block_step(self, block, records)

        # Judge the update lock on the block that rk_cpr finished ahead of its line
        core = self.cpr.core
        if core is not None:
            symbols = [(core["x_re"], core["x_im"]), (core["y_re"], core["y_im"])]
            locked = state["lock"].block(core["tag"], symbols, (core["dec_x"], core["dec_y"]), core["frame_lock"],
                                         core["frame_sym"], core["frame_ref_tag"], core["qam16"],
                                         frame_conf=core["frame_conf"])
            log["update_lock"].append([state["index"], int(core["tag"]), int(locked), int(core["frame_lock"])])
        return result

    def process(self, tag, *args, **kwargs):
        out = upd_process(self, tag, *args, **kwargs)
        if out["snapshot"]:
            named = {key: value for key, value in out.items() if key not in UPD_RESULT_KEYS
                     and isinstance(value, (bool, int, str, np.integer, np.bool_))}
            log["snapshots"].append(dict(index=state["index"], tag=int(tag) & 0xFF,
                                         err_mode=int(kwargs.get("err_mode", 0)),
                                         **{key: value if isinstance(value, str) else int(value)
                                            for key, value in named.items()}))
        return out

    def detection(self, found, *args, **kwargs):
        started = upd_detection(self, found, *args, **kwargs)
        if found["det_valid"]:
            pairing = output_pairing(state["outputs"], int(found["det_tag"]) & 0xFF, int(found["det_sym"]))
            log["reports"].append(dict(index=state["index"], tag=int(found["det_tag"]) & 0xFF,
                                       sym=int(found["det_sym"]), started=bool(started),
                                       crossed=None if pairing is None else pairing[0],
                                       phase=None if pairing is None else pairing[1]))
        return started

    def equalize(self, tag, *args, **kwargs):
        captured = -1 if self.captured is None else int(self.captured[0])
        ready = self.preset_acc is not None
        eq = mimo_process(self, tag, *args, **kwargs)
        outputs = state["outputs"]
        outputs[int(tag) & 0xFF] = (np.asarray(eq["x_re"]) + 1j * np.asarray(eq["x_im"]),
                                    np.asarray(eq["y_re"]) + 1j * np.asarray(eq["y_im"]))
        outputs.pop((int(tag) - 64) & 0xFF, None)
        if eq["swap_done"]:
            log["swaps"].append(dict(index=state["index"], tag=int(tag) & 0xFF, captured=captured,
                                     ready=bool(ready)))
        return eq

    def capture(self, tag, **options):
        mimo_capture(self, tag, **options)
        log["captures"].append(dict(index=state["index"], tag=int(tag) & 0xFF, held=self.captured is not None))

    def exchange(self, tag):
        mimo_exchange(self, tag)
        log["exchanges"].append(dict(index=state["index"], tag=int(tag) & 0xFF))

    def frames(core, snapshot, decided, *args, **kwargs):
        # Keep the error that the model gives each carrier job, with the block of its snapshot
        tag = int(core["tag"]) & 0xFF
        log["carrier"].append(dict(index=state["index"] - ((state["index"] - tag) & 0xFF), tag=tag,
                                   decision=int(bool(decided))))
        return carrier_frames(core, snapshot, decided, *args, **kwargs)

    chain.Chain._block = counted_block
    upd.Upd.process = process
    upd.carrier_frames = frames
    upd.Upd.detection = detection
    mimo.Mimo.process = equalize
    mimo.Mimo.capture = capture
    mimo.Mimo.exchange = exchange
    return log


def save_update_route(path, log, status):
    """Write the log with the NCO offset, frame lock and confirmed frame lock of every block."""
    log = dict(log, nco_step=[int(entry.get("nco_step", 0)) for entry in status],
               frame_lock=[int(entry["frame_lock"]) for entry in status],
               frame_conf=[int(entry["frame_conf"]) for entry in status])
    path.write_text(json.dumps(log, default=lambda value: value.item() if hasattr(value, "item") else str(value)))


def estimate_swaps(records, kept):
    """Block of the swap that carried the weights of each estimate, -1 for an estimate never swapped in."""
    swaps = [index for index, entry in enumerate(records["status"]) if entry["mimo_swap_done"]]
    blocks = []
    for _, _, _, (w_re, w_im, _), _ in kept:
        block = -1
        for index, (bank_re, bank_im) in zip(swaps, records["weights"][1:]):
            if np.array_equal(np.asarray(bank_re), w_re) and np.array_equal(np.asarray(bank_im), w_im):
                block = index
        blocks.append(block)
    return swaps, blocks


def save_estimate(path, records, kept):
    """Every estimate with the block that formed it and the block of its swap, the last one also alone.

    swap_block is the swap of the last estimate (-1 if none). The LLR stream trails the model blocks by
    llr_delay, so a check can find the estimates that came before a given LLR block. refused holds the blocks
    at which an estimate was refused because the link had locked.
    """
    refused = np.array([index for index, entry in enumerate(records["status"]) if entry.get("hest_refuse")],
                       dtype=np.int64)
    if not kept:
        np.savez_compressed(path, swap_block=-1, refused=refused,
                            llr_delay=len(records["status"]) - len(records["llr"]))
        return -1
    swaps, blocks = estimate_swaps(records, kept)
    _, h_re, h_im, (w_re, w_im, flags), _ = kept[-1]
    np.savez_compressed(path, swap_block=blocks[-1], h_re=h_re, h_im=h_im, w_re=w_re, w_im=w_im, flags=flags,
                        all_formed=np.array([entry[0] for entry in kept]), all_swaps=np.array(blocks),
                        all_h_re=np.stack([entry[1] for entry in kept]),
                        all_h_im=np.stack([entry[2] for entry in kept]),
                        all_w_re=np.stack([entry[3][0] for entry in kept]),
                        all_w_im=np.stack([entry[3][1] for entry in kept]),
                        all_flags=np.stack([entry[3][2] for entry in kept]),
                        all_advance=np.array([0 if entry[4] is None else int(entry[4]) for entry in kept]),
                        all_turned=np.array([entry[4] is not None for entry in kept]),
                        model_swaps=np.array(swaps, dtype=np.int64), refused=refused,
                        llr_delay=len(records["status"]) - len(records["llr"]))
    return blocks[-1]


def kept_estimates(case):
    """True for a case whose checks read the training-derived estimates of the model (model_hest.npz)."""
    entry = CASES[case]
    return bool(entry.get("hest_swap") or entry.get("fold_check") or entry.get("hest_reference"))


def save_reference(path, adc, controls):
    """Locks, frame losses and LLRs of the model on the same samples with UPD_CFG.HEST_EN = 0."""
    blocks = model_blocks(adc, dict(controls, hest=0), [], record=("llr",))
    status = model_blocks.status
    locks = {name: np.array([int(entry.get(name, 0)) for entry in status], dtype=np.int8)
             for name in ("frame_lock", "frame_conf", "eq_lock", "mimo_eq_lock", "frame_loss_event")}
    count = len(blocks)
    np.savez_compressed(path, llr_delay=len(status) - count,
                        llr_x=np.array([block["llr_x"] for block in blocks], dtype=np.int8).reshape(count, 120, 4),
                        llr_y=np.array([block["llr_y"] for block in blocks], dtype=np.int8).reshape(count, 120, 4),
                        sof=np.array([int(block["sof"]) for block in blocks], dtype=np.int8),
                        sof_pos=np.array([int(block["sof_pos"]) for block in blocks], dtype=np.int16), **locks)
    for name in ("frame_lock", "eq_lock"):
        edges = np.flatnonzero(np.diff(np.concatenate([[0], locks[name]])))
        print(f"model with HEST_EN = 0: {name.replace('_', ' ')} edges at blocks {edges.tolist()[:12]}", flush=True)
    print(f"model with HEST_EN = 0: frame losses at blocks {np.flatnonzero(locks['frame_loss_event']).tolist()}",
          flush=True)


def first_events(status):
    """First confirmation, the first detection that it confirms with its training block, and the first frame lock.

    An earlier first detection that was dropped is passed over.
    """
    def first(name):
        return next((index for index, entry in enumerate(status) if entry.get(name)), None)

    confirm = first("frame_event")
    detections = [index for index, entry in enumerate(status[:confirm]) if entry.get("det_first")]
    detection = detections[-1] if detections else None
    training = None if detection is None else detection - (detection - status[detection]["det_tag"]) % 256
    return dict(detection=detection, training=training, confirm=confirm, lock=first("frame_lock"))


def place_events(name, config, controls, record=("llr",)):
    """Channel and plan changes that put the event of a placed case where the model acquires the plain channel.

    The plain run is kept in place_events.plain as (config, tx, records), for a case whose placement leaves the
    channel as it is.
    """
    kind = CASES[name]["place"]
    tx = channel_output(config)
    blocks = model_blocks(tx.adc, controls, [], record=record)
    place_events.plain = (config, tx, model_blocks.records)
    found = first_events(model_blocks.status)
    print(f"{name}: plain channel, model first detection at block {found['detection']} (training block "
          f"{found['training']}), confirmation at {found['confirm']}, frame lock at {found['lock']}", flush=True)
    if None in found.values():
        raise SystemExit(f"{name}: the model does not acquire the plain channel, so the event cannot be placed")
    if kind == "reset":
        event = (found["detection"] + found["confirm"]) // 2 - SYNC_LEAD_BLOCKS
        return config, dict(event_block=event)
    if kind == "los":
        # Count from the confirmed lock, because a lock taken at the first detection comes before it
        start = max(found["lock"], found["confirm"] + LOCK_APPLY_BLOCKS) + LOS_AFTER_LOCK
        return replace(config, los=((start * 160, LOS_BLOCKS * 160, 0.0),)), {}
    if kind == "los_detect":
        start = found["detection"] + LOCK_APPLY_BLOCKS + LOS_AFTER_DETECT
        return replace(config, los=((start * 160, LOS_DETECT_BLOCKS * 160, 0.0),)), {}
    if kind in ("freeze_take", "freeze_refuse"):
        target = found["training"] + (1 if kind == "freeze_take" else -FREEZE_EARLY_BLOCKS)
        return config, dict(event_block=target - FREEZE_LEAD_BLOCKS)
    if kind == "blank":
        # Blank the training that the first check after the confirmation expects, one frame after it
        expected = (found["confirm"] - 2 + FRAME) * channel.BLOCK_SYMBOLS
        seen = [index * channel.BLOCK_SYMBOLS + int(block["sof_pos"]) for index, block in enumerate(blocks)
                if block["sof"]]
        symbol = min(seen, key=lambda value: abs(value - expected)) - LLR_DELAY
        starts = np.flatnonzero(tx.frame_index == 0)
        number = int(np.argmin(np.abs(starts - symbol)))
        return replace(config, blank_trainings=(number,)), {}
    if kind == "blank_confirm":
        # Blank the training one frame after the first detection that the model confirms, so that detection is
        # dropped and the next training starts the estimate
        starts = np.flatnonzero(tx.frame_index == 0)
        number = int(np.argmin(np.abs(starts - found["training"] * channel.BLOCK_SYMBOLS))) + 1
        return replace(config, blank_trainings=(number,)), {}
    if kind == "exchange":
        # Leave out the third and fourth trainings after the first detection that the model confirms, so that
        # with SYNC_CFG.MISS_LIMIT 1 frame lock falls and the search runs while the estimate is in flight, and
        # send a crossed decoy whose exchange block lands EXCHANGE_BEFORE_SWAP blocks before the swap
        starts = np.flatnonzero(tx.frame_index == 0)
        number = int(np.argmin(np.abs(starts - found["training"] * channel.BLOCK_SYMBOLS)))
        block = found["training"] + PRESET_SWAP_BLOCKS - EXCHANGE_BEFORE_SWAP - EXCHANGE_BLOCKS - 2
        decoy = block * channel.BLOCK_SYMBOLS + 60 - LLR_DELAY
        return replace(config, blank_trainings=(number + 3, number + 4), false_training=decoy,
                       false_crossed=True), {}
    raise SystemExit(f"{name}: unknown placement {kind}")


def model_sources_digest():
    """Hash of the model sources, which every cached run depends on."""
    digest = hashlib.sha256()
    sources = sorted((ROOT / "dv" / "model").rglob("*.py")) + [Path(__file__).resolve()]
    for path in sources:
        if "tests" not in path.parts:
            digest.update(path.read_bytes())
    return digest.hexdigest()


def channel_output(config):
    """channel.generate(config), shared through VECTOR_CACHE by the cases with the same channel."""
    cache_root = os.environ.get("VECTOR_CACHE")
    if not cache_root:
        return channel.generate(config)

    # Hold the lock while generating, so a case on the same channel waits instead of repeating the work
    key = hashlib.sha256((repr(asdict(config)) + model_sources_digest()).encode()).hexdigest()[:16]
    folder = Path(cache_root) / "channels"
    folder.mkdir(parents=True, exist_ok=True)
    path = folder / f"{key}.pkl"
    with open(folder / f"{key}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if path.exists():
            print(f"channel: reused from {path}", flush=True)
            with open(path, "rb") as handle:
                return pickle.load(handle)
        # Leave out the field and the symbols, which the vectors never use, to keep the cache small
        tx = replace(channel.generate(config), field=None, symbols=None)
        staging = path.with_suffix(".tmp")
        with open(staging, "wb") as handle:
            pickle.dump(tx, handle, protocol=pickle.HIGHEST_PROTOCOL)
        staging.rename(path)
        return tx


def write_lines(path, lines):
    path.write_text("\n".join(lines) + "\n")


# Files that differ between cases with the same model run
CASE_FILES = ("started.txt", "plan.txt")


def model_key(config, controls, plan, args):
    """Hash of every input of the channel and the model run, and of their sources."""
    digest = hashlib.sha256()
    digest.update(repr(asdict(config)).encode())
    digest.update(repr({name: np.asarray(value).tolist() for name, value in sorted(controls.items())}).encode())
    digest.update(repr((plan["tap_read"], plan["stuff_on_training"], args.lane_samples, args.block_beats)).encode())

    # Placed cases keep their placement with the vectors
    digest.update(repr(CASES[args.case].get("place")).encode())

    # The estimate kept for the checks depends on the length of the run
    if kept_estimates(args.case):
        digest.update(repr(plan["blocks"] + plan["event_block"]).encode())
    digest.update(model_sources_digest().encode())
    return digest.hexdigest()[:16]


def reuse_vectors(out, cache, case):
    """Copy the vectors of an earlier case with the same model run; False if there is none."""
    if not (cache / "done.txt").exists():
        return False
    for path in cache.iterdir():
        if path.name not in CASE_FILES + ("done.txt",):
            shutil.copy2(path, out / path.name)
    print(f"{case}: model run reused from {(cache / 'done.txt').read_text().strip()}, vectors in {cache}", flush=True)
    return True


def keep_vectors(out, cache, case, names):
    """Store this case's vectors for later cases with the same model run."""
    staging = cache.with_name(cache.name + ".tmp")
    shutil.rmtree(staging, ignore_errors=True)
    staging.mkdir(parents=True)
    for name in names:
        shutil.copy2(out / name, staging / name)
    (staging / "done.txt").write_text(f"{case}\n")
    staging.rename(cache)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--lane-samples", type=int, required=True)
    parser.add_argument("--block-beats", type=int, required=True)
    parser.add_argument("--case", default="awgn_16qam")
    args = parser.parse_args()
    if (args.lane_samples, args.block_beats) not in ((160, 1), (16, 4)):
        raise SystemExit("LANE_SAMPLES and BLOCK_BEATS must be 160/1 or 16/4")
    out = Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    started = time.time()
    (out / "started.txt").write_text(f"{int(started)}\n")

    plan = case_plan(args.case)
    plan["max_cycles"] = max_cycles(plan, args.lane_samples)
    plan["progress"] = 2000 if args.lane_samples == 16 else 500
    config = case_channel(args.case)
    print(f"{args.case}: {config.symbols} symbols, {config.modulation}, Es/N0 {config.esn0_db} dB, "
          f"CD memory {config.cd_memory} samples", flush=True)

    # Channel and CD banks
    cd_re, cd_im = cd_bank(config, plan)
    controls = bring_up_controls(plan, cd_re, cd_im)

    # Cases that differ only in their run-time commands share one model run. With
    # VECTOR_CACHE set, the first of them stores its vectors and the others wait for them.
    cache_root = os.environ.get("VECTOR_CACHE")
    if cache_root:
        cache = Path(cache_root) / model_key(config, controls, plan, args)
        cache.parent.mkdir(parents=True, exist_ok=True)
        lock = open(cache.with_name(cache.name + ".lock"), "w")
        fcntl.flock(lock, fcntl.LOCK_EX)
        if reuse_vectors(out, cache, args.case):
            if (out / "model_plan.txt").exists():
                plan.update({key: int(value) for key, value in
                             (line.split() for line in (out / "model_plan.txt").read_text().split("\n") if line)})
            write_lines(out / "plan.txt", [f"{key} {value}" for key, value in plan.items() if key in PLAN_KEYS])
            print(f"plan: {plan}", flush=True)
            print(f"gen done in {time.time() - started:.0f} s", flush=True)
            return 0

    # Choose the model records before the placement run, so that run can stand for the main one
    estimates = kept_estimates(args.case)
    record = ("llr", "groups", "weights", "trk") if plan["tap_read"] else ("llr", "groups")
    if CASES[args.case].get("slips"):
        record += ("cpr",)
    if estimates:
        record += ("weights",)
    if CASES[args.case].get("withdraw"):
        record += ("mimo", "cpr")
    hooked = estimates or CASES[args.case].get("upd_record")

    placed = {}
    plain = None
    if CASES[args.case].get("place"):
        config, placed = place_events(args.case, config, controls, record)
        plan.update(placed)
        plain = place_events.plain
        print(f"placed: {placed}, channel {CASES[args.case]['place']} {config.los or config.blank_trainings or ''}",
              flush=True)

    if plan["stuff_on_training"]:
        config, tx, blocks, status = steer_stuff(config, plan, controls,
                                                 event=CASES[args.case].get("train_event", "stuff_event"))
    else:
        if plain is not None and plain[0] == config and not hooked:
            # Take the placement run as the main run, because the placement left the channel as it was
            tx = plain[1]
            model_blocks.records = plain[2]
            model_blocks.status = plain[2]["status"]
            blocks = plain[2]["llr"]
            print("model: the placement run on the same channel is the main run", flush=True)
        else:
            tx = channel_output(config)

            # Run the same samples without the H path first, because capture_estimates hooks the chain
            if CASES[args.case].get("hest_reference"):
                save_reference(out / "model_hest_off.npz", tx.adc, controls)
            if estimates:
                kept = capture_estimates()
            if CASES[args.case].get("upd_record"):
                update_log = record_update_route()
            blocks = model_blocks(tx.adc, controls, [], record=record)
        if plan["flow"] == FLOW_MATCHED_SWAP:
            read, word, swap = plan_matched_swap(model_blocks.status, len(blocks))
            plan.update(mf_read_block=read, mf_freq_word=word, mf_swap_block=swap)
            matched = matched_table(config, plan, word)
            print(f"matched-filter swap: FREQ read at block {read} gives {word} "
                  f"({word * MF_WORD_UNIT * config.baud / 1e9:.4f} GHz), swap planned at block {swap}", flush=True)
            blocks = model_blocks(tx.adc, controls, matched_swap_events(plan, matched), record=record)
        if estimates:
            save_estimate(out / "model_hest.npz", model_blocks.records, kept)
            _, swaps = estimate_swaps(model_blocks.records, kept)
            for (formed, _, _, (_, _, flags), _), swap in zip(kept, swaps):
                print(f"model: training-derived estimate formed at block {formed} with {int(np.sum(flags))} flagged "
                      f"bins, " + (f"swapped in at block {swap}" if swap >= 0 else "never swapped in"), flush=True)
        if CASES[args.case].get("upd_record"):
            save_update_route(out / "model_upd.json", update_log, model_blocks.status)
        status = model_blocks.status
    print(f"channel: {tx.adc.shape[1]} samples per lane, {tx.clipped} clipped, frame offset "
          f"{config.frame_offset}", flush=True)
    print(f"model: {len(blocks)} LLR blocks", flush=True)
    write_lines(out / "adc.hex", adc_lines(tx.adc, args.lane_samples))
    np.savez_compressed(out / "channel.npz", adc=tx.adc, bits=tx.bits, payload=tx.payload,
                        frame_index=tx.frame_index, config=np.array(repr(asdict(config))))
    (out / "frame_offset.txt").write_text(f"{config.frame_offset}\n")
    write_lines(out / "cd_table.hex", cd_words(cd_re, cd_im))
    if plan["flow"] == FLOW_MATCHED_SWAP:
        write_lines(out / "cd_table_alt.hex", cd_words(*matched))
    else:
        write_lines(out / "cd_table_alt.hex", cd_words(*rotate_j(cd_re, cd_im)))

    write_lines(out / "plan.txt", [f"{key} {value}" for key, value in plan.items() if key in PLAN_KEYS])
    print(f"plan: {plan}", flush=True)
    if plan["flow"] == FLOW_MATCHED_SWAP:
        write_lines(out / "model_plan.txt", [f"{key} {plan[key]}" for key in
                                             ("mf_read_block", "mf_freq_word", "mf_swap_block")])
    if CASES[args.case].get("place"):
        write_lines(out / "model_plan.txt", [f"{key} {value}" for key, value in placed.items()])
        (out / "model_channel.txt").write_text(json.dumps(dict(los=[list(item) for item in config.los],
                                                               blank_trainings=list(config.blank_trainings),
                                                               false_training=config.false_training,
                                                               false_crossed=config.false_crossed)) + "\n")

    # Expected LLRs with the planned swap only, and the timing-recovery events per block for the counters
    write_lines(out / "expect.hex", expect_lines(blocks, args.block_beats))
    write_lines(out / "model_tr.txt", [f"{int(s['stuff_event'])} {int(s['tr_slip_event'])} "
                                       f"{int(s.get('cycle_slip', 0))} {int(s['ovf_event'])}" for s in status])
    write_lines(out / "model_events.txt", event_lines(model_blocks.records))
    if CASES[args.case].get("slips"):
        save_corrected(out / "model_cpr.npz", model_blocks.records["cpr"])
    if CASES[args.case].get("withdraw"):
        save_units(out / "model_units.npz", model_blocks.records)

    # First block of each lock in the model, for the acquisition report
    locks = []
    for name in ("frame_lock", "eq_lock"):
        first = next((index for index, entry in enumerate(status) if entry[name]), None)
        locks.append(f"{name} {'never' if first is None else first}")
        print(f"model {name.replace('_', ' ')}: " + ("never" if first is None else f"block {first}"), flush=True)
    write_lines(out / "model_lock.txt", locks)

    # Monitor registers after every block, and the weights and tracker matrices for the tap readout
    records = model_blocks.records
    write_lines(out / "model_mon.txt", [
        f"{entry['tag']} {entry['pilot_errors'][0]} {entry['pilot_errors'][1]} {int(entry['cpr_lock'])} " +
        " ".join(f"{name}={value}" for name, value in entry["registers"].items()) for entry in records["mon"]])
    if plan["tap_read"]:
        weights = np.array([np.stack(bank) for bank in records["weights"]], dtype=np.int64)
        trk = np.array([np.stack([re, im]) for _, re, im in records["trk"]], dtype=np.int64)
        np.savez_compressed(out / "model_taps.npz", weights=weights, trk=trk,
                            trk_tags=np.array([tag for tag, _, _ in records["trk"]]))
        print(f"model: {len(weights) - 1} weight swaps, {len(trk)} tracker matrices", flush=True)

    if cache_root:
        names = ["adc.hex", "channel.npz", "frame_offset.txt", "cd_table.hex", "cd_table_alt.hex", "expect.hex",
                 "model_tr.txt", "model_events.txt", "model_lock.txt", "model_mon.txt"]
        names += ["model_taps.npz"] if plan["tap_read"] else []
        names += ["model_cpr.npz"] if CASES[args.case].get("slips") else []
        names += ["model_units.npz"] if CASES[args.case].get("withdraw") else []
        names += ["model_hest.npz"] if estimates else []
        names += ["model_hest_off.npz"] if CASES[args.case].get("hest_reference") else []
        names += ["model_upd.json"] if CASES[args.case].get("upd_record") else []
        names += ["model_plan.txt"] if plan["flow"] == FLOW_MATCHED_SWAP or placed else []
        names += ["model_channel.txt"] if CASES[args.case].get("place") else []
        keep_vectors(out, cache, args.case, names)
    print(f"gen done in {time.time() - started:.0f} s", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
