"""Codeless monitor in the block: aided by a tracked channel, its records reach the symbol ring framed as specified.

The satellite sends its pilot alone, and the monitor squares that pilot code away like an unknown one, so the
squared correlation peaks at the prompt. A satellite with data and pilot of equal power in quadrature would not
do, because the complex square of their sum has a sign that changes from chip to chip. The values of the sums
are left to the model; this case checks the register window, the framing of every record entry in memory, the
record cadence and the peak of the shape.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B, Satellite, gold_code, plain_secondary, tracking_profile  # noqa: E402,E501

SAMPLES = 9000
CODE_LEN = 255
SYMBOL_BASE = 0x0003_0000
SYMBOL_SIZE = 0x0000_2000
AID_CHANNEL = 13
ENTRIES = 26
MONITOR_TYPE = 0x43

# Register offsets inside the window at 0x0900
MON_WINDOW = 0x0900
MON_CTRL, MON_AID, MON_CHIP_RATIO, MON_CARR_RATIO, MON_SPACING, MON_SUBCARRIER = 0x00, 0x04, 0x08, 0x0C, 0x18, 0x1C
MON_STATUS = 0x80


def fast_lock_profile():
    words = tracking_profile(CODE_LEN / 10.23e6)
    words[9] = 32768 | (1 << 16)   # PLL_LOCK: cos 2phi over 0.5, short filter
    words[11] = 2 | (20 << 8)      # LADDER: phase lock after two updates
    return words


def build(case):
    reg = case.reg
    # Squaring needs a strong signal over one short epoch: 2.5 against a noise of 2 per rail
    sat = Satellite(0, (0x1F00, 0x00F1), (0x3003, 0x0ACE), CODE_LEN, -2200.0, 377, amplitude=2.5, phase=1.0)
    case.noise(SAMPLES + 64)
    pilot = gold_code(E5B_TAPS_A, sat.pilot[1], E5B_TAPS_B, sat.pilot[3], E5B_STAGES, CODE_LEN)
    case.add_signal(sat.fe_input, pilot, sat.rate, sat.epoch_sample, sat.doppler, sat.amplitude, sat.phase)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    start, frac, phase = sat.aligned_start(400)
    case.start_channel(AID_CHANNEL, sat.words(case, start, frac, phase, sec, doppler_error=-60.0))

    # The window answers, and unmapped offsets answer SLVERR
    case.r(reg.REG_CAPS, 1 << reg.CAPS_CODELESS, 1 << reg.CAPS_CODELESS)
    case.w(MON_WINDOW + MON_SPACING, 0x0200_0000)
    case.r(MON_WINDOW + MON_SPACING, 0x0200_0000)
    case.re(MON_WINDOW + 0x40)
    case.r(MON_WINDOW + MON_STATUS, 0, 0x3)

    # Passive monitoring with the chip and carrier timing of the aiding channel. The delays are 1/20 chip
    # apart, so delays 0 and 20 lie half a chip off the prompt, where the squared correlation of a
    # BPSK chip is half its peak.
    case.w(MON_WINDOW + MON_AID, AID_CHANNEL)
    case.w(MON_WINDOW + MON_CHIP_RATIO, 4096)
    case.w(MON_WINDOW + MON_CARR_RATIO, 0x8000)
    case.w(MON_WINDOW + MON_SUBCARRIER, 1)
    case.w(MON_WINDOW + MON_SPACING, 0x0CCC_CCCD)
    case.w(MON_WINDOW + MON_CTRL, 1 | (1 << 8))
    case.wait(3000)
    case.r(MON_WINDOW + MON_STATUS, 0x1, 0x3)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log")
    case.check("case", module="top_codeless_smoke", function="check_monitor_records", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE, channel=AID_CHANNEL, epoch_samples=CODE_LEN * 56.25e6 / 10.23e6,
               min_records=3)


def check_monitor_records(directory, check, lib):
    """Every monitor entry framed, records of 26 in order, one per aiding epoch, peaking at the prompt."""
    base, size = check["ring_base"], check["ring_size"]
    words = []
    for burst in lib.bursts(directory):
        if base <= burst["addr"] < base + size and burst["resp"] == 0 and burst["segment"] == 0:
            words.extend(burst["data"])
    entries = [(words[k], words[k + 1]) for k in range(0, len(words) - 1, 2)
               if lib.field(words[k], 56, 8) == MONITOR_TYPE]
    if len(entries) % ENTRIES:
        raise lib.Failure(f"{len(entries)} monitor entries, not whole records of {ENTRIES}")
    records = [entries[k:k + ENTRIES] for k in range(0, len(entries), ENTRIES)]
    if len(records) < check["min_records"]:
        raise lib.Failure(f"{len(records)} monitor records, expected at least {check['min_records']}")
    ends = []
    for number, record in enumerate(records):
        sequence = lib.field(record[0][1], 56, 8)
        if sequence != number:
            raise lib.Failure(f"record {number}: sequence number {sequence}")
        for index, (word0, word1) in enumerate(record):
            if lib.field(word0, 48, 8) != index or lib.field(word1, 56, 8) != sequence:
                raise lib.Failure(f"record {number} entry {index}: index {lib.field(word0, 48, 8)}, "
                                  f"sequence {lib.field(word1, 56, 8)}")
        header = record[0][1]
        if lib.field(header, 0, 6) != check["channel"] or lib.field(header, 14, 5) != 1:
            raise lib.Failure(f"record {number}: header channel {lib.field(header, 0, 6)}, "
                              f"length {lib.field(header, 14, 5)}")
        if lib.field(header, 19, 1) != (number == 0):
            raise lib.Failure(f"record {number}: FIRST bit {lib.field(header, 19, 1)}")
        ends.append(lib.field(record[0][0], 0, 48))

        def magnitude(entry):
            real = lib.field(entry[0], 0, 48) - (lib.field(entry[0], 47, 1) << 48)
            imag = lib.field(entry[1], 0, 48) - (lib.field(entry[1], 47, 1) << 48)
            return abs(complex(real, imag))

        prompt = magnitude(record[11])
        outer = max(magnitude(record[1]), magnitude(record[21]))
        if prompt < 1.4 * outer:
            raise lib.Failure(f"record {number}: prompt magnitude {prompt:.3g} not 1.4 times the outer "
                              f"delays ({outer:.3g})")
    for first, second in zip(ends, ends[1:]):
        if abs((second - first) - check["epoch_samples"]) > 1:
            raise lib.Failure(f"integration ends {first} and {second}, expected one epoch "
                              f"({check['epoch_samples']:.1f} samples) apart")
    return f"{len(records)} monitor records, ends {ends}"
