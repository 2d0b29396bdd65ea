#!/usr/bin/env python3
"""Generate the register map headers from the one register description.

Writes rtl/rk_regs.vh, sw/rk_regs.h and doc/registers.inc from REGISTERS below.
Run from the repository root: python3 scripts/gen_regs.py [--check]
"""
import sys
from pathlib import Path

# name, offset, access, description, fields: (name, msb, lsb, reset, description)
# access: RW, RO, WO (reads 0), W1C (sticky, write one to clear), RWS (shadowed, applied on COMMIT)
REGISTERS = [
    ("ID", 0x000, "RO", "Block identifier", [
        ("VALUE", 31, 0, 0x524B0100, "Reads 0x524B0100"),
    ]),
    ("BUILD", 0x004, "RO", "Build parameters", [
        ("LANE_SAMPLES", 7, 0, None, "Samples per lane per cycle (160 or 16)"),
        ("BLOCK_BEATS", 11, 8, None, "Beats per block (1 or 4)"),
    ]),
    ("CTRL", 0x008, "RW", "Datapath control", [
        ("DP_EN", 0, 0, 0, "Datapath enable, the datapath is held in reset while it is 0"),
        ("SOFT_RST", 1, 1, 0, "Write 1 to start a datapath reset of SOFT_RST_CYCLES cycles. Reads 1 while it runs and clears itself"),
        ("UPD_FREEZE", 2, 2, 0, "Freeze adaptation (frequency-domain update and tracker) from a tagged block"),
    ]),
    ("CMD", 0x00C, "WO", "Commands, all bits of one write share one tag", [
        ("COMMIT", 0, 0, 0, "Apply the shadow configuration at a tagged block"),
        ("CD_SWAP", 1, 1, 0, "Swap the CD coefficient banks at a tagged block"),
        ("MIMO_SWAP", 2, 2, 0, "Swap the equalizer weight banks at a tagged block, refused while LIVE.UPD_FROZEN is 0"),
        ("CNT_CLEAR", 3, 3, 0, "Clear every event counter"),
    ]),
    ("STATUS", 0x010, "W1C", "Sticky status", [
        ("FRAME_LOCK", 0, 0, 0, "Frame lock was gained"),
        ("EQ_LOCK", 1, 1, 0, "Equalizer lock was gained"),
        ("CYCLE_SLIP", 2, 2, 0, "A cycle slip was counted"),
        ("CLIP", 3, 3, 0, "Clip status was raised"),
        ("LOS", 4, 4, 0, "Loss of signal was raised"),
        ("ELASTIC_OVF", 5, 5, 0, "The timing-recovery elastic stage overflowed"),
        ("SINGULAR", 6, 6, 0, "An inversion found a singular bin"),
        ("FRAME_LOSS", 7, 7, 0, "Frame lock was lost"),
        ("CPR_LOCK", 8, 8, 0, "Carrier recovery lock was gained"),
    ]),
    ("IRQ_EN", 0x014, "RW", "Interrupt enable per STATUS bit", [
        ("MASK", 8, 0, 0, "irq is the OR of STATUS bits whose enable is set"),
    ]),
    ("LIVE", 0x018, "RO", "Live state", [
        ("FRAME_LOCK", 0, 0, 0, "Frame lock"),
        ("EQ_LOCK", 1, 1, 0, "Equalizer lock"),
        ("CLIP", 2, 2, 0, "Clip status"),
        ("LOS", 3, 3, 0, "Loss of signal"),
        ("CD_SWAP_PEND", 4, 4, 0, "A CD swap is waiting for its tag"),
        ("MIMO_SWAP_PEND", 5, 5, 0, "A weight swap is waiting for its tag"),
        ("COMMIT_PEND", 6, 6, 0, "A commit is waiting for its tag"),
        ("SOFT_RST", 7, 7, 0, "A soft reset is running"),
        ("CD_BANK", 8, 8, 0, "Active CD coefficient bank"),
        ("FREEZE", 9, 9, 0, "Adaptation is frozen (register or loss of signal)"),
        ("CPR_LOCK", 10, 10, 0, "Carrier recovery lock from the last monitor window"),
        ("UPD_FROZEN", 11, 11, 0, "UPD_FREEZE has frozen the last 8 blocks into the equalizer, so CMD.MIMO_SWAP is taken"),
    ]),
    ("CMD_TAG", 0x01C, "RO", "Tags given to the last commands", [
        ("CD_SWAP", 7, 0, 0, "Tag of the last CD swap"),
        ("MIMO_SWAP", 15, 8, 0, "Tag of the last weight swap"),
        ("COMMIT", 23, 16, 0, "Tag of the last commit"),
        ("FREEZE", 31, 24, 0, "Tag of the last change of CTRL.UPD_FREEZE"),
    ]),
    ("MODE", 0x020, "RWS", "Modulation and demapper scale", [
        ("QAM16", 0, 0, 0, "1 selects DP-16QAM, 0 selects DP-QPSK"),
        ("NOISE_OVR", 1, 1, 1, "Demapper scale select: 1 uses NOISE_SCALE, 0 the monitor estimate per polarization"),
    ]),
    ("NOISE_SCALE", 0x024, "RWS", "Demapper scale override", [
        ("VALUE", 15, 0, 0x0100, "Inverse noise variance, unsigned, 8 fraction bits"),
    ]),
    ("FFT_SCALE", 0x028, "RWS", "Transform scaling, right shift per stage", [
        ("CD_FWD", 7, 0, 0x55, "Forward 256-point in rk_cdc, 2 bits per stage, stage 0 in bits 1:0"),
        ("MIMO_INV", 15, 8, 0x55, "Inverse 192-point in rk_mimo, 2 bits per stage"),
    ]),
    ("DESKEW_XI", 0x030, "RWS", "Deskew of lane XI", [
        ("INT", 4, 0, 0, "Integer delay in samples, signed, -8 to +8"),
        ("FRAC", 11, 8, 0, "Fractional delay in 1/16 sample"),
    ]),
    ("DESKEW_XQ", 0x034, "RWS", "Deskew of lane XQ", [
        ("INT", 4, 0, 0, "Integer delay in samples, signed, -8 to +8"),
        ("FRAC", 11, 8, 0, "Fractional delay in 1/16 sample"),
    ]),
    ("DESKEW_YI", 0x038, "RWS", "Deskew of lane YI", [
        ("INT", 4, 0, 0, "Integer delay in samples, signed, -8 to +8"),
        ("FRAC", 11, 8, 0, "Fractional delay in 1/16 sample"),
    ]),
    ("DESKEW_YQ", 0x03C, "RWS", "Deskew of lane YQ", [
        ("INT", 4, 0, 0, "Integer delay in samples, signed, -8 to +8"),
        ("FRAC", 11, 8, 0, "Fractional delay in 1/16 sample"),
    ]),
    ("INGEST_CFG", 0x040, "RWS", "Front-end correction", [
        ("DC_EN", 0, 0, 1, "Enable DC removal"),
        ("IQ_EN", 1, 1, 1, "Enable Gram-Schmidt orthogonalization"),
        ("GAIN_EN", 2, 2, 1, "Enable gain balance"),
        ("DC_SHIFT", 7, 4, 6, "DC loop step, 2^-n per group"),
        ("IQ_SHIFT", 11, 8, 8, "Orthogonalization loop step, 2^-n per group"),
        ("GAIN_SHIFT", 15, 12, 8, "Gain loop step, 2^-n per group"),
    ]),
    ("CLIP_CFG", 0x044, "RWS", "Clip detection", [
        ("THRESH", 15, 0, 16, "Clipped samples per window that raise clip status"),
        ("WIN_LOG2", 19, 16, 4, "Window of 2^n groups of 160 samples"),
    ]),
    ("LOS_CFG", 0x048, "RWS", "Loss of signal", [
        ("ON", 11, 0, 0x010, "Raise LOS when group power stays below this"),
        ("OFF", 23, 12, 0x020, "Release LOS when group power stays above this"),
        ("BLOCKS", 31, 24, 8, "Groups the power must stay past a threshold"),
    ]),
    ("TR_CFG", 0x050, "RWS", "Timing recovery loop", [
        ("KP_WIDE", 3, 0, 8, "Proportional gain, wide gear, 2^-n"),
        ("KI_WIDE", 7, 4, 13, "Integral gain, wide gear, 2^-n"),
        ("KP_NARROW", 11, 8, 8, "Proportional gain, narrow gear, 2^-n"),
        ("KI_NARROW", 15, 12, 15, "Integral gain, narrow gear, 2^-n"),
        ("ACQ_LOG2", 19, 16, 5, "Feed-forward acquisition averages 2^n blocks"),
        ("GEAR_BLOCKS", 31, 24, 0, "Blocks in the wide gear after the preset"),
    ]),
    ("TR_NCO", 0x054, "RO", "Timing NCO step offset", [
        ("STEP", 31, 0, 0, "Signed NCO step offset from nominal"),
    ]),
    ("SYNC_CFG", 0x060, "RWS", "Frame search", [
        ("THRESH", 15, 0, 0x0300, "Four times the summed correlation metric that counts as a detection"),
        ("MISS_LIMIT", 19, 16, 3, "Missed frames before frame lock is lost"),
    ]),
    ("FREQ", 0x064, "RO", "Carrier frequency word", [
        ("WORD", 20, 0, 0, "Signed, 2^-23 cycles per symbol"),
    ]),
    ("FRAME_POS", 0x068, "RO", "Frame position", [
        ("SYMBOL", 6, 0, 0, "Symbol of the frame start within its block"),
        ("BLOCK", 14, 8, 0, "Frame block count at the last block"),
    ]),
    ("CPR_CFG", 0x070, "RWS", "Carrier phase recovery", [
        ("SLIP_BLOCKS_LOG2", 3, 0, 3, "Pilots summed for one slip decision, 2^n blocks"),
    ]),
    ("CPR_PHASE", 0x074, "RO", "Unwrapped carrier phase at the last block", [
        ("PHASE", 15, 0, 0, "Signed, 2^-16 cycles"),
    ]),
    ("UPD_CFG", 0x080, "RWS", "Adaptation", [
        ("MU_SHIFT", 3, 0, 10, "Frequency-domain step, 2^-n in DP-QPSK and 2^-(n-1) in DP-16QAM"),
        ("TRK_SHIFT", 7, 4, 6, "Tracker step, 2^-n"),
        ("EQ_LOCK_THRESH", 23, 8, 0x1800, "Mean error power below which the equalizer is locked"),
        ("HEST_EN", 24, 24, 0, "Estimate H from the first detected training and swap in its inverse"),
        ("ERR_MODE", 27, 25, 0, "Update error: 0 constant-modulus, 1 radius-directed, 2 decision-directed, others as 0"),
    ]),
    ("CD_ADDR", 0x090, "RW", "CD coefficient index", [
        ("BIN", 7, 0, 0, "Bin of the next CD_DATA access, incremented after each"),
    ]),
    ("CD_DATA", 0x094, "RW", "CD coefficient of the inactive bank", [
        ("RE", 13, 0, 0, "Real part, signed, 12 fraction bits"),
        ("IM", 29, 16, 0, "Imaginary part, signed, 12 fraction bits"),
    ]),
    ("W_ADDR", 0x0A0, "RW", "Equalizer weight index", [
        ("BIN", 7, 0, 0, "Bin of the next W_DATA access, incremented after each"),
        ("ENTRY", 9, 8, 0, "Matrix entry: 0 xx, 1 xy, 2 yx, 3 yy"),
    ]),
    ("W_DATA", 0x0A4, "RW", "Equalizer weight: write to shadow, read from active", [
        ("RE", 13, 0, 0, "Real part, signed, 12 fraction bits"),
        ("IM", 29, 16, 0, "Imaginary part, signed, 12 fraction bits"),
    ]),
    ("TAP_ADDR", 0x0B0, "RW", "Tap readout index", [
        ("INDEX", 9, 0, 0, "Entry of the next TAP_DATA read, incremented after each and wrapping within the space"),
        ("SPACE", 13, 12, 0, "0 active weights (bin in 7:0, entry in 9:8), 1 CD bank 0, 2 CD bank 1, 3 tracker matrix"),
    ]),
    ("TAP_DATA", 0x0B4, "RO", "Tap readout entry at TAP_ADDR", [
        ("RE", 13, 0, 0, "Real part, signed, 12 fraction bits"),
        ("IM", 29, 16, 0, "Imaginary part, signed, 12 fraction bits"),
    ]),
    ("TAP_STAT", 0x0B8, "RO", "Tap readout state", [
        ("GEN", 7, 0, 0, "Weight swaps applied since the datapath reset, as seen by the last TAP_DATA read"),
        ("TRK_TAG", 15, 8, 0, "Tag of the block whose tracker matrix was captured"),
        ("MET", 16, 16, 0, "A weight swap met the readout since the last TAP_ADDR write"),
    ]),
    ("MON_SNR_X", 0x0C0, "RO", "Es/N0 estimate of X over the last window", [
        ("VALUE", 31, 0, 0, "Linear, 8 fraction bits"),
    ]),
    ("MON_SNR_Y", 0x0C4, "RO", "Es/N0 estimate of Y over the last window", [
        ("VALUE", 31, 0, 0, "Linear, 8 fraction bits"),
    ]),
    ("MON_NOISE_X", 0x0C8, "RO", "Decision error power of X over the last window", [
        ("SUM", 31, 0, 0, "Sum of squared errors in units of 16 squared symbol LSBs"),
    ]),
    ("MON_NOISE_Y", 0x0CC, "RO", "Decision error power of Y over the last window", [
        ("SUM", 31, 0, 0, "Sum of squared errors in units of 16 squared symbol LSBs"),
    ]),
    ("MON_SCALE", 0x0D0, "RO", "Demapper scale estimated by the monitor", [
        ("X", 15, 0, 0, "Inverse noise variance of X, 8 fraction bits"),
        ("Y", 31, 16, 0, "Inverse noise variance of Y, 8 fraction bits"),
    ]),
    ("MON_PILOT_X", 0x0D4, "RO", "Pilot bits of X over the last pilot window", [
        ("ERRORS", 9, 0, 0, "Pilot bit errors"),
        ("BITS", 25, 16, 0, "Pilot bits compared"),
    ]),
    ("MON_PILOT_Y", 0x0D8, "RO", "Pilot bits of Y over the last pilot window", [
        ("ERRORS", 9, 0, 0, "Pilot bit errors"),
        ("BITS", 25, 16, 0, "Pilot bits compared"),
    ]),
    ("MON_WIN", 0x0DC, "RO", "Monitor windows completed since rst_n", [
        ("SNR", 15, 0, 0, "Noise windows, wrapping"),
        ("PILOT", 31, 16, 0, "Pilot windows, wrapping"),
    ]),
    ("CNT_STUFF", 0x100, "RO", "Timing stuffs", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_TR_SLIP", 0x104, "RO", "Timing slips", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_BLOCK", 0x108, "RO", "Blocks out of timing recovery", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_OVF", 0x10C, "RO", "Elastic overflows", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_CYCLE_SLIP", 0x110, "RO", "Carrier cycle slips", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_CLIP_XI", 0x114, "RO", "Clipped samples on XI", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_CLIP_XQ", 0x118, "RO", "Clipped samples on XQ", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_CLIP_YI", 0x11C, "RO", "Clipped samples on YI", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_CLIP_YQ", 0x120, "RO", "Clipped samples on YQ", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_LOS", 0x124, "RO", "Loss-of-signal events", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_SINGULAR", 0x128, "RO", "Singular bins", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_CD_SWAP", 0x12C, "RO", "CD bank swaps applied", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_MIMO_SWAP", 0x130, "RO", "Weight swaps applied", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_FRAME", 0x134, "RO", "Frames detected", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_FRAME_MISS", 0x138, "RO", "Frames missed while locked", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_UPDATE", 0x13C, "RO", "Weight updates written", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_FRAME_LOSS", 0x140, "RO", "Frame lock losses", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_EQ_LOSS", 0x144, "RO", "Equalizer lock losses", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_PILOT_ERR_X", 0x148, "RO", "Pilot bit errors on X", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_PILOT_ERR_Y", 0x14C, "RO", "Pilot bit errors on Y", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_SWAP_BLIND", 0x150, "RO", "Weight swaps applied from blind adaptation", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_SWAP_TRAIN", 0x154, "RO", "Weight swaps applied from the training", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_LLR_BLOCK", 0x158, "RO", "LLR blocks out", [("COUNT", 31, 0, 0, "Saturating")]),
    ("CNT_TR_REPEAT", 0x15C, "RO", "Timing presets repeated after a missed pull-in",
     [("COUNT", 31, 0, 0, "Saturating")]),
]

SOFT_RST_CYCLES = 64


def check_map():
    seen = set()
    for name, offset, access, _, fields in REGISTERS:
        assert offset % 4 == 0 and offset < 0x1000, name
        assert offset not in seen, name
        seen.add(offset)
        for fname, msb, lsb, _, _ in fields:
            assert 31 >= msb >= lsb >= 0, (name, fname)


def reset_value(fields):
    value = 0
    for _, msb, lsb, reset, _ in fields:
        if reset:
            value |= (reset & ((1 << (msb - lsb + 1)) - 1)) << lsb
    return value


def verilog_header():
    out = ["// Rockford-DSP register map",
           "// Generated by scripts/gen_regs.py from its register table; do not edit.",
           "",
           "`ifndef RK_REGS_VH",
           "`define RK_REGS_VH",
           "",
           f"`define RK_SOFT_RST_LEN {SOFT_RST_CYCLES}",
           ""]
    for name, offset, access, _, fields in REGISTERS:
        out.append(f"`define RK_REG_{name} 12'h{offset:03X}")
        out.append(f"`define RK_REG_{name}_RESET 32'h{reset_value(fields):08X}")
        for fname, msb, lsb, _, _ in fields:
            out.append(f"`define RK_{name}_{fname}_MSB {msb}")
            out.append(f"`define RK_{name}_{fname}_LSB {lsb}")
        out.append("")
    out.append("`endif")
    return "\n".join(out) + "\n"


def c_header():
    out = ["/* Rockford-DSP register map */",
           "/* Generated by scripts/gen_regs.py from its register table; do not edit. */",
           "",
           "#ifndef RK_REGS_H",
           "#define RK_REGS_H",
           "",
           f"#define RK_SOFT_RST_CYCLES {SOFT_RST_CYCLES}u",
           ""]
    for name, offset, access, _, fields in REGISTERS:
        out.append(f"#define RK_{name}_OFFSET 0x{offset:03X}u")
        out.append(f"#define RK_{name}_RESET 0x{reset_value(fields):08X}u")
        for fname, msb, lsb, _, _ in fields:
            width = msb - lsb + 1
            mask = ((1 << width) - 1) << lsb
            out.append(f"#define RK_{name}_{fname}_SHIFT {lsb}u")
            out.append(f"#define RK_{name}_{fname}_MASK 0x{mask:08X}u")
        out.append("")
    out.append("#endif")
    return "\n".join(out) + "\n"


def rst_table():
    out = [".. Generated by scripts/gen_regs.py from its register table; do not edit.", ""]
    for name, offset, access, desc, fields in REGISTERS:
        title = f"{name} (0x{offset:03X}, {access})"
        out += [title, "^" * len(title), "", desc + ".", "",
                ".. list-table::", "   :header-rows: 1", "",
                "   * - Field", "     - Bits", "     - Reset", "     - Meaning"]
        for fname, msb, lsb, reset, fdesc in fields:
            bits = f"{msb}" if msb == lsb else f"{msb}:{lsb}"
            rst = "build" if reset is None else f"0x{reset:X}"
            out += [f"   * - {fname}", f"     - {bits}", f"     - {rst}", f"     - {fdesc}"]
        out.append("")
    return "\n".join(out) + "\n"


def main():
    check_map()
    root = Path(__file__).resolve().parent.parent
    outputs = {
        root / "rtl" / "rk_regs.vh": verilog_header(),
        root / "sw" / "rk_regs.h": c_header(),
        root / "doc" / "registers.inc": rst_table(),
    }
    if "--check" in sys.argv:
        stale = [str(p.relative_to(root)) for p, text in outputs.items()
                 if not p.exists() or p.read_text() != text]
        if stale:
            print("register headers out of date: " + ", ".join(stale))
            return 1
        print("register headers match scripts/gen_regs.py")
        return 0
    for path, text in outputs.items():
        path.parent.mkdir(parents=True, exist_ok=True)
        path.write_text(text)
        print(f"wrote {path.relative_to(root)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
