"""The four-input build: CAPS, the unmapped windows of inputs 4 and 5, their refused selects and a short track.

CAPS must report four inputs beside every unit. The conditioning blocks of inputs 4 and 5
(0x0300 to 0x037F) and the blanker and notch slices at offsets 0x80 to 0xBF must answer every
access with SLVERR and read 0, and a write there must not reach the slices of inputs 0 and 1,
onto which a two-bit decode would fold it. A START and a COMMIT whose CFG names input 4 or 5,
an ACQ_PUSH on input 4 or 5 and a MON_AID write with OWN_INPUT and AID_INPUT 4 or 5 are refused.
Two E5b-like satellites on inputs 0 and 3 are tracked, their dumps and records must match the
model, and every measurement header must show the strobe phases of inputs 4 and 5 as 0.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import regs  # noqa: E402
from tbcase import Satellite, e5b_code, plain_secondary  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 6800
CODE_LEN = 255
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
FIRST_EPOCH = 1500
EPOCH_PERIOD = 4096
IDLE = 20
CMD_REFUSED = 1 << regs.INT_CMD_REFUSED
WINDOW_SLICE = 0x80


def satellites():
    return {
        0: Satellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), CODE_LEN, 1500.0, 600),
        13: Satellite(3, (0x1F00, 0x00F1), (0x3003, 0x0ACE), CODE_LEN, -2200.0, 377, phase=1.0),
    }


def caps(reg):
    """CAPS of the four-input build: eight engines, every unit, ACQ_LOG2N_MAX 15 and four inputs."""
    units = ((1 << reg.CAPS_NOTCH) | (1 << reg.CAPS_CODELESS) | (1 << reg.CAPS_ACQ) | (1 << reg.CAPS_BLANKER)
             | (1 << reg.CAPS_LOOP) | (1 << reg.CAPS_DMA))
    return ((8 << reg.CAPS_ENGINES_LSB) | units | ((15 - reg.CAPS_ACQ_LOG2N_BASE) << reg.CAPS_ACQ_LOG2N_LSB)
            | (4 << reg.CAPS_INPUTS_LSB))


def build(case):
    reg = case.reg
    d = case.defs
    case.build("four_input")
    case.noise(SAMPLES + 64)
    sats = satellites()
    for sat in sats.values():
        sat.render(case)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.r(reg.REG_CAPS, caps(reg))

    plan = {0: 40.0, 13: -60.0}
    words = {}
    for channel, error in plan.items():
        start, frac, phase = sats[channel].aligned_start(350)
        words[channel] = sats[channel].words(case, start, frac, phase, sec, doppler_error=error)
        case.start_channel(channel, words[channel])
    case.epochs(FIRST_EPOCH, EPOCH_PERIOD)

    case.comment("known values in the slices of inputs 0 and 1, none of which changes the samples")
    known = {}
    for k in (0, 1):
        known[case.cond_reg(k, reg.COND_CTRL)] = (8 + k) << reg.COND_AGC_WINDOW_LSB
        known[case.cond_reg(k, reg.COND_NCO_RATE)] = 0x1234_0000 + k
        known[case.cond_reg(k, reg.COND_HIST_ADDR)] = 3 + k
        known[case.blanker_reg(k, reg.BLANK_THRESHOLD)] = 0x0A0 + k
        known[case.blanker_reg(k, reg.BLANK_GUARD)] = (5 + k) | (17 << reg.BLANK_POST_LSB)
        known[case.notch_reg(k, reg.NOTCH0_CTRL)] = (5 << reg.NOTCH_RADIUS_LSB) | ((10 + k) << reg.NOTCH_STEP_LSB)
        known[case.notch_reg(k, reg.NOTCH1_CTRL)] = (3 << reg.NOTCH_RADIUS_LSB) | ((12 + k) << reg.NOTCH_STEP_LSB)
    for addr, value in known.items():
        case.w(addr, value)

    case.comment("the windows of inputs 4 and 5: every read and write answers SLVERR")
    for k in (4, 5):
        for offset in range(0, reg.COND_STRIDE, 4):
            case.re(case.cond_reg(k, offset))
    for window in (reg.BLANKER_WINDOW, reg.NOTCH_WINDOW):
        for offset in range(WINDOW_SLICE, WINDOW_SLICE + 2 * reg.BLANK_STRIDE, 4):
            case.re(window + offset)
    for k in (4, 5):
        case.we(case.cond_reg(k, reg.COND_CTRL), 0x0A13)
        case.we(case.cond_reg(k, reg.COND_NCO_RATE), 0x0100_0000)
        case.we(case.cond_reg(k, reg.COND_HIST_ADDR), 9)
        case.we(case.blanker_reg(k, reg.BLANK_THRESHOLD), 0x3FF)
        case.we(case.blanker_reg(k, reg.BLANK_GUARD), 0x7F | (0xFF << reg.BLANK_POST_LSB))
        case.we(case.blanker_reg(k, reg.BLANK_FLOOR), 0x1234)
        case.we(case.blanker_reg(k, reg.BLANK_COUNT), 77)
        case.we(case.notch_reg(k, reg.NOTCH0_CTRL), (7 << reg.NOTCH_RADIUS_LSB) | (20 << reg.NOTCH_STEP_LSB))
        case.we(case.notch_reg(k, reg.NOTCH0_FREQ), 0x0400_0000)
        case.we(case.notch_reg(k, reg.NOTCH1_CTRL), (8 << reg.NOTCH_RADIUS_LSB) | (21 << reg.NOTCH_STEP_LSB))
    for addr, value in known.items():
        case.r(addr, value)

    case.comment("a START and a COMMIT on inputs 4 and 5 are refused, a START on input 2 goes ahead")
    idle = case.channel_words(CODE_LEN, e5b_code(0x0055, 0x2AAA), e5b_code(0x0101, 0x0202), sec=sec,
                              code_rate=words[0][d.CTX_CODE_RATE], start_sample=SAMPLES)
    refused = 0
    for fe_input in (4, 5):
        idle[d.CTX_CFG] = (idle[d.CTX_CFG] & ~case.input_cfg(7)) | case.input_cfg(fe_input)
        case.w(case.channel_reg(IDLE, d.CTX_CFG), idle[d.CTX_CFG])
        for index in range(1, 24):
            case.w(case.channel_reg(IDLE, index), idle[index])
        case.command(IDLE, d.CMD_START, refused=True)
        refused += 1
        case.r(reg.REG_REFUSED_COUNT, refused)
        case.r(case.channel_reg(IDLE, d.CTX_STATE), 0, 0xFF1F)
    case.r(reg.REG_INT_STATUS, CMD_REFUSED, CMD_REFUSED)
    track = words[0]
    case.wait(track[d.CTX_START_SAMPLE_LO] + 100)
    for fe_input in (4, 5):
        case.w(case.channel_reg(0, d.CTX_CFG), (track[d.CTX_CFG] & ~case.input_cfg(7)) | case.input_cfg(fe_input))
        case.command(0, d.CMD_COMMIT, refused=True)
        refused += 1
        case.r(reg.REG_REFUSED_COUNT, refused)
        case.r(case.channel_reg(0, d.CTX_STATE), 2 | (1 << 8), 0xFF1F)
    case.w(case.channel_reg(0, d.CTX_CFG), track[d.CTX_CFG])
    case.w(case.channel_reg(IDLE, d.CTX_CFG), (idle[d.CTX_CFG] & ~case.input_cfg(7)) | case.input_cfg(2))
    case.command(IDLE, d.CMD_START)
    case.r(case.channel_reg(IDLE, d.CTX_STATE), 1 | (1 << 8), 0xFF1F)
    case.r(reg.REG_REFUSED_COUNT, refused)

    case.comment("pushes on inputs 4 and 5 are refused and take no sequence number")
    acquisition = acqcase.AcqHost(case)
    for fe_input, count in ((4, 1), (5, 2)):
        acquisition.stage(acqcase.request_words(input=fe_input))
        acquisition.push(refused=True)
        acquisition.read(regs.ACQ_REFUSED_COUNT, count)
    acquisition.read(regs.ACQ_NEXT_SEQ, 0)
    acquisition.read(regs.ACQ_STATUS, 0, 0xF)

    case.comment("MON_AID with OWN_INPUT on inputs 4 and 5 is refused, and accepted with OWN_INPUT clear")
    monitor = case.monitor_reg
    own = 1 << reg.MON_AID_OWN_INPUT
    for fe_input, count in ((4, 1), (5, 2)):
        case.we(monitor(reg.MON_AID), own | (fe_input << reg.MON_AID_INPUT_LSB) | 13)
        case.r(monitor(reg.MON_AID), 0)
        case.r(monitor(reg.MON_REFUSED_COUNT), count)
    case.w(monitor(reg.MON_AID), (4 << reg.MON_AID_INPUT_LSB) | 13)
    case.r(monitor(reg.MON_AID), (4 << reg.MON_AID_INPUT_LSB) | 13)
    case.we(monitor(reg.MON_AID), own | (5 << reg.MON_AID_INPUT_LSB) | 13)
    case.r(monitor(reg.MON_AID), (4 << reg.MON_AID_INPUT_LSB) | 13)
    case.w(monitor(reg.MON_AID), own | (3 << reg.MON_AID_INPUT_LSB) | 13)
    case.r(monitor(reg.MON_REFUSED_COUNT), 3)

    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_REFUSED_COUNT, refused)

    idle_channels = [ch for ch in range(64) if ch not in (0, 13, IDLE)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=FIRST_EPOCH, period=EPOCH_PERIOD, idle_channels=idle_channels,
                            active_channels=[0, 13])])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=[0, 13])
    case.check("dumps", channels=[0, 13], min_dumps=6)
    case.check("case", module="top_four_input", function="check_headers", count=2)
    case.check("model")


def check_headers(directory, check, lib):
    """Header word 0 of every set: inputs 4 and 5 in [13:8] read 0, inputs 0 to 3 carry their phases."""
    params = lib.params_of(directory)
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    for index in range(check["count"]):
        header = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, 1)[0]
        high = lib.field(header, 8, 6)
        low = [lib.field(header, 16 + 3 * k, 3) for k in range(4)]
        want = [int(params[f"phase{k}"][0]) for k in range(4)]
        if high or low != want:
            raise lib.Failure(f"set {index}: header word 0 {header:#x}, phases of inputs 4 and 5 {high:#x} "
                              f"(expected 0), of inputs 0 to 3 {low} (expected {want})")
    return f"{check['count']} headers with the phases of inputs 4 and 5 at 0"
