"""Test cases of the frame search testbench"""

# Frames marked False carry data where the training should be
CASES = {
    "lock": dict(frame_sym=37, ref_tag=5, freq=1.5e9, frames=10,
                 training=[True] * 4 + [False] * 3 + [True] * 3, swap=False),
    "edge0": dict(frame_sym=0, ref_tag=2, freq=-3.9e9, frames=5, training=[True] * 5, swap=False),
    "edge119": dict(frame_sym=119, ref_tag=9, freq=3.9e9, frames=5, training=[True] * 5, swap=False),
    "swap": dict(frame_sym=64, ref_tag=3, freq=0.8e9, frames=4, training=[True] * 4, swap=True),
}

DEFAULT = "lock"
ESN0_DB = 16.0
LINEWIDTH = 200e3
THRESH = 0x400
MISS_LIMIT = 3
SEED = 7177
COARSE_BOUND = 2 ** 23 // 240
FINE_BOUND = 1000
