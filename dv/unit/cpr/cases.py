"""Test cases of the carrier recovery testbench"""

CASES = {
    # QPSK at the FEC threshold with a 90 degree step on X
    "step": dict(qam16=False, esn0=6.25, frames=6, step_block=300, step_cycles=0.25,
                 expect_x=1, expect_y=0),
    # QPSK at the FEC threshold without slips
    "noslip": dict(qam16=False, esn0=6.25, frames=16, step_block=None, step_cycles=0.0,
                   expect_x=0, expect_y=0),
    # 16QAM at a high SNR with a 180 degree step on X
    "qam16": dict(qam16=True, esn0=20.0, frames=4, step_block=200, step_cycles=0.5,
                  expect_x=1, expect_y=0),
}

DEFAULT = "step"
LINEWIDTH = 200e3
FREQ_OFFSET = 12e6
FRAME_SYM = 37
REF_TAG = 3
LOCK_BLOCK = 0
FREQ_BLOCK = 60
SLIP_LOG2 = 3
SEED = 20261
