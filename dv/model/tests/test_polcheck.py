"""Polarization check of the top-level testbench"""
import importlib.util
import sys
from pathlib import Path

import numpy as np
import pytest

ROOT = Path(__file__).resolve().parents[3]
sys.path.insert(0, str(ROOT / "dv" / "model"))

import rk_channel as channel  # noqa: E402

spec = importlib.util.spec_from_file_location("top_check", ROOT / "dv" / "top" / "check.py")
check = importlib.util.module_from_spec(spec)
spec.loader.exec_module(check)

BLOCKS = 256
FIRST_SYMBOL = 5000
ESN0_DB = {"qpsk": 7.0, "16qam": 14.0}


def sent(modulation, seed=3):
    config = channel.ChannelConfig(modulation=modulation, symbols=3 * channel.FRAME_SYMBOLS, seed=seed)
    symbols, bits, payload, frame_index = channel.transmit(config, np.random.default_rng(seed))
    tx = channel.ChannelOutput(config=config, adc=None, field=None, symbols=symbols, bits=bits, payload=payload,
                               frame_index=frame_index, scale=1.0, clipped=0)
    return config, tx


def llr_blocks(tx, modulation, outputs=(0, 1), turns=None, seed=5):
    """Blocks of 5-bit LLRs from noisy sent symbols, output n carrying polarization outputs[n]."""
    rng = np.random.default_rng(seed)
    span = slice(FIRST_SYMBOL, FIRST_SYMBOL + BLOCKS * channel.BLOCK_SYMBOLS)
    symbols = tx.symbols[list(outputs), span]
    sigma = np.sqrt(0.5 * 10 ** (-ESN0_DB[modulation] / 10))
    symbols = symbols + sigma * (rng.standard_normal(symbols.shape) + 1j * rng.standard_normal(symbols.shape))

    # Turn whole blocks
    if turns is not None:
        symbols = symbols.reshape(2, BLOCKS, -1) * (1j ** np.asarray(turns))[..., None]
        symbols = symbols.reshape(2, -1)

    # Scale LLRs so a bit 1 reads negative
    if modulation == "16qam":
        level = 2 * channel.QAM16_NORM
        soft = np.stack([symbols.real, symbols.imag, level - np.abs(symbols.real), level - np.abs(symbols.imag)],
                        axis=-1) / channel.QAM16_NORM
    else:
        unused = np.zeros(symbols.shape)
        soft = np.stack([symbols.real, symbols.imag, unused, unused], axis=-1)
        soft /= channel.QPSK_NORM
    llrs = np.clip(np.round(4 * soft), -16, 15).astype(np.int64)

    # Mark the frame starts
    starts = np.flatnonzero(tx.frame_index[span] == 0)
    blocks = []
    for index in range(BLOCKS):
        part = slice(index * channel.BLOCK_SYMBOLS, (index + 1) * channel.BLOCK_SYMBOLS)
        inside = starts[(starts >= part.start) & (starts < part.stop)]
        blocks.append(dict(llr_x=llrs[0, part], llr_y=llrs[1, part], sof=int(inside.size > 0),
                           sof_pos=int(inside[0] - part.start) if inside.size else 0))
    return blocks


def judge(blocks, tx, config):
    rates, judged = check.polarization_ber(blocks, tx, config)
    print(f"{config.modulation}: X on X {rates[0, 0]:.3f}, X on Y {rates[0, 1]:.3f}, "
          f"Y on Y {rates[1, 1]:.3f}, Y on X {rates[1, 0]:.3f}, {judged} blocks")
    own = np.diag(rates)
    other = rates[[0, 1], [1, 0]]
    return (own < check.POLARIZATION_BER_LIMIT) & (own < other), rates


@pytest.mark.parametrize("modulation", ["qpsk", "16qam"])
def test_own_polarizations_pass(modulation):
    config, tx = sent(modulation)
    passed, rates = judge(llr_blocks(tx, modulation), tx, config)
    assert passed.all()
    assert np.all(np.diag(rates) < 0.05)


@pytest.mark.parametrize("modulation", ["qpsk", "16qam"])
def test_exchanged_outputs_fail(modulation):
    config, tx = sent(modulation)
    passed, rates = judge(llr_blocks(tx, modulation, outputs=(1, 0)), tx, config)
    assert not passed.any()
    assert np.all(np.diag(rates) > 0.4)


@pytest.mark.parametrize("modulation", ["qpsk", "16qam"])
def test_one_output_with_the_other_polarization_fails(modulation):
    config, tx = sent(modulation)
    passed, _ = judge(llr_blocks(tx, modulation, outputs=(1, 1)), tx, config)
    assert list(passed) == [False, True]


@pytest.mark.parametrize("modulation", ["qpsk", "16qam"])
def test_quarter_turn_on_half_the_blocks_passes(modulation):
    config, tx = sent(modulation)
    turns = np.zeros((2, BLOCKS), dtype=np.int64)
    turns[0, ::2] = 2
    turns[1, BLOCKS // 2:] = 1
    passed, rates = judge(llr_blocks(tx, modulation, turns=turns), tx, config)
    assert passed.all()
    assert np.all(np.diag(rates) < 0.05)


@pytest.mark.parametrize("modulation", ["qpsk", "16qam"])
def test_quarter_turn_on_exchanged_outputs_fails(modulation):
    config, tx = sent(modulation)
    turns = np.zeros((2, BLOCKS), dtype=np.int64)
    turns[:, BLOCKS // 2:] = 3
    passed, _ = judge(llr_blocks(tx, modulation, outputs=(1, 0), turns=turns), tx, config)
    assert not passed.any()
