"""64 channels locked on double-delta dump on one sample: every update is in force on dump sample + 84, none late."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import (carrier_rate_word, code_rate_word, double_delta_profile, e5b_code, first_dump_sample,  # noqa: E402
                    plain_secondary, tracking_profile, warm_word)
from jndmodel import defs as spec_defs, regs as spec_regs  # noqa: E402

SAMPLES = 2900
START = 2000
CODE_LEN = 63
CODE_RATE = code_rate_word(0.25)
CARR_RATE = carrier_rate_word(1000.0)
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000
UPDATE_LATENCY = 100


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=50, host_skew=0)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)

    # Warm starts in the locked state with DD_COUNT 0 and a code-lock threshold that noise passes,
    # so that the first update of every channel already runs on double-delta
    profile = double_delta_profile(tracking_profile(CODE_LEN / 0.25 / 56.25e6), dd_count=0, cl_thr=255,
                                   dll_k1=(3000, 8))
    case.profile(0, profile)
    case.queue(0, RING_BASE, RING_SIZE)
    for channel in range(64):
        words = case.channel_words(CODE_LEN, e5b_code(1 + 37 * channel, 0x3FFF - 91 * channel), fe_input=channel % 4,
                                   sec=sec, carr_rate=CARR_RATE, code_rate=CODE_RATE, start_sample=START,
                                   warm=warm_word(case))
        case.start_channel(channel, words)
    dump = first_dump_sample(START, CODE_LEN, CODE_RATE)
    apply = dump + defs.UPDATE_DELAY
    case.epochs(apply, 4096)
    case.wait(apply + 400)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_LATE_UPDATE)
    case.r(spec_regs.REG_DD_FALLBACK_COUNT, 0)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=apply, period=4096, active_channels=list(range(64)))])
    case.check("rates_changed", ring_base=RING_BASE, ring_size=RING_SIZE, channels=list(range(64)),
               code_rate=CODE_RATE, carr_rate=CARR_RATE, report_figure=8 * defs.UPDATE_DELAY + 7)
    case.check("case", module="top_dump_nco_dd", function="check_double_delta")
    case.check("dumps", min_dumps=64)
    case.check("model")


def check_double_delta(directory, check, lib):
    """Every channel's update on the apply sample reports the locked state on double-delta (bit 7 clear)."""
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    words = lib.ring_words(memory, RING_BASE, RING_SIZE, 0, lib.MEAS_SET_WORDS)
    eml = []
    for channel in range(64):
        status = lib.field(words[4 + 4 * channel + 3], 48, 16)
        if lib.field(status, 0, 2) != 3 or lib.field(status, 7, 1):
            eml.append((channel, hex(status)))
    if eml:
        raise lib.Failure(f"channels not on double-delta in the apply record (channel, status): {eml[:8]}")

    # The dump log has the cycle of every issue. Each update leaves a fixed 100 cycles after its
    # issue, which the loop's checker asserts, and must be out before the apply at dump + 84 samples.
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
    import check_dumps
    dump = first_dump_sample(START, CODE_LEN, CODE_RATE)
    issues = sorted(cycle - 8 * record.sample for cycle, _, record in check_dumps.read_dumps(directory)
                    if record.sample == dump)
    if len(issues) != 64:
        raise lib.Failure(f"{len(issues)} issues of the dump on sample {dump}, expected 64")
    last = issues[-1] + UPDATE_LATENCY
    print(f"FIGURE dump_to_last_issue_cycles {issues[-1]}, last update out at {last} (apply at "
          f"{8 * spec_defs.UPDATE_DELAY})")
    if last >= 8 * spec_defs.UPDATE_DELAY:
        raise lib.Failure(f"the last update leaves {last} cycles after the dump sample, after the apply")
    return f"64 channels locked on double-delta, issued from {issues[0]} to {issues[-1]} cycles after the dump sample"
