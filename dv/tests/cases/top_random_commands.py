"""Random channel commands and shadow writes on a fixed seed, with every answer and record judged by the model."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import carrier_rate_word, code_rate_word, e5b_code, plain_secondary, tracking_profile  # noqa: E402

SAMPLES = 6600
CHANNELS = (1, 8, 15, 22, 36, 63)
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000


def build(case):
    reg = case.reg
    defs = case.defs
    rng = case.rng
    case.params.update(axi_latency=40, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, tracking_profile(63 / 0.25 / 56.25e6))
    case.profile(1, tracking_profile(63 / 0.3 / 56.25e6))
    case.queue(0, RING_BASE, RING_SIZE)
    case.epochs(2000, 4096)

    def words(channel, start):
        rate = code_rate_word(0.2 + 0.1 * rng.random())
        return case.channel_words(63, e5b_code(int(rng.integers(1, 1 << 14)), int(rng.integers(1, 1 << 14))),
                                  fe_input=int(rng.integers(4)), profile=int(rng.integers(2)), sec=sec,
                                  carr_rate=carrier_rate_word(float(rng.uniform(-4000, 4000))), code_rate=rate,
                                  start_frac=int(rng.integers(1 << 32)), start_phase=int(rng.integers(1 << 32)),
                                  start_sample=start)

    now = 150
    while now < SAMPLES - 500:
        case.wait(now)
        channel = int(rng.choice(CHANNELS))
        op = rng.random()
        if op < 0.35:
            for index, value in enumerate(words(channel, now + int(rng.integers(50, 160)))):
                case.wv(case.channel_reg(channel, index), value)
            case.wv(reg.REG_CH_CMD, (defs.CMD_START << reg.CMD_OP_LSB) | channel)
        elif op < 0.5:
            case.wv(reg.REG_CH_CMD, (defs.CMD_STOP << reg.CMD_OP_LSB) | channel)
        elif op < 0.75:
            offsets = [int(v) & 0xFF for v in rng.integers(-100, 100, 4)]
            case.wv(case.channel_reg(channel, defs.CTX_TAPS_LO),
                    offsets[0] | (offsets[1] << 8) | (offsets[2] << 16) | (offsets[3] << 24))
            case.wv(reg.REG_CH_CMD, (defs.CMD_COMMIT << reg.CMD_OP_LSB) | channel)
        else:
            case.wv(case.channel_reg(channel, defs.CTX_CODE_RATE), code_rate_word(0.2 + 0.1 * rng.random()))
            case.wv(reg.REG_CH_CMD, (defs.CMD_RESTART << reg.CMD_OP_LSB) | channel)
        case.rv(case.channel_reg(channel, defs.CTX_STATE))
        now += int(rng.integers(20, 260))
    case.wait(SAMPLES - 300)
    case.rv(reg.REG_REFUSED_COUNT)
    case.rv(reg.REG_STALE_COUNT)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("model")
