"""64 channels active, 200-cycle write latency: the record set must be in memory within 9,000 cycles."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import E5B_CHIP_RATE, carrier_rate_word, code_rate_word, e5b_code, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 3500
EPOCH = 2200
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000


def build(case):
    reg = case.reg
    case.params.update(axi_latency=200, host_skew=0)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(255 / 10.23e6))
    case.queue(0, RING_BASE, RING_SIZE)
    for channel in range(64):
        words = case.channel_words(255, e5b_code(1 + 37 * channel, 0x3FFF - 91 * channel), fe_input=channel % 4,
                                   sec=sec, carr_rate=carrier_rate_word(-5000 + 157 * channel),
                                   code_rate=code_rate_word(E5B_CHIP_RATE), start_frac=0x0400_0000 * channel,
                                   start_sample=2000 + (channel % 8))
        case.start_channel(channel, words)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.epochs(EPOCH, 4096)
    case.wait(EPOCH + 9000 // 8 + 20)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)

    case.check("host_log")
    case.check("epoch_latency", ring_base=RING_BASE, epoch_sample=EPOCH, limit=9000)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=EPOCH, period=4096, active_channels=list(range(64)))])
    case.check("model")
