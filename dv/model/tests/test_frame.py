"""Frame sequence tests"""

import re

import numpy as np

from conftest import REPO_ROOT
from rk_model import frame


def read_table():
    text = (REPO_ROOT / "rtl" / "rk_frame_tab.vh").read_text()
    words = {}
    for name, width, value in re.findall(r"`define\s+RK_(\w+)\s+(\d+)'h([0-9a-fA-F]+)", text):
        words[name] = (int(width), int(value, 16))
    return words


def test_lfsr_period():
    bits = frame.lfsr_bits(frame.SEEDS["x"], 2 * 32767)
    assert np.array_equal(bits[:32767], bits[32767:])
    assert not np.array_equal(bits[:100], bits[1:101])


def test_tables_match_header():
    words = read_table()
    for pol in ("x", "y"):
        train, pilot = frame.table_words(pol)
        print(f"polarization {pol}: training and pilot words compared with rk_frame_tab.vh")
        assert words[f"TRAIN_{pol.upper()}"] == (480, train)
        assert words[f"PILOT_{pol.upper()}"] == (252, pilot)


def test_framing_include_first_row():
    text = (REPO_ROOT / "doc" / "framing.inc").read_text()
    row = re.search(r"Training, polarization X.*?\n\s+0  ([-+ ]+)\n", text, re.S).group(1).split()
    re_part, im_part = frame.training("x")
    signs = ["+-"[int(r < 0)] + "+-"[int(i < 0)] for r, i in zip(re_part[:24], im_part[:24])]
    assert row == signs


def test_levels_and_positions():
    re_part, im_part = frame.training("y")
    assert set(np.abs(re_part)) == {572} and set(np.abs(im_part)) == {572}
    full_re, _, known = frame.frame_symbols("x")
    assert known.sum() == 240 + 126
    assert full_re[2 * 120] == frame.pilot("x", 2)[0]
    assert full_re[127 * 120] == frame.pilot("x", 127)[0]


def test_frame_position():
    block, index = frame.frame_position(tag=5, frame_ref_tag=3, frame_sym=10)
    assert block == 2
    assert index[10] == 240 and index[0] == 230
    block, index = frame.frame_position(tag=3, frame_ref_tag=3, frame_sym=10)
    assert block == 0 and index[10] == 0 and index[9] == 128 * 120 - 1
    block, _ = frame.frame_position(tag=1, frame_ref_tag=250, frame_sym=0)
    assert block == 7
