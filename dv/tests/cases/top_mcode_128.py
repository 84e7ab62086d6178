"""64 channels with memory codes on pilot and data at 1.99 chips per sample: 128 code streams share the code RAM (DR-9)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import carrier_rate_word, code_rate_word, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 3600
CODE_LEN = 1023
START = 2200
EPOCH = 3300
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=100, host_skew=0)
    case.noise(SAMPLES + 64)
    bases = []
    for code in range(16):
        base = 64 * code + 3
        case.memory_code(base, [int(c) for c in case.rng.integers(0, 2, CODE_LEN)])
        bases.append(base)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(CODE_LEN / 1.99 / 56.25e6))
    case.queue(0, RING_BASE, RING_SIZE)
    memory = (1 << defs.CFG_PILOT_MEM) | (1 << defs.CFG_DATA_MEM)
    for channel in range(64):
        pilot = (bases[channel % 8], 0, 0, 0, 0, 0)
        data = (bases[8 + channel // 8], 0, 0, 0, 0, 0)
        words = case.channel_words(CODE_LEN, pilot, data, fe_input=channel % 4, data_en=True, sec=sec,
                                   carr_rate=carrier_rate_word(-3000.0 + 97.0 * channel),
                                   code_rate=code_rate_word(1.99), start_frac=0x0300_0000 * channel,
                                   start_sample=START + channel % 5)
        words[defs.CTX_CFG] |= memory
        case.start_channel(channel, words)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.epochs(EPOCH, 4096)
    case.wait(EPOCH + 200)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(case.queue_reg(0, reg.Q_WRITE_IDX), 2080)

    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=EPOCH, period=4096, active_channels=list(range(64)))])
    case.check("model")
