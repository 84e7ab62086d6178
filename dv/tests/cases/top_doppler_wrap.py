"""Carrier rates that change sign on the sample where the carrier phase wraps, through restarts applied on a dump.

Each channel is started with a phase that brings its carrier NCO across the 2^48 wrap on its first
dump sample, where a pending RESTART puts in a rate of the other sign (or zero). The cycle count
must step up on a wrap under a non-negative rate and down under a negative one, so the channels that
wrap both ways around the dump end with the cycle count they started the sample with. The epoch
falls on the dump sample of some channels and one sample after it for the others, and its records
must hold the phase, cycle count and rate that the specification's NCO gives here, and match the model.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import carrier_rate_word, code_rate_word, e5b_code, first_dump_sample, plain_secondary  # noqa: E402

SAMPLES = 6500
EPOCH = 2000
CODE_LEN = 63
CODE_RATE = code_rate_word(0.25)
RING_BASE = 0x0001_0000
RING_SIZE = 0x0000_8000
RESTART_AT = 1800
PHASE_ONE = 1 << 48
# a rate that is a whole number of 2^16 units, so START_PHASE can place the phase exactly
RATE = carrier_rate_word(3000.0) >> 16 << 16
HALF = RATE >> 1 >> 16 << 16
LARGEST = (1 << 47) - (1 << 16)
# channel: (dump sample, old rate, new rate, phase on the dump sample)
CHANNELS = {
    1: (EPOCH - 1, RATE, -RATE, HALF),
    10: (EPOCH, RATE, -RATE, HALF),
    19: (EPOCH - 1, -RATE, RATE, PHASE_ONE - HALF),
    28: (EPOCH, -RATE, RATE, PHASE_ONE - HALF),
    37: (EPOCH - 1, RATE, 0, HALF),
    46: (EPOCH - 1, -(1 << 47), LARGEST, PHASE_ONE - (1 << 46)),
    55: (EPOCH - 2, LARGEST, -(1 << 47), 1 << 16),
}


def start_of(dump):
    """START_SAMPLE that puts the first dump on `dump` (a 63-chip epoch at 0.25 chips is 252 samples)."""
    start = dump - CODE_LEN * 4
    assert first_dump_sample(start, CODE_LEN, CODE_RATE) == dump
    return start


def nco(start, dump, old, new, phase_on_dump, until):
    """Phase, cycles and rate in force on sample `until` by the specification, with the start phase."""
    phase0 = (phase_on_dump - (dump - start) * old) % PHASE_ONE
    phase, cycles = phase0, 0
    for sample in range(start, until):
        rate = old if sample < dump else new
        total = phase + rate
        if rate >= 0 and total >= PHASE_ONE:
            cycles += 1
        elif rate < 0 and total < 0:
            cycles -= 1
        phase = total % PHASE_ONE
    rate = old if until < dump else new
    return phase0, phase, cycles % (1 << 32), rate % PHASE_ONE


def words(case, channel, sec, start, rate, phase0):
    return case.channel_words(CODE_LEN, e5b_code(0x0101 + channel, 0x2020 + channel), fe_input=channel % 4, sec=sec,
                              carr_rate=rate, code_rate=CODE_RATE, start_sample=start, start_phase=phase0 >> 16)


def build(case):
    reg = case.reg
    defs = case.defs
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    case.profile(0, [0] * 16)
    case.queue(0, RING_BASE, RING_SIZE)
    for channel, (dump, old, new, phase) in CHANNELS.items():
        start = start_of(dump)
        phase0 = nco(start, dump, old, new, phase, start)[0]
        case.start_channel(channel, words(case, channel, sec, start, old, phase0))
    case.epochs(EPOCH, 4096)

    # the restarts wait for the first pilot dump, which the new rates begin
    case.wait(RESTART_AT)
    for channel, (dump, old, new, phase) in CHANNELS.items():
        rate48 = new % PHASE_ONE
        case.w(case.channel_reg(channel, defs.CTX_CARR_RATE_LO), rate48 & 0xFFFFFFFF)
        case.w(case.channel_reg(channel, defs.CTX_CARR_RATE_HI), rate48 >> 32)
        case.command(channel, defs.CMD_RESTART)
    case.wait(EPOCH + 100)
    for channel in CHANNELS:
        case.r(case.channel_reg(channel, defs.CTX_STATE), 0x0202, 0xFF0F)
    case.wait(SAMPLES - 300)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_REFUSED_COUNT, 0)

    case.check("host_log")
    case.check("model")
    case.check("case", module="top_doppler_wrap", function="check_wraps")


def check_wraps(directory, check, lib):
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    words = lib.ring_words(memory, RING_BASE, RING_SIZE, 0, lib.MEAS_SET_WORDS)
    if words[1] != EPOCH:
        raise lib.Failure(f"the first record set is for sample {words[1]}, expected {EPOCH}")
    lines = []
    for channel, (dump, old, new, phase) in CHANNELS.items():
        start = start_of(dump)
        _, phase_at, cycles, rate = nco(start, dump, old, new, phase, EPOCH)
        record = words[4 + 4 * channel: 8 + 4 * channel]
        seen = (lib.field(record[1], 0, 48), lib.field(record[2], 0, 32), lib.field(record[3], 0, 48))
        if seen != (phase_at, cycles, rate):
            raise lib.Failure(f"channel {channel}: phase, cycles and rate {[hex(v) for v in seen]} on sample {EPOCH}, "
                              f"expected {[hex(v) for v in (phase_at, cycles, rate)]}")
        lines.append(f"{channel}: {cycles:#x} cycles")
    return "phase, cycles and rate as specified on the epoch sample for channels " + ", ".join(lines)
