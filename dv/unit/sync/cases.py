"""Test cases of the frame search testbench"""

# Frames marked False carry data where the training should be. Lists of
# levels and offsets hold one entry per frame, restarts name the frame in
# whose block 64 the restart flag is set, a hold gives the frame, its first
# held block and the number of held blocks, and a false copy is a training
# placed at the given symbol count before the first frame. A swap exchanges the
# outputs throughout, an exchange only up to the block at which the tracker would
# exchange its rows after the first crossed training. Mixed frames carry both
# outputs turned by 45 degrees, (X + Y) / sqrt(2) and (Y - X) / sqrt(2). A phase in rad turns the
# Y stream against the X stream before the outputs are exchanged.
CASES = {
    "lock": dict(frame_sym=37, ref_tag=5, freq=1.5e9, frames=10,
                 training=[True] * 4 + [False] * 3 + [True] * 3),
    "edge0": dict(frame_sym=0, ref_tag=2, freq=-3.9e9, frames=5, training=[True] * 5),
    "edge119": dict(frame_sym=119, ref_tag=9, freq=3.9e9, frames=5, training=[True] * 5),
    "swap": dict(frame_sym=64, ref_tag=3, freq=0.8e9, frames=4, training=[True] * 4, swap=True),
    "level": dict(frame_sym=81, ref_tag=4, freq=-2.2e9, frames=7, training=[True] * 7,
                  level=[0.5, 0.5, 0.75, 1.0, 1.25, 1.5, 1.5], esn0=9.0, qpsk=True),
    "freq_edge": dict(frame_sym=23, ref_tag=3, frames=16, training=[True, True, True, False] * 4,
                      freq=[4e9] * 4 + [-4e9] * 4 + [3.99e9] * 4 + [-3.99e9] * 4,
                      restart=[3, 7, 11]),
    "exchange": dict(frame_sym=70, ref_tag=4, freq=1.2e9, frames=4, training=[True] * 4, exchange=True),
    "hold": dict(frame_sym=90, ref_tag=6, freq=1.0e9, frames=8, training=[True] * 8, hold=(3, 40, 40)),
    "hold_fine": dict(frame_sym=12, ref_tag=6, freq=-1.7e9, frames=7, training=[True] * 7, hold=(3, 110, 1)),
    "false_det": dict(frame_sym=50, ref_tag=160, freq=0.6e9, frames=3, training=[True] * 3,
                      false_copy=128 * 120 + 3000),
    "mixed": dict(frame_sym=55, ref_tag=3, freq=2.5e9, frames=4, training=[True] * 4, mixed=1),
    "conf_hold": dict(frame_sym=33, ref_tag=7, freq=-0.9e9, frames=4, training=[True] * 4, hold=(0, 60, 5)),
    "phase": dict(frame_sym=44, ref_tag=5, freq=-1.1e9, frames=4, training=[True] * 4, exchange=True,
                  phase=2.0),
    "conf_restart": dict(frame_sym=101, ref_tag=5, freq=1.9e9, frames=4, training=[True] * 4, restart=[0]),
}

DEFAULT = "lock"
ESN0_DB = 16.0
LINEWIDTH = 200e3
THRESH = 0x300
MISS_LIMIT = 3
SEED = 7177
EXCHANGE_EFFECT = 32
COARSE_BOUND = 2 ** 23 // 240
FINE_BOUND = 1000
# Clock edges from the last beat of the last training block to det_valid
REPORT_LATENCY = 15
# Cycles from det_valid of a first detection to its det_peak_valid, by BLOCK_BEATS
PEAK_LATENCY = {1: 52, 4: 61}
# Cycles from det_peak_valid to det_frame_valid, and the bound of the frame angle in 2^-10 cycles
RESPONSE_LATENCY = 32
RESPONSE_BOUND = 8


def setting(case, key, default=None):
    """One entry of a case, with per-frame lists left as they are."""
    return CASES[case].get(key, default)


def per_frame(value, frames):
    """A per-frame list from a scalar or a list."""
    if isinstance(value, list):
        return value
    return [value] * frames
