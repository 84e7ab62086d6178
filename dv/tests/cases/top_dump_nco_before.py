"""64 channels dump on one sample: on dump sample + 83 every channel still runs at its start rates."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import carrier_rate_word, code_rate_word, e5b_code, first_dump_sample, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 2900
START = 2000
CODE_LEN = 63
CODE_RATE = code_rate_word(0.25)
CARR_RATE = carrier_rate_word(1000.0)
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=50, host_skew=0)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(CODE_LEN / 0.25 / 56.25e6))
    case.queue(0, RING_BASE, RING_SIZE)
    for channel in range(64):
        words = case.channel_words(CODE_LEN, e5b_code(1 + 37 * channel, 0x3FFF - 91 * channel), fe_input=channel % 4,
                                   sec=sec, carr_rate=CARR_RATE, code_rate=CODE_RATE, start_sample=START)
        case.start_channel(channel, words)
    dump = first_dump_sample(START, CODE_LEN, CODE_RATE)
    apply = dump + defs.UPDATE_DELAY
    case.epochs(apply - 1, 4096)
    case.wait(apply + 400)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_LATE_UPDATE)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=apply - 1, period=4096, active_channels=list(range(64)))])
    case.check("rates_changed", ring_base=RING_BASE, ring_size=RING_SIZE, channels=list(range(64)),
               code_rate=CODE_RATE, carr_rate=CARR_RATE, expect_changed=False)
    case.check("model")
