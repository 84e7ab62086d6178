"""E6-structured memory codes at the top of the 4,096-word code RAM across its wrap, tracked on inputs 4 and 5.

The satellite sends a data code with a symbol per epoch and, on the same carrier phase as E6-B and
E6-C are, a pilot code with a 100-chip secondary code, 5,115 chips each at 5.115 Mchip/s (1 ms
epochs). The chips of both codes and of the secondary code are random values of this case,
because the reference documents give no E6 codes. The data code is stored at BASE 3,976 (words 3,976 to 4,055) and the pilot code right
after it at BASE 4,056, so the pilot runs from word 4,095 on to word 0. The codes are written in
one run of MCODE_DATA writes, whose address wraps from 4,095 to 0, and read back the same way.

Channel A on input 4 starts warm in the locked stage with wipe on and a two-epoch pilot
integration, on the epoch whose secondary chip is 99, so its first pilot integration is cut short
by the secondary wrap and its data prompt posts a data-only dump between the pilot dumps. Channel
B on input 5 (the same satellite in its own noise) starts cold with the codes swapped, so its data
stream is the one that crosses the RAM's wrap. Every dump, record and symbol must match the model,
and from the stimulus channel A must stay on the code and report the signal's secondary position.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import check_dumps  # noqa: E402
from tbcase import SAMPLE_RATE, code_rate_word, exact_doppler, carrier_rate_word, tracking_profile  # noqa: E402

CODE_LEN = 5115
CHIP_RATE_HZ = 5.115e6
CARRIER_HZ = 1278.75e6
WORDS = (CODE_LEN + 63) // 64
DATA_BASE = 3976
PILOT_BASE = 4056
SEC_LEN = 100
SEC_ENTRY = 1
# The pilot's secondary chip on the epoch that begins at the start
START_SEC = 99
PILOT_LEN = 2
EPOCHS = 3
CHANNEL_A = 2
CHANNEL_B = 5
INPUT_A = 4
INPUT_B = 5
DOPPLER_HZ = 650.0
EARLIEST_START = 2400
EPOCH_FIRST = 12000
EPOCH_PERIOD = 50000
RING_BASE = 0x0002_0000
RING_SIZE = 0x0001_0000
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_1000
EPOCH_SAMPLES = 56250
SAMPLES = EARLIEST_START + 200 + EPOCHS * EPOCH_SAMPLES + 1400


def chips_value(chips):
    return sum(int(bit) << index for index, bit in enumerate(chips))


def memory_words(chips):
    """64-bit RAM words of a memory code, chip c in bit c mod 64 of word c / 64."""
    return [chips_value(chips[64 * k:64 * k + 64]) for k in range((len(chips) + 63) // 64)]


def aiding_word(chips_per_sample, carrier_hz):
    """Profile word AIDING for a code whose chip rate follows the carrier."""
    return int(round(chips_per_sample * SAMPLE_RATE / carrier_hz * (1 << 20))) | (30 << 16)


def dll_gain(step, samples):
    """DLL_K1 that moves the code by `step` of its error per update, for updates `samples` apart.

    eC is about 2^16 times the error in chips with the taps half a chip either side, and the rate
    correction is eC * K * 2^S / 2^16 in 2^-30 chip per sample. The profile of the short test
    codes has about 500 times the gain of a step of 0.1 at 1 ms, which makes the DLL diverge.
    """
    return int(round(step * (1 << 30) / samples)) & 0xFFFF


class E6Satellite:
    """Data code with symbols and pilot code with a secondary code on one carrier phase, both memory codes."""

    def __init__(self, data, pilot, secondary, symbols, doppler_hz, epoch_sample, phase, amplitude=0.8):
        self.data = np.asarray(data, dtype=np.uint8)
        self.pilot = np.asarray(pilot, dtype=np.uint8)
        self.secondary = np.asarray(secondary, dtype=np.uint8)
        self.symbols = np.asarray(symbols, dtype=np.uint8)
        self.doppler = exact_doppler(doppler_hz)
        self.rate = (CHIP_RATE_HZ / SAMPLE_RATE) * (1.0 + self.doppler / CARRIER_HZ)
        self.epoch_sample = epoch_sample
        self.phase = phase
        self.amplitude = amplitude
        self.sec_shift = 0

    def position(self, sample):
        """Chips since chip 0 of the signal's epoch 0, at a processed sample."""
        return (sample - self.epoch_sample) * self.rate

    def epoch_of(self, sample):
        return int(math.floor(self.position(sample) / CODE_LEN))

    def render(self, case, fe_input):
        n = np.arange(case.fe_periods) + case.defs.FE_DELAY
        chips = (n - self.epoch_sample) * self.rate
        index = np.floor(chips).astype(np.int64) % CODE_LEN
        epoch = np.floor(chips / CODE_LEN).astype(np.int64)
        data = (1.0 - 2.0 * self.data[index]) * (1.0 - 2.0 * self.symbols[epoch % len(self.symbols)])
        pilot = (1.0 - 2.0 * self.pilot[index]) * (1.0 - 2.0 * self.secondary[(epoch + self.sec_shift) % SEC_LEN])
        theta = 2 * np.pi * self.doppler * n / SAMPLE_RATE + self.phase
        case.add_waveform(fe_input, self.amplitude * (data + pilot) * np.exp(1j * theta))

    def start(self, earliest):
        """First sample from `earliest` that lies within one sample's advance after a code epoch."""
        for sample in range(earliest, earliest + 60000):
            within = self.position(sample) % CODE_LEN
            if within < self.rate:
                return sample, int(within * (1 << 32)) & 0xFFFFFFFF
        raise ValueError("no epoch found")

    def phase_word(self, sample):
        cycles = self.doppler * sample / SAMPLE_RATE + self.phase / (2 * np.pi)
        return int((cycles % 1.0) * (1 << 32)) & 0xFFFFFFFF


def satellite(rng):
    data = [int(c) for c in rng.integers(0, 2, CODE_LEN)]
    pilot = [int(c) for c in rng.integers(0, 2, CODE_LEN)]
    secondary = [int(c) for c in rng.integers(0, 2, SEC_LEN)]
    symbols = [int(c) for c in rng.integers(0, 2, 16)]
    return E6Satellite(data, pilot, secondary, symbols, DOPPLER_HZ, EARLIEST_START + 36.6, phase=0.6)


def build(case):
    reg = case.reg
    defs = case.defs
    case.build("default", engines=1)
    case.params["samples"] = SAMPLES
    sat = satellite(case.rng)
    start, frac = sat.start(EARLIEST_START)
    # the epoch that begins at the start carries secondary chip START_SEC
    sat.sec_shift = (START_SEC - sat.epoch_of(start + 1)) % SEC_LEN
    case.noise(SAMPLES + 64)
    sat.render(case, INPUT_A)
    sat.render(case, INPUT_B)

    # Both codes in one run of writes through the wrap, then read back the same way
    words = memory_words(sat.data) + memory_words(sat.pilot)
    case.w(reg.REG_MCODE_ADDR, DATA_BASE)
    for value in words:
        case.w(reg.REG_MCODE_DATA_HI, value >> 32)
        case.w(reg.REG_MCODE_DATA_LO, value & 0xFFFFFFFF)
    case.r(reg.REG_MCODE_ADDR, (DATA_BASE + 2 * WORDS) % defs.MCODE_DEPTH, defs.MCODE_DEPTH - 1)

    case.secondary_entry(0, 0)
    case.secondary_entry(SEC_ENTRY, chips_value(sat.secondary))
    profile = tracking_profile(CODE_LEN / CHIP_RATE_HZ)
    profile[5] = dll_gain(0.1, EPOCH_SAMPLES)
    profile[7] = aiding_word(sat.rate, CARRIER_HZ)
    case.profile(0, profile)
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)

    memory = (1 << defs.CFG_PILOT_MEM) | (1 << defs.CFG_DATA_MEM)
    carr_rate = carrier_rate_word(sat.doppler)
    code_rate = code_rate_word(sat.rate)
    warm = ((3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN) | (START_SEC << defs.WARM_PILOT_OFF_LSB)
            | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG))
    sec_a = ((SEC_ENTRY << defs.SEC_PILOT_IDX_LSB) | (SEC_LEN << defs.SEC_PILOT_LEN_LSB)
             | (0 << defs.SEC_DATA_IDX_LSB) | (1 << defs.SEC_DATA_LEN_LSB))
    words_a = case.channel_words(CODE_LEN, (PILOT_BASE, 0, 0, 0, 0, 0), (DATA_BASE, 0, 0, 0, 0, 0), data_en=True,
                                 sec=sec_a, carr_rate=carr_rate, code_rate=code_rate, start_frac=frac,
                                 start_phase=sat.phase_word(start), start_sample=start,
                                 pilot_len=PILOT_LEN, data_len=1, warm=warm)
    words_a[defs.CTX_CFG] |= memory | case.input_cfg(INPUT_A)

    # channel B has the codes the other way round, so its data stream reads the pilot code across the wrap
    sec_b = ((0 << defs.SEC_PILOT_IDX_LSB) | (1 << defs.SEC_PILOT_LEN_LSB)
             | (SEC_ENTRY << defs.SEC_DATA_IDX_LSB) | (SEC_LEN << defs.SEC_DATA_LEN_LSB))
    words_b = case.channel_words(CODE_LEN, (DATA_BASE, 0, 0, 0, 0, 0), (PILOT_BASE, 0, 0, 0, 0, 0), data_en=True,
                                 sec=sec_b, carr_rate=carr_rate, code_rate=code_rate, start_frac=frac,
                                 start_phase=sat.phase_word(start), start_sample=start)
    words_b[defs.CTX_CFG] |= memory | case.input_cfg(INPUT_B)
    case.start_channel(CHANNEL_A, words_a)
    case.start_channel(CHANNEL_B, words_b)
    case.epochs(EPOCH_FIRST, EPOCH_PERIOD)

    # Read back while the channels run: reads share the port with the fetches and change nothing
    case.w(reg.REG_MCODE_ADDR, DATA_BASE)
    for value in words:
        case.r(reg.REG_MCODE_DATA_LO, value & 0xFFFFFFFF)
        case.r(reg.REG_MCODE_DATA_HI, value >> 32)
    case.r(reg.REG_MCODE_ADDR, (DATA_BASE + 2 * WORDS) % defs.MCODE_DEPTH, defs.MCODE_DEPTH - 1)
    case.r(reg.REG_REFUSED_COUNT, 0)

    case.wait(SAMPLES - 60)
    case.r(reg.REG_LATE_COUNT, 0)
    case.rv(case.queue_reg(1, reg.Q_WRITE_IDX))

    epochs = [EPOCH_FIRST + k * EPOCH_PERIOD for k in range(4) if EPOCH_FIRST + k * EPOCH_PERIOD < SAMPLES - 1300]
    idle = [ch for ch in range(64) if ch not in (CHANNEL_A, CHANNEL_B)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=len(epochs), start=EPOCH_FIRST, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[CHANNEL_A, CHANNEL_B])])
    case.check("dumps", min_dumps=2 * EPOCHS)
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=[CHANNEL_A], min_count=EPOCHS - 1)
    case.check("case", module="top_e6_mcode_wrap", function="check_tracking", epochs=epochs,
               epoch_sample=sat.epoch_sample, rate=sat.rate, sec_shift=sat.sec_shift)
    case.check("model")


def check_tracking(directory, check, lib):
    """Channel A on the signal's code and secondary position at every epoch, channel B on its code."""
    def position(sample):
        return (sample - check["epoch_sample"]) * check["rate"]

    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    worst = {CHANNEL_A: 0.0, CHANNEL_B: 0.0}
    for index, sample in enumerate(check["epochs"]):
        words = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
        if words[1] != sample:
            raise lib.Failure(f"record set {index} is for sample {words[1]}, expected {sample}")
        truth = position(sample) % CODE_LEN
        for channel, limit in ((CHANNEL_A, 0.1), (CHANNEL_B, 0.25)):
            record = words[4 + 4 * channel: 8 + 4 * channel]
            chip = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
            error = (chip - truth + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2
            worst[channel] = max(worst[channel], abs(error))
            if abs(error) > limit:
                raise lib.Failure(f"epoch {sample}: channel {channel} at chip {chip:.4f}, the signal at {truth:.4f}")
        reported = lib.field(words[4 + 4 * CHANNEL_A], 57, 7)
        sent = (math.floor(position(sample) / CODE_LEN) + check["sec_shift"]) % SEC_LEN
        if reported != sent:
            raise lib.Failure(f"epoch {sample}: channel {CHANNEL_A} reports secondary position {reported}, "
                              f"the signal sends chip {sent}")

    # the integrations the case is built for: cut short by the secondary wrap, a data-only dump, a full one
    dumps = [record for _, channel, record in check_dumps.read_dumps(directory) if channel == CHANNEL_A]
    kinds = [(record.pilot_done, record.data_done, record.pilot_pos) for record in dumps[:3]]
    expected = [(1, 1, START_SEC), (0, 1, 0), (1, 1, (START_SEC + PILOT_LEN) % SEC_LEN)]
    if kinds != expected:
        raise lib.Failure(f"channel {CHANNEL_A} dumps (pilot done, data done, pilot position) {kinds}, "
                          f"the case is built for {expected}")
    return (f"{len(check['epochs'])} record sets, code within {worst[CHANNEL_A]:.4f} and {worst[CHANNEL_B]:.4f} "
            "chip of the signal, secondary position on the signal's, dumps " + str(kinds))
