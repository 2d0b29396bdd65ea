"""Control unit model tests"""

from rk_model import chain, ctl

CTRL, CMD, STATUS, IRQ_EN, LIVE, CMD_TAG = 0x008, 0x00C, 0x010, 0x014, 0x018, 0x01C
MODE, FFT_SCALE, CD_ADDR, CD_DATA, W_ADDR, W_DATA, CNT_STUFF = 0x020, 0x028, 0x090, 0x094, 0x0A0, 0x0A4, 0x100


def test_reset_values_and_errors():
    unit = ctl.Ctl(16, 4)
    assert unit.read(0x000) == (0x524B0100, ctl.OKAY)
    assert unit.read(0x004) == (0x410, ctl.OKAY)
    assert unit.read(FFT_SCALE) == (0x5555, ctl.OKAY)
    assert unit.read(0x300) == (0, ctl.SLVERR)
    assert unit.write(0x300, 1) == ctl.SLVERR
    assert unit.write(0x000, 1) == ctl.SLVERR
    assert unit.write(CMD, 1, strb=0x7) == ctl.SLVERR
    assert unit.read(CMD) == (0, ctl.OKAY)


def test_shadow_commit_and_tags():
    unit = ctl.Ctl()
    unit.write(CTRL, 1)
    assert unit.write(MODE, 0x1, strb=0x1) == ctl.OKAY
    assert unit.read(MODE)[0] == 0x1
    assert unit.cfg()["mode_qam16"] == 0
    unit.set_next_tags(tr_tag=40, cdc_tag=37)
    assert unit.write(CMD, 0x1) == ctl.OKAY
    assert unit.cfg()["mode_qam16"] == 1
    assert (unit.read(CMD_TAG)[0] >> 16) & 0xFF == 40
    assert unit.write(CMD, 0x1) == ctl.SLVERR
    unit.done("commit")

    # A firmware weight swap waits until the freeze covers eight blocks on cdc_*
    assert unit.write(CMD, 0x4) == ctl.SLVERR
    unit.write(CTRL, 0x5)
    assert unit.commands[-1] == ("freeze", 40)
    assert unit.read(CMD_TAG)[0] >> 24 == 40
    for _ in range(7):
        unit.cdc_block(True)
    assert unit.write(CMD, 0x4) == ctl.SLVERR
    assert not unit.read(LIVE)[0] & 0x800
    unit.cdc_block(True)
    assert unit.read(LIVE)[0] & 0x800

    # A weight swap alone takes the cdc tag, a CD swap takes the tr tag for every part
    unit.write(CMD, 0x4)
    assert unit.commands[-1] == ("mimo_swap", 37)
    unit.done("mimo_swap")
    unit.write(CMD, 0x6)
    assert unit.commands[-2:] == [("cd_swap", 40), ("mimo_swap", 40)]
    assert unit.read(LIVE)[0] & 0x30 == 0x30


def test_cd_store_and_swap():
    unit = ctl.Ctl()
    unit.write(CD_ADDR, 254)
    unit.write(CD_DATA, (100 & 0x3FFF) | ((-5 & 0x3FFF) << 16))
    unit.write(CD_DATA, 7)
    assert unit.read(CD_ADDR)[0] == 0
    re, im = unit.cd_bank(1)
    assert re[254] == 100 and im[254] == -5 and re[255] == 7
    unit.write(CMD, 0x2)
    assert unit.write(CD_DATA, 1) == ctl.SLVERR
    unit.done("cd_swap")
    assert unit.read(LIVE)[0] >> 8 & 1 == 1
    assert unit.read(0x12C)[0] == 1


def test_status_irq_counters():
    unit = ctl.Ctl()
    unit.event("frame_lock", 1)
    unit.event("frame_lock", 1)
    unit.event("ovf")
    assert unit.read(STATUS)[0] == 0x21
    unit.write(IRQ_EN, 0x20)
    assert unit.irq()
    unit.write(STATUS, 0x20)
    assert not unit.irq() and unit.read(STATUS)[0] == 0x01
    unit.value["CNT_STUFF"] = 0xFFFFFFFF
    unit.event("stuff")
    assert unit.read(CNT_STUFF)[0] == 0xFFFFFFFF
    unit.write(CMD, 0x8)
    assert unit.read(CNT_STUFF)[0] == 0
    unit.event("clip_count", 0x01020304)
    assert [unit.read(a)[0] for a in (0x114, 0x118, 0x11C, 0x120)] == [4, 3, 2, 1]


def test_weight_port_and_resets():
    unit = ctl.Ctl()
    assert unit.write(W_DATA, 5) == ctl.SLVERR
    unit.read_weight = lambda bin_index, entry: (bin_index, entry)

    # Weight reads are refused while the datapath is in reset
    unit.write(W_ADDR, 5)
    assert unit.read(W_DATA) == (0, ctl.SLVERR)
    assert unit.read(W_ADDR) == (5, ctl.OKAY)
    unit.write(CTRL, 0x5)
    assert unit.read(W_DATA) == (5, ctl.OKAY)
    assert unit.read(W_ADDR) == (6, ctl.OKAY)
    unit.write(W_ADDR, 0)

    # Weights wait for 8 frozen blocks on cdc_*
    for _ in range(7):
        unit.cdc_block(True)
    assert unit.write(W_DATA, 5) == ctl.SLVERR
    unit.cdc_block(True)
    assert unit.write(W_DATA, 5) == ctl.OKAY
    assert unit.weight_writes == [(0, 0, 5, 0)]
    assert unit.write(CMD, 0x4) == ctl.OKAY
    assert unit.write(W_DATA, 5) == ctl.SLVERR

    # The soft reset cancels pending commands and keeps the bank select
    unit.write(CTRL, 0x7)
    assert unit.read(CTRL)[0] & 2 and not unit.pending["mimo_swap"]
    assert unit.read(W_DATA) == (0, ctl.SLVERR)
    assert unit.read(W_ADDR) == (1, ctl.OKAY)
    unit.tick(64)
    assert not unit.read(CTRL)[0] & 2 and not unit.dp_reset_active()


def test_reset_configuration_matches_chain():
    assert ctl.Ctl().cfg() == chain.DEFAULT_CFG


def test_noise_scale_and_snr_from_window_sum():
    from rk_model import ctl as ctl_model

    # A variance of 8192 squared LSBs over the 15,360 dimensions of a window gives 2^24 / 8192
    for variance in (300.0, 2000.0, 8192.0, 41200.0, 200000.0):
        scale, snr = ctl_model.noise_results(int(variance * 15360))
        assert abs(scale - min(2 ** 24 / variance, 0xFFFF)) <= max(2, 2e-3 * scale)
        assert abs(snr / 256 - 655360 / (2 * variance)) <= 2e-3 * snr / 256 + 0.01
    assert ctl_model.noise_results(0)[0] == 0xFFFF


def test_monitor_windows_and_pilots():
    import numpy as np
    from rk_model import ctl as ctl_model, frame

    monitor = ctl_model.Monitor()
    rng = np.random.default_rng(3)
    estimates = []
    for tag in range(256):
        re = rng.choice([-572, 572], 120) + rng.integers(-100, 101, 120)
        im = rng.choice([-572, 572], 120) + rng.integers(-100, 101, 120)
        dec = np.where(re >= 0, 3, 0) | (np.where(im >= 0, 3, 0) << 2)
        if (tag - 4) % 128 >= 2:
            # Put the right pilot at symbol 10, with a wrong I bit on X every 16 blocks
            ref_re, ref_im = frame.pilot("x", (tag - 4) % 128)
            dec[10] = (3 if ref_re > 0 else 0) | ((3 if ref_im > 0 else 0) << 2)
            if tag % 16 == 0:
                dec[10] ^= 3
        out = monitor.block(tag, re, im, re, im, dec, dec, False, True, 10, 4)
        if out["estimate"] is not None:
            estimates.append(out["estimate"][0])
        level_re = np.where(dec & 2, 572, -572)
        level_im = np.where(dec & 8, 572, -572)
        expected_power = int(np.sum((re - level_re) ** 2 + (im - level_im) ** 2))
        assert out["power"] == [expected_power, expected_power]
    assert estimates == [(63 + 48) & 0xFF, (127 + 48) & 0xFF, (191 + 48) & 0xFF, (255 + 48) & 0xFF]
    registers = monitor.registers()
    assert registers["MON_WIN"] == 4 | (1 << 16)
    assert registers["MON_PILOT_X"] & 0x3FF >= 16
    assert registers["MON_PILOT_X"] >> 16 == 2 * 252


def test_equalizer_lock_levels():
    lock, release = ctl.EQ_LOCK_LEVEL, ctl.EQ_RELEASE_LEVEL
    assert ctl.eq_lock_step(False, (lock, lock))
    assert not ctl.eq_lock_step(False, (lock + 1, lock))
    assert ctl.eq_lock_step(True, (release, release))
    assert not ctl.eq_lock_step(True, (release + 1, lock))
    assert not ctl.eq_lock_step(False, (release, release))
    assert ctl.select_eq_lock(True, True, False) and not ctl.select_eq_lock(False, True, False)


def test_output_spread():
    import numpy as np

    # Power 2560 from the top 8 bits, so the distance is 2560 - 3379, and -2048 gives the saturated 4095
    re = np.array([768, 256, -2048, 15, -1])
    im = np.array([256, -768, -2048, 0, -1])
    distance = np.array([2560 - 3379, 2560 - 3379, 4095, -3379, 2 - 3379])
    assert ctl.output_spread(re, im) == int(np.sum(distance * distance))

    # Every symbol on a ring of the nominal 16QAM constellation
    levels = np.array([-768, -256, 256, 768])
    re, im = np.meshgrid(levels, levels)
    rings = np.array([512, 2560, 4608])
    expected = 4 * (rings[0] - 3379) ** 2 + 8 * (rings[1] - 3379) ** 2 + 4 * (rings[2] - 3379) ** 2
    assert ctl.output_spread(re.ravel(), im.ravel()) == expected


def test_monitor_equalizer_lock_windows():
    import numpy as np

    rng = np.random.default_rng(3)
    monitor = ctl.Monitor()
    changes = []
    expected = [0, 0]
    for tag in range(4 * ctl.EQ_WINDOW_BLOCKS):
        # Clean symbols for two windows, then half gain, then mixed outputs
        levels = rng.choice([-768, -256, 256, 768], (4, 120)).astype(float)
        values = levels + rng.normal(0, 40, (4, 120))
        if tag >= 3 * ctl.EQ_WINDOW_BLOCKS:
            values = np.concatenate([values[:2] + values[2:], values[:2] - values[2:]]) / np.sqrt(2.0)
        elif tag >= 2 * ctl.EQ_WINDOW_BLOCKS:
            values = values / 2
        values = np.round(values).astype(np.int64)
        codes = [ctl.fixed.as_int(np.digitize(v, [-512, 0, 512])) for v in values]
        dec_x, dec_y = codes[0] | (codes[1] << 2), codes[2] | (codes[3] << 2)
        out = monitor.block(tag, values[0], values[1], values[2], values[3], dec_x, dec_y, True, False, 0, 0)
        if tag % ctl.EQ_WINDOW_BLOCKS == 0:
            expected = [0, 0]
        expected[0] += ctl.output_spread(values[0], values[1])
        expected[1] += ctl.output_spread(values[2], values[3])
        if tag % ctl.EQ_WINDOW_BLOCKS == ctl.EQ_WINDOW_BLOCKS - 1:
            assert out["eq_window"] == tuple(expected)
            changes.append(out["eq_lock"])
        else:
            assert "eq_window" not in out
    assert changes == [True, True, False, False]
    monitor.dp_reset()
    assert not monitor.eq_lock
