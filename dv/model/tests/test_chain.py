"""Receiver chain model tests"""

import numpy as np
import pytest

import rk_channel
from rk_model import chain, cpr


@pytest.fixture(scope="module")
def qpsk_run():
    config = rk_channel.ChannelConfig(modulation="qpsk", symbols=3 * 15360 + 2400 + 120 * cpr.DELAY_BLOCKS, esn0_db=20.0, seed=3)
    out = rk_channel.generate(config)
    print(f"chain: {out.adc.shape[1]} ADC samples per lane")
    model = chain.Chain(cd_bank0=rk_channel.cd_table(0.0))
    return out, model.run(*out.adc)


def test_block_accounting(qpsk_run):
    out, records = qpsk_run
    blocks = len(records["tr"])
    groups = len(records["groups"])
    stuffs = sum(s["stuff_event"] for s in records["status"])
    slips = sum(s["tr_slip_event"] for s in records["status"])
    print(f"chain: {groups} groups, {blocks} blocks, {stuffs} stuffs, {slips} slips")
    tags = [b["tag"] for b in records["tr"]]
    assert tags == [i & 0xFF for i in range(blocks)]
    assert [b["tag"] for b in records["llr"]] == tags[:-1 - cpr.DELAY_BLOCKS]
    assert len(records["cdc"]) == len(records["mimo"]) == blocks

    # Interpolants in equal samples read, so the read base moved by the net stuffs
    assert abs(groups * 160 - (blocks * 160 + stuffs - slips)) < 170


def test_frame_lock_and_sideband(qpsk_run):
    _, records = qpsk_run
    status = records["status"]
    events = [i for i, s in enumerate(status) if s["frame_event"]]
    assert events and events[0] < 4 * 128
    locked = next(i for i, s in enumerate(status) if s["frame_lock"])
    confirmed = next(i for i, s in enumerate(status) if s["frame_conf"])
    assert confirmed == events[0] + 25
    assert locked == confirmed - 128
    starts = [(i, llr["sof_pos"]) for i, llr in enumerate(records["llr"]) if llr["sof"]]
    print(f"chain: frame events {events}, lock from block {locked}, frame starts {starts}")
    assert starts
    for block, position in starts:
        assert block > locked and 0 <= position < 120


def test_llr_format(qpsk_run):
    _, records = qpsk_run
    llr = np.stack([b["llr_x"] for b in records["llr"]])
    assert llr.shape[1:] == (120, 4)
    assert llr.min() >= -15 and llr.max() <= 15
    assert np.all(llr[..., 2:] == 0)
    assert not any(b["qam16"] for b in records["llr"])


def test_joint_swap_and_reset():
    rng = np.random.default_rng(27)
    lanes = rng.integers(-40, 40, (4, 160 * 30))
    ones = (np.full(256, 4096), np.zeros(256, dtype=np.int64))
    halves = (np.full(256, 2048), np.zeros(256, dtype=np.int64))
    model = chain.Chain(cd_bank0=ones, cd_bank1=halves)
    w_re, w_im = np.zeros((4, 256), dtype=np.int64), np.zeros((4, 256), dtype=np.int64)
    w_re[0] = w_re[3] = 2048
    events = [{"at": 0, "kind": "w_write", "entry": e, "bins": np.arange(256), "re": w_re[e], "im": w_im[e]}
              for e in range(4)]
    # The command is placed where rk_tr would still be a few blocks behind the model
    events += [{"at": 160 * 14, "kind": "cd_swap", "tag": 10}, {"at": 160 * 14, "kind": "mimo_swap", "tag": 10},
               {"at": 160 * 20, "kind": "dp_reset", "restart": 160 * 22}]
    records = model.run(*lanes, events=events)
    banks = [s["bank"] for s in records["cdc"]]
    done = [s["tag"] for s in records["status"] if s["mimo_swap_done"]]
    print(f"chain: banks {banks}")
    assert banks[:10] == [0] * 10 and banks[10:19] == [1] * 9
    assert done == [10]
    assert records["mimo"][9]["trk_re"].tolist() == [4096, 0, 0, 4096]

    # After the datapath reset the tags restart and the CD bank is kept
    tags = [b["tag"] for b in records["tr"]]
    restart = tags.index(0, 1)
    assert banks[restart] == 1
    assert restart == 19 or restart == 20


def test_elastic_overflow_beyond_contract():
    # A line 600 ppm fast slips once every few blocks and fills the full-width store
    lanes = np.zeros((4, 160 * 2400), dtype=np.int64)
    model = chain.Chain(elastic=True, record=("tr",))
    model.tr.queue[0] = -8389
    model.tr.cfg["acq_log2"] = 15

    # Only the elastic stage is under test, so the blocks stop at rk_tr
    model._block = lambda block, records: records["tr"].append(block)
    blocks = model.run(*lanes)["tr"]
    slips = [i for i, b in enumerate(blocks) if b["slip"]]
    overflows = [i for i, b in enumerate(blocks) if b["restart"]]
    print(f"chain: {len(blocks)} blocks, {len(slips)} slips, overflow at blocks {overflows}")
    assert overflows
    net = sum(1 for i in slips if i < overflows[0])
    assert 157 <= net <= 160
    assert blocks[overflows[0]]["delta"] == 0


def test_elastic_matches_eager_without_overflow():
    rng = np.random.default_rng(29)
    lanes = rng.integers(-40, 40, (4, 160 * 60))
    first = chain.Chain(elastic=True, record=("tr",)).run(*lanes)["tr"]
    second = chain.Chain(record=("tr",)).run(*lanes)["tr"]
    count = min(len(first), len(second))
    assert count > 50
    for a, b in zip(first[:count], second[:count]):
        assert np.array_equal(a["x_re"], b["x_re"]) and a["tag"] == b["tag"]


def test_counters(qpsk_run):
    _, records = qpsk_run
    counts = chain.counters(records)
    print(f"chain: counters {counts}")
    assert counts["CNT_BLOCK"] == len(records["tr"])
    assert counts["CNT_FRAME"] == sum(s["frame_event"] for s in records["status"]) >= 1
    assert counts["CNT_UPDATE"] >= 1 and counts["CNT_MIMO_SWAP"] >= 1


def test_mode_commit_at_tag():
    rng = np.random.default_rng(30)
    lanes = rng.integers(-40, 40, (4, 160 * (40 + cpr.DELAY_BLOCKS)))
    model = chain.Chain(cd_bank0=(np.full(256, 4096), np.zeros(256, dtype=np.int64)))
    events = [{"at": 160 * 20, "kind": "commit", "tag": 22, "values": {"mode_qam16": 1, "fft_scale_cd_fwd": 0x56}}]
    records = model.run(*lanes, events=events)
    modes = [b["qam16"] for b in records["llr"]]
    scales = [s["scale"] for s in records["cdc"]]
    assert modes.index(True) == 22 and all(modes[22:])
    assert scales.index(0x56) == 22
    assert [m["qam16"] for m in records["mimo"]].index(True) == 22


def test_llr_beats(qpsk_run):
    _, records = qpsk_run
    full = chain.llr_beats(records, 1)
    reduced = chain.llr_beats(records, 4)
    assert len(reduced) == 4 * len(full)
    for index, beat in enumerate(full):
        joined = np.concatenate([reduced[4 * index + b]["llr_x"] for b in range(4)])
        assert np.array_equal(joined, beat["llr_x"])
        starts = [r["sof_pos"] + 30 * r["beat"] for r in reduced[4 * index:4 * index + 4] if r["sof"]]
        assert starts == ([beat["sof_pos"]] if beat["sof"] else [])


def test_loss_of_signal_freezes_and_releases():
    rng = np.random.default_rng(31)
    lanes = np.clip(np.round(rng.normal(scale=30, size=(4, 160 * 120))), -128, 127).astype(np.int64)
    lanes[:, 160 * 50:160 * 80] = 0
    records = chain.Chain(record=("mimo", "groups", "status")).run(*lanes)
    raised = [g for g, group in enumerate(records["groups"]) if group["los_event"]]
    status = [group["los_status"] for group in records["groups"]]
    print(f"chain: loss of signal raised at groups {raised}")
    assert raised == [57]
    assert status.index(False, 58) == 87
    frozen = [i for i, s in enumerate(records["status"]) if s["los"]]
    matrices = [records["mimo"][i]["trk_re"].tolist() for i in frozen]
    assert frozen and all(m == matrices[0] for m in matrices)
    assert chain.counters(records)["CNT_LOS"] == 1


def test_defaults_match_register_resets():
    from rk_model import ctl, tr

    # Match every key of DEFAULT_CFG to its register field
    fields = {}
    for register, entry in ctl.REGISTERS.items():
        for name, _, _, reset, _ in entry["fields"]:
            fields[f"{register}_{name}".lower()] = reset or 0
    for key, value in chain.DEFAULT_CFG.items():
        assert key in fields, key
        assert value == fields[key], key
    for key, value in tr.DEFAULT_CFG.items():
        assert value == fields["tr_cfg_" + key], key
