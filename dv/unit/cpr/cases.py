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
    # Steps at several symbol positions, two of them inside training blocks
    "step_train": dict(qam16=False, esn0=10.0, frames=6, step_block=None, step_cycles=0.0,
                       steps=[("x", 131, 80, 0.25), ("x", 260, 10, 0.25), ("y", 300, 60, -0.25),
                              ("x", 400, 37, 0.25), ("x", 520, 119, -0.25), ("x", 650, 0, 0.5)],
                       expect_x=5, expect_y=1, damage=True),
    # Steps on the block where the mode changes from QPSK to 16QAM
    "step_mode": dict(qam16=False, esn0=20.0, frames=4, step_block=None, step_cycles=0.0,
                      steps=[("x", 200, 0, 0.25), ("y", 200, 60, -0.25)], mode_block=200,
                      expect_x=1, expect_y=1, damage=True),
    # Steps on both sides of a loss of frame lock that covers the end of both corrections
    "step_unlock": dict(qam16=False, esn0=20.0, frames=4, step_block=None, step_cycles=0.0,
                        steps=[("x", 296, 20, 0.25), ("y", 300, 60, -0.25), ("x", 372, 100, 0.5),
                               ("y", 380, 10, 0.25)], unlock=(320, 350),
                        expect_x=2, expect_y=2, damage=True),
    # Pilot sums of two blocks from block 200, committed while a step waits for its group
    "step_size": dict(qam16=False, esn0=20.0, frames=4, step_block=None, step_cycles=0.0,
                      steps=[("x", 196, 50, 0.25), ("y", 300, 0, -0.25)], size_change=(200, 1),
                      expect_x=1, expect_y=1, damage=True),
    # Two steps on Y decided 26 blocks apart in groups of two, with the beats back to back,
    # so the second decision comes 6 blocks before the first one takes effect in the unwrap
    "step_pair": dict(qam16=False, esn0=20.0, frames=3, step_block=None, step_cycles=0.0,
                      steps=[("y", 171, 10, 0.25), ("y", 197, 10, 0.5)], slip_log2=1,
                      back_to_back=True, expect_x=0, expect_y=2),
    # QPSK at the FEC threshold: every counted slip must be a slip of the search
    "nofalse": dict(qam16=False, esn0=6.25, frames=16, step_block=None, step_cycles=0.0,
                    expect_x=None, expect_y=None, damage=True, real_only=True),
    # Noiseless QPSK: the fine tie rule must leave no mean phase error
    "clean": dict(qam16=False, esn0=None, frames=2, step_block=None, step_cycles=0.0,
                  expect_x=0, expect_y=0, mean_bound=0.25),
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
DELAY_BLOCKS = 28
NO_BLOCK = 0xFFFF


def steps(case):
    """Injected steps as (polarization, symbol, cycles)."""
    if "steps" in case:
        return [(pol, 120 * block + symbol, cycles) for pol, block, symbol, cycles in case["steps"]]
    if case["step_block"] is None:
        return []
    return [("x", 120 * case["step_block"] + 5, case["step_cycles"])]


def mode_at(case, block):
    """Mode of a block: the case mode, switched at ``mode_block``."""
    if block >= case.get("mode_block", NO_BLOCK):
        return not case["qam16"]
    return case["qam16"]
