"""Secondary-code and bit sync over a 128-chip pilot secondary code whose wrap falls at the sync job and its result.

Two satellites send a pilot with a 128-chip secondary code and, on the same carrier phase, a data
code with alternating bits of BIT_EPOCHS epochs. Four channels are warm-started in phase lock with
pilot offsets that put the launching dump (the 128th sign pushed) on positions 127, 0, 126 and 99,
so the code wraps right at the launch, right before it, or at the dump that uses the result.
Channels 0 and 2 also run bit sync. Every dump and record must match the model. From the stimulus,
each channel must reach the locked state with the pilot position of the signal and the sync flag,
the bit-sync channels' symbols must start on bit edges and follow the bits, and every pilot dump
in phase lock after the first, one epoch after the one before, must count in SPACING_COUNT.
"""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (E5B_CHIP_RATE, SAMPLE_RATE, carrier_rate_word, code_rate_word, e5b_code,  # noqa: E402
                    exact_doppler, gold_code, E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B)
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 34000
CODE_LEN = 31
PILOT_LEN = 16
BIT_EPOCHS = 16
SEC_LEN = 128
RING_BASE = 0x0001_0000
RING_SIZE = 0x0001_0000
SYMBOL_BASE = 0x0003_0000
SYMBOL_SIZE = 0x0000_4000
EPOCH_FIRST = 26000
HISTORY = 128
SYNC_THR = 100
BIT_THR = 4
DUMP_SPACING_MIN = 100
SYNC_SPACING_MIN = 2560
RATE = code_rate_word(E5B_CHIP_RATE)
CHIPS_PER_SAMPLE = RATE / (1 << 30)


class InPhaseSatellite:
    """Pilot with a secondary code and data with bits, on one carrier phase, so the data prompt reads the bits."""

    def __init__(self, fe_input, pilot_inits, data_inits, doppler_hz, epoch_sample, secondary, phase, amplitude=1.3):
        self.fe_input = fe_input
        self.pilot = e5b_code(*pilot_inits)
        self.data = e5b_code(*data_inits)
        self.doppler = exact_doppler(doppler_hz)
        self.epoch_sample = epoch_sample
        self.secondary = np.asarray(secondary, dtype=np.uint8)
        self.phase = phase
        self.amplitude = amplitude

    def epoch_of(self, sample):
        """Code epoch (from the signal's epoch 0) in progress on a processed sample."""
        return int(np.floor((sample - self.epoch_sample) * CHIPS_PER_SAMPLE / CODE_LEN))

    def bit(self, epoch):
        return (epoch // BIT_EPOCHS) % 2

    def render(self, case):
        periods = case.fe_periods
        n = np.arange(periods) + case.defs.FE_DELAY
        chips = (n - self.epoch_sample) * CHIPS_PER_SAMPLE
        index = np.floor(chips).astype(np.int64) % CODE_LEN
        epoch = np.floor(chips / CODE_LEN).astype(np.int64)
        pilot = gold_code(E5B_TAPS_A, self.pilot[1], E5B_TAPS_B, self.pilot[3], E5B_STAGES, CODE_LEN)
        data = gold_code(E5B_TAPS_A, self.data[1], E5B_TAPS_B, self.data[3], E5B_STAGES, CODE_LEN)
        pilot_wave = (1.0 - 2.0 * pilot[index]) * (1.0 - 2.0 * self.secondary[epoch % SEC_LEN])
        data_wave = (1.0 - 2.0 * data[index]) * (1.0 - 2.0 * ((epoch // BIT_EPOCHS) % 2))
        theta = 2 * np.pi * self.doppler * n / SAMPLE_RATE + self.phase
        case.add_waveform(self.fe_input, self.amplitude * (pilot_wave + data_wave) * np.exp(1j * theta))

    def start(self, earliest):
        """First sample from `earliest` within a chip after a code epoch: (sample, fraction, phase word, epoch)."""
        for sample in range(earliest, earliest + 400):
            chips = (sample - self.epoch_sample) * CHIPS_PER_SAMPLE
            within = chips % CODE_LEN
            if within < 1.0:
                cycles = self.doppler * sample / SAMPLE_RATE + self.phase / (2 * np.pi)
                return (sample, int(within * (1 << 32)), int((cycles % 1.0) * (1 << 32)),
                        int(np.floor(chips / CODE_LEN)))
        raise ValueError("no epoch start found")


def satellites():
    rng = np.random.default_rng(128)
    return [InPhaseSatellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), 700.0, 137, rng.integers(0, 2, SEC_LEN), 0.4),
            InPhaseSatellite(1, (0x1F00, 0x00F1), (0x3003, 0x0ACE), -1300.0, 91, rng.integers(0, 2, SEC_LEN), 2.1)]


# channel: (satellite, bit sync, position of the launching dump)
CHANNELS = {0: (0, True, 127), 1: (0, False, 0), 2: (1, True, 126), 3: (1, False, 99)}


def chips_value(chips):
    return sum(int(c) << j for j, c in enumerate(chips))


def build(case):
    reg = case.reg
    d = case.defs
    case.build(engines=1)
    case.noise(SAMPLES + 64)
    sats = satellites()
    for sat in sats:
        sat.render(case)
    profile = fast_lock_profile()
    profile[12] = SYNC_THR | (BIT_THR << 8)
    case.profile(0, profile)
    for index, sat in enumerate(sats):
        case.secondary_entry(index, chips_value(sat.secondary))
    case.secondary_entry(2, 0)
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    for channel, (number, bit_sync, launch) in CHANNELS.items():
        sat = sats[number]
        start, frac, phase, _ = sat.start(500 + 3 * channel)
        # the dump that ends the channel's epoch j carries position j + OFF, and the 128th sign
        # pushed is that of epoch 127
        offset = (launch - (HISTORY - 1)) % SEC_LEN
        sec = ((number << d.SEC_PILOT_IDX_LSB) | (SEC_LEN << d.SEC_PILOT_LEN_LSB) | (2 << d.SEC_DATA_IDX_LSB)
               | ((BIT_EPOCHS if bit_sync else 1) << d.SEC_DATA_LEN_LSB))
        warm = 1 | (1 << 2) | (offset << 3)
        words = case.channel_words(CODE_LEN, sat.pilot, sat.data, fe_input=sat.fe_input, data_en=True, sec=sec,
                                   pilot_len=PILOT_LEN, data_len=BIT_EPOCHS, carr_rate=carrier_rate_word(sat.doppler),
                                   code_rate=RATE, start_frac=frac, start_phase=phase, start_sample=start, warm=warm,
                                   cfg_extra=int(bit_sync) << 20)
        case.start_channel(channel, words)
    case.epochs(EPOCH_FIRST, 4096)
    case.wait(SAMPLES - 200)
    case.rv(reg.REG_SPACING_COUNT)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)

    case.check("host_log")
    case.check("dumps", min_dumps=500)
    case.check("model")
    case.check("case", module="top_sec128_sync", function="check_sync")


def check_sync(directory, check, lib):
    """Locked with the signal's pilot position and the sync flag, symbols on bit edges that follow the bits,
    and a spacing break at every pilot dump in phase lock but the first."""
    sats = satellites()
    burst_list = lib.bursts(directory)
    memory, _ = lib.memory_of(burst_list, 0)
    lines = []
    for set_index in range(2):
        words = lib.ring_words(memory, RING_BASE, RING_SIZE, set_index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
        sample = words[1]
        for channel, (number, _, _) in CHANNELS.items():
            sat = sats[number]
            record = words[4 + 4 * channel: 8 + 4 * channel]
            status = lib.field(record[3], 48, 16)
            position = lib.field(record[0], 57, 7)
            # the signal epoch that the channel's prompt is in, from its chip and fraction
            chips = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
            epoch = round(((sample - sat.epoch_sample) * CHIPS_PER_SAMPLE - chips) / CODE_LEN)
            if status & 3 != 3 or not status >> 7 & 1:
                raise lib.Failure(f"epoch {sample}: channel {channel} status {status:#06x}, expected locked with sync")
            if position != epoch % SEC_LEN:
                raise lib.Failure(f"epoch {sample}: channel {channel} pilot position {position}, the signal is at "
                                  f"secondary chip {epoch % SEC_LEN}")
    lines.append("every channel locked on the signal's secondary position in both epochs")

    words = []
    for burst in burst_list:
        if burst["resp"] == 0 and SYMBOL_BASE <= burst["addr"] < SYMBOL_BASE + SYMBOL_SIZE:
            words.extend(burst["data"])
    for channel, (number, bit_sync, _) in CHANNELS.items():
        if not bit_sync:
            continue
        sat = sats[number]
        symbols = [(words[k], words[k + 1]) for k in range(0, len(words) - 1, 2)
                   if lib.field(words[k], 56, 8) == 0x53 and lib.field(words[k], 48, 6) == channel]
        if len(symbols) < 2:
            raise lib.Failure(f"channel {channel}: {len(symbols)} symbols in memory, expected at least 2")
        for header, prompt in symbols:
            sample = lib.field(header, 0, 48)
            edges = (sample - sat.epoch_sample) * CHIPS_PER_SAMPLE / CODE_LEN
            epoch = round(edges)
            if abs(edges - epoch) > 0.05 or epoch % BIT_EPOCHS:
                raise lib.Failure(f"channel {channel}: symbol dumped on sample {sample}, {edges:.2f} signal epochs, "
                                  "which is not a bit edge")
            value = lib.signed(prompt, 32)
            # after the wipe the polarity is taken out, so the sign is the bit itself
            if (value < 0) != bool(sat.bit(epoch - 1)):
                raise lib.Failure(f"channel {channel}: symbol on sample {sample} has I {value}, the bit sent was "
                                  f"{sat.bit(epoch - 1)}")
        lines.append(f"channel {channel}: {len(symbols)} symbols on bit edges with the bits sent")
    # Pilot dumps 2 to HISTORY + 1 of a channel are one short-stage epoch apart with the status of
    # phase lock in force. The last of them uses the found job, so from the next one on the status
    # shows sync and then locked, which the rule leaves alone.
    epoch = CODE_LEN / CHIPS_PER_SAMPLE
    if not DUMP_SPACING_MIN <= epoch - 1 < epoch + 1 < SYNC_SPACING_MIN:
        raise lib.Failure(f"epochs of {epoch:.1f} samples, the count below assumes one between the two limits")
    expected = len(CHANNELS) * HISTORY
    reads = [e for e in lib.host_log(directory) if e["command"] == "RV" and e["addr"] == 0x0048]
    if not reads or reads[-1]["data"] != expected:
        raise lib.Failure(f"SPACING_COUNT {[e['data'] for e in reads]}, expected {expected}, {HISTORY} pilot "
                          "dumps in phase lock per channel")
    lines.append(f"SPACING_COUNT {expected}")
    return "; ".join(lines)
