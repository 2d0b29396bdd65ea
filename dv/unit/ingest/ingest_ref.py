"""Reference arithmetic of rk_ingest, written from doc/ingest.rst."""

import numpy as np

EP = 32
POWER_TARGET = 3271840


def rsat(value, shift, width):
    value = np.asarray(value, dtype=np.int64)
    if shift > 0:
        value = (value + (1 << (shift - 1))) >> shift
    return np.clip(value, -(1 << (width - 1)), (1 << (width - 1)) - 1)


def rs(value, shift):
    value = int(value)
    return (value + (1 << (shift - 1))) >> shift if shift > 0 else value


def deskew(codes, ints, fracs):
    lanes, count = codes.shape
    padded = np.concatenate([np.zeros((lanes, 17), np.int64), codes], axis=1)
    out = np.zeros((lanes, count), np.int64)
    n = np.arange(count) + 17
    for lane in range(lanes):
        delay = 8 + min(8, max(-8, ints[lane]))
        a = padded[lane, n - delay]
        b = padded[lane, n - delay - 1]
        out[lane] = 16 * a + fracs[lane] * (b - a)
    return out


def clamp(value, low, high, hits, name):
    """Limit a loop state, and count the groups that meet each bound in ``hits``."""
    if value > high:
        hits[name + " high"] = hits.get(name + " high", 0) + 1
    elif value < low:
        hits[name + " low"] = hits.get(name + " low", 0) + 1
    return min(high, max(low, value))


def correct(codes, cfg, hits=None):
    """Return outputs (4, count) in the order XI XQ YI YQ."""
    hits = {} if hits is None else hits
    s = deskew(codes, cfg['ints'], cfg['fracs'])
    groups = codes.shape[1] // 160
    dc_state = [0] * 4
    rho_state = [0] * 2
    gain_state = [1 << 21] * 4
    dc_sums, corr_sums, pow_sums = [], [], []
    out = np.zeros((4, groups * 160), np.int64)
    for h in range(groups):
        old = h - EP
        for lane in range(4):
            if not cfg['dc_en']:
                dc_state[lane] = 0
            else:
                inc = rs(dc_sums[old][lane], cfg['dc_shift']) if old >= 0 else 0
                dc_state[lane] = clamp(dc_state[lane] + inc, -(1 << 20), (1 << 20) - 1, hits, "dc")
            if not cfg['gain_en']:
                gain_state[lane] = 1 << 21
            else:
                inc = rs(POWER_TARGET - pow_sums[old][lane], cfg['gain_shift']) if old >= 0 else 0
                gain_state[lane] = clamp(gain_state[lane] + inc, 0, (1 << 25) - 1, hits, "gain")
        for pol in range(2):
            if not cfg['iq_en']:
                rho_state[pol] = 0
            else:
                inc = rs(corr_sums[old][pol], cfg['iq_shift']) if old >= 0 else 0
                rho_state[pol] = clamp(rho_state[pol] + inc, -(1 << 21), (1 << 21) - 1, hits, "rho")
        dc = [int(rsat(v, 8, 13)) for v in dc_state]
        rho = [int(rsat(v, 8, 14)) for v in rho_state]
        gain = [int(rsat(v, 11, 15)) for v in gain_state]
        seg = slice(160 * h, 160 * h + 160)
        dsum, csum, psum = [], [], []
        for pol in range(2):
            i, q = 2 * pol, 2 * pol + 1
            d_i = rsat(s[i, seg] - dc[i], 0, 13)
            d_q = rsat(s[q, seg] - dc[q], 0, 13)
            q_o = rsat(d_q * 4096 - d_i * rho[pol], 12, 13)
            y_i = rsat(d_i * gain[i], 12, 10)
            y_q = rsat(q_o * gain[q], 12, 10)
            out[i, seg], out[q, seg] = y_i, y_q
            dsum += [int(d_i.sum()), int(d_q.sum())]
            csum.append(int((y_i * y_q).sum()))
            psum += [int((y_i * y_i).sum()), int((y_q * y_q).sum())]
        dc_sums.append(dsum)
        corr_sums.append(csum)
        pow_sums.append(psum)
    return out


def monitor(codes, cfg):
    """Per group: (clip counts per lane, clip status, los status, los event)."""
    groups = codes.shape[1] // 160
    total, clip_status, los, run = 0, 0, 0, 0
    rows = []
    for g in range(groups):
        seg = codes[:, 160 * g:160 * g + 160]
        counts = [int(((seg[lane] == -128) | (seg[lane] == 127)).sum()) for lane in range(4)]
        total += sum(counts)
        mask = (1 << cfg['clip_win_log2']) - 1
        if (g & mask) == mask:
            clip_status = int(total >= cfg['clip_thresh'])
            total = 0
        power = int((seg * seg).sum()) >> 12
        past = power > cfg['los_off'] if los else power < cfg['los_on']
        event = 0
        if not past:
            run = 0
        elif run + 1 >= max(cfg['los_blocks'], 1):
            run = 0
            event = int(not los)
            los ^= 1
        else:
            run += 1
        rows.append((counts, clip_status, los, event))
    return rows
