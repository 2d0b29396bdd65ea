"""H estimation from the training"""

import numpy as np
import pytest

import rk_channel
from rk_model import chain, cpr, frame, hest, mimo, upd

ROTATION = 0.3


def run_chain():
    config = rk_channel.ChannelConfig(modulation="qpsk", pulse="rrc", esn0_db=20.0, cd_memory=0.0,
                                      frame_offset=3000, symbols=800 * 120, seed=5, rotation=ROTATION)
    tx = rk_channel.generate(config)
    coefficients = rk_channel.cd_table(0.0, pulse="rrc")
    zeros = np.zeros(256, dtype=np.int64)
    model = chain.Chain(cfg={"upd_cfg_hest_en": 1}, cd_bank0=(zeros, zeros), cd_bank1=coefficients,
                        record=("cdc", "mimo", "status"))
    events = [dict(at=0, kind="commit", tag=0, values={}), dict(at=0, kind="cd_swap", tag=0)]

    # Keep the blind response that each capture takes
    captures = []
    take = model.mimo.capture

    def capture(tag, frame=None):
        captures.append((tag, frame))
        take(tag, frame)

    model.mimo.capture = capture
    records = model.run(*tx.adc, events=events)
    records["captures"] = captures
    print(f"hest: {len(records['status'])} blocks", flush=True)
    return records


@pytest.fixture(scope="module")
def hest_run():
    # Read the update lock and the equalizer lock as never held, so the estimate on converged blind weights is
    # swapped in
    with pytest.MonkeyPatch.context() as patch:
        patch.setattr(upd.UpdateLock, "converged", lambda self, tag: False)
        patch.setattr(upd.Upd, "block_eq_lock", lambda self, tag, eq_lock: None)
        return run_chain()


def keep_reads(equalizer=True):
    """Run the chain and keep the window lock that the H path reads at every block. Without ``equalizer`` the
    record of the equalizer lock stays clear."""
    reads = []
    original = upd.UpdateLock.converged

    def converged(self, tag):
        locked = original(self, tag)
        reads.append(locked)
        return locked

    with pytest.MonkeyPatch.context() as patch:
        patch.setattr(upd.UpdateLock, "converged", converged)
        if not equalizer:
            patch.setattr(upd.Upd, "block_eq_lock", lambda self, tag, eq_lock: None)
        records = run_chain()
    records["reads"] = reads
    return records


@pytest.fixture(scope="module")
def locked_run():
    return keep_reads()


@pytest.fixture(scope="module")
def window_run():
    return keep_reads(equalizer=False)


def rule_end(status, reads, equalizer=True):
    """(block, reason) at which the rule ends the first estimate, from the status of every block and the window
    reads, or (None, None) when it reaches its write block."""
    start = next(index for index, entry in enumerate(status) if entry["hest_start"])
    training = start - ((status[start]["tag"] - status[start]["det_tag"]) & 0xFF)
    for block in range(start + 1, training + hest.EP_HEST - 7):
        count = block - training
        if any(reads[:block + 1]):
            return block, "window"
        if equalizer and count >= upd.HEST_EQ_FROM and status[block - upd.HEST_RECORD_DELAY]["mimo_eq_lock"]:
            return block, "eq"
        if count >= upd.HEST_CONF_FROM and not status[block - upd.HEST_RECORD_DELAY]["frame_conf"]:
            return block, "conf"
    return None, None


def test_update_lock_refuses_the_swap(window_run):
    status = window_run["status"]
    reads = window_run["reads"]
    assert len(reads) == len(status)
    start = next(index for index, entry in enumerate(status) if entry["hest_start"])
    first_lock = next(index for index, locked in enumerate(reads) if locked)
    refused = [index for index, entry in enumerate(status) if entry.get("hest_refuse")]
    print(f"hest: report after block {start}, first locked read at {first_lock}, refused at {refused}")

    # Refuse at the first block after the report at which the link has locked
    assert refused[:1] == [max(start + 1, first_lock)]
    assert refused[0] <= start + hest.EP_HEST
    assert status[refused[0]]["hest_drop"] and status[refused[0]]["hest_reason"] == "window"
    assert rule_end(status, reads, equalizer=False) == (refused[0], "window")
    training = start - ((status[start]["tag"] - status[start]["det_tag"]) & 0xFF)
    assert not status[training + hest.EP_HEST]["mimo_swap_done"]


def test_equalizer_lock_refuses_the_swap(locked_run):
    status = locked_run["status"]
    reads = locked_run["reads"]
    start = next(index for index, entry in enumerate(status) if entry["hest_start"])
    training = start - ((status[start]["tag"] - status[start]["det_tag"]) & 0xFF)
    first_eq = next(index for index, entry in enumerate(status) if entry["mimo_eq_lock"])
    ends = [(index, entry["hest_reason"]) for index, entry in enumerate(status) if entry["hest_drop"]]
    print(f"hest: training block {training}, equalizer lock from block {first_eq}, estimate ends {ends}")

    # The equalizer lock holds before the training, which counts only from block r + 64 on
    assert first_eq < training
    assert ends[:1] == [rule_end(status, reads)]
    assert ends[0] == (training + upd.HEST_EQ_FROM, "eq") and status[ends[0][0]]["hest_refuse"]
    assert not status[training + hest.EP_HEST]["mimo_swap_done"]


def test_tables():
    assert np.max(np.hypot(hest.ROT_RE, hest.ROT_IM)) < 5867
    assert hest.RAMP_RE[0].tolist() == [2860] * 256 and not hest.RAMP_IM[0].any()
    assert hest.ROT_RE[0] == 5866 and hest.ROT_IM[256] == 5866


def synthetic_spectra(frame_sym, ref_block=2, blocks=6, seed=3):
    """CD spectra of an ideal band-limited stream at 4/3 interpolants per symbol, rotated by ROTATION."""
    rng = np.random.default_rng(seed)
    symbols = blocks * 120 + 240
    data = rng.choice([-1, 1], (2, symbols)) + 1j * rng.choice([-1, 1], (2, symbols))
    start = ref_block * 120 + frame_sym + 120
    for pol, name in enumerate("xy"):
        t_re, t_im = frame.training(name, level=1)
        data[pol, start:start + 240] = t_re + 1j * t_im
    data = np.array([[np.cos(ROTATION), -np.sin(ROTATION)], [np.sin(ROTATION), np.cos(ROTATION)]]) @ data * 572

    # Resample to 4/3 in the frequency domain, then cut the windows as rk_cdc does
    points = symbols * 4 // 3
    spectrum = np.fft.fft(data, axis=1)
    freq = np.fft.fftfreq(points) * 4 / 3
    inside = np.abs(freq) < 0.5
    index = np.round(freq * symbols).astype(int) % symbols
    stream = np.fft.ifft(np.where(inside, spectrum[:, index], 0), axis=1) * points / symbols
    out = []
    for block in range(blocks):
        first = 160 + 160 * block - 48
        bins = np.fft.fft(stream[:, first:first + 256], axis=1) / 16
        re = np.clip(np.floor(bins.real + 0.5), -8192, 8191).astype(np.int64)
        im = np.clip(np.floor(bins.imag + 0.5), -8192, 8191).astype(np.int64)
        out.append({"x_re": re[0], "x_im": im[0], "y_re": re[1], "y_im": im[1]})
    return out


def test_estimate_of_a_rotation():
    frame_sym = 37
    spectra = synthetic_spectra(frame_sym)
    h_re, h_im = hest.estimate(spectra[2:5], frame_sym, 0)

    # Compare the pass band with the rotation
    h = (h_re + 1j * h_im) / 4096.0
    truth = np.array([np.cos(ROTATION), -np.sin(ROTATION), np.sin(ROTATION), np.cos(ROTATION)])
    band = np.r_[0:80, 176:256]
    error = np.abs(h[band] - truth[None, :])
    print(f"hest: RMS entry error {np.sqrt(np.mean(error ** 2)):.3f}, largest {error.max():.3f}")
    assert np.sqrt(np.mean(error ** 2)) < 0.20 and error.max() < 0.45

    # Check that the weights invert every bin that is not flagged
    previous = np.zeros((4, 256), dtype=np.int64)
    w_re, w_im, flag = hest.new_weights(h_re, h_im, previous, previous)
    unfolded, folded = hest.apply_check(w_re, w_im, h_re, h_im)
    both = flag[hest.FOLD_LOW] & flag[hest.FOLD_LOW + 64]
    assert unfolded[~flag[hest.UNFOLDED]].max() < 8
    assert folded[~both].max() < 8


def test_training_swap_presets_tracker(hest_run):
    status = hest_run["status"]
    first = next(index for index, entry in enumerate(status) if entry["frame_conf"])

    # The estimate starts on the detection one frame ahead of the confirming one
    ref = (status[first]["frame_ref_tag"] - 128) & 0xFF
    start = next(index for index in range(first) if status[index]["tag"] == ref and first - index < 256)
    swap = start + hest.EP_HEST
    print(f"hest: training block at index {start}, lock at {first}, swap at {swap}")
    assert status[swap]["mimo_swap_done"] and status[swap]["tag"] == (ref + hest.EP_HEST) & 0xFF

    # Expect the matrix of the block four tags back, turned by the inverse of the training matrix in the
    # frame of the blind response
    blocks = hest_run["mimo"]
    inverse = mimo.preset_inverse(blocks[start]["trk_re"], blocks[start]["trk_im"])
    assert inverse is not None
    frame = [frame for tag, frame in hest_run["captures"] if tag == ref][-1]
    print(f"hest: blind response of the training {frame}")
    assert frame is not None
    rows = mimo.frame_inverse(*inverse, *frame)
    back = blocks[swap - mimo.PRESET_BACK]
    expected = mimo.trk_matrix(*mimo.preset_matrix(back["trk_re"], back["trk_im"], *rows))
    print(f"hest: tracker at the swap {blocks[swap]['trk_re'].tolist()} {blocks[swap]['trk_im'].tolist()}")
    assert blocks[swap]["trk_re"].tolist() == expected[0].tolist()
    assert blocks[swap]["trk_im"].tolist() == expected[1].tolist()
    assert blocks[swap]["trk_re"].tolist() != [4096, 0, 0, 4096]

    # Check that no blind update is written next to the training swap
    assert not any(entry["update_event"] for entry in status[swap - 15:swap + 112])
    assert not any(entry.get("hest_drop") for entry in status)


def test_drop_frees_the_path():
    spectra = synthetic_spectra(37, blocks=6)
    path = upd.Upd()
    zeros = np.zeros((4, 256), dtype=np.int64)
    quiet = {"det_valid": False, "det_sym": 0, "det_tag": 0, "det_drop": False, "det_peak": None}

    # Fill the ring with blocks 0 to 5, then report a training at block 2
    for tag, spectrum in enumerate(spectra):
        path.process(tag, spectrum["x_re"], spectrum["x_im"], spectrum["y_re"], spectrum["y_im"],
                     *([np.zeros(120, dtype=np.int64)] * 4), [4096, 0, 0, 4096], [0] * 4,
                     freeze=True, active=lambda: (zeros, zeros))
    assert path.detection(dict(quiet, det_valid=True, det_sym=37, det_tag=0), hest_en=True)
    assert not path.detection(dict(quiet, det_valid=True, det_sym=37, det_tag=2), hest_en=True)

    # A drop with a new detection in the same result starts the new estimate at once
    assert path.detection(dict(quiet, det_valid=True, det_sym=37, det_tag=2, det_drop=True), hest_en=True)
    assert path.estimate["ref"] == 2 and not path.estimate["drop"]
    assert path.drop_event


def test_timing_turn_moves_the_weights_by_the_reported_advance():
    # Turn an identity-like H by the advance of -0.27 interpolants that rk_tr reports as +829
    rng = np.random.default_rng(11)
    h = np.eye(2)[None] * 4096 + rng.normal(0, 300, (256, 2, 2)) + 1j * rng.normal(0, 300, (256, 2, 2))
    h_re = np.round(h.real).astype(np.int64).reshape(256, 4)
    h_im = np.round(h.imag).astype(np.int64).reshape(256, 4)
    previous = np.zeros((4, 256), dtype=np.int64)
    plain_re, plain_im, flag = hest.new_weights(h_re, h_im, previous, previous)
    turned_re, turned_im, _ = hest.new_weights(h_re, h_im, previous, previous, advance=829)

    # The index is exp(-j 2 pi nu d / 256), d = -829 / 3072 interpolants, in steps of 2^-10 cycles
    nu = np.where(np.arange(256) < 128, np.arange(256), np.arange(256) - 256)
    index = hest.timing_index(829)
    miss = (index - nu * 829 * 1024 / (3072 * 256) + 512) % 1024 - 512
    expected = (plain_re + 1j * plain_im) * np.exp(2j * np.pi * index / 1024)[None, :]
    error = np.max(np.abs(turned_re + 1j * turned_im - expected))
    print(f"hest: timing index within {np.max(np.abs(miss)):.3f} steps, turn within {error:.2f} LSB", flush=True)
    assert not flag.any()
    assert np.max(np.abs(miss)) <= 0.5
    assert error < 2.0

    # The 20-bit report wraps, and the difference is limited to one cycle of the Godard phase
    assert (hest.timing_index(829 - (1 << 20)) == hest.timing_index(829)).all()
    assert (hest.timing_index(9000) == hest.timing_index(4095)).all()
