"""E5b-style symbols from warm starts in the locked stage: 20-epoch pilot and 4-epoch data integration."""

import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import (E5B_STAGES, E5B_TAPS_A, E5B_TAPS_B, SAMPLE_RATE, Satellite, gold_code,  # noqa: E402
                    tracking_profile)

SAMPLES = 30000
CODE_LEN = 255
CHIP_RATE = 0.5
EPOCH_SAMPLES = 510
PILOT_LEN = 20
DATA_LEN = 4
DATA_SEC = [1, 1, 1, 0]
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
SYMBOL_BASE = 0x0004_0000
SYMBOL_SIZE = 0x0000_1000

# The DLL holds the prompt within a chip of the signal, so a dump lands within two samples of the
# signal's epoch edge at 0.5 chips per sample.
EDGE_TOLERANCE = 2

# Symbols this close to the end of the run may still be on their way to memory
END_MARGIN = 400


def chips_value(chips):
    return sum(bit << index for index, bit in enumerate(chips))


def short_epoch_profile():
    words = tracking_profile(EPOCH_SAMPLES / SAMPLE_RATE)
    words[9] = 32768 | (1 << 16)   # PLL_LOCK: cos 2phi over 0.5, short filter
    words[11] = 2 | (20 << 8)      # LADDER

    # One DLL update now spans 10,200 samples, so the shared gain would move the code by ten times
    # its error and the loop would oscillate. We divide it by 32.
    words[5] = 4000 | (3 << 16)
    return words


class ShortCodeSatellite(Satellite):
    """A satellite at 0.5 chips per sample whose signal epoch start_epoch begins just before sample start.

    The code phase at the start is 0.15 chip, so the code edges do not sit on sample boundaries.
    """

    def __init__(self, fe_input, pilot_inits, data_inits, doppler_hz, start, start_epoch, pilot_secondary,
                 data_secondary, data_bits, phase=0.0):
        epoch_sample = start - start_epoch * EPOCH_SAMPLES - 0.3
        super().__init__(fe_input, pilot_inits, data_inits, CODE_LEN, doppler_hz, epoch_sample, phase=phase,
                         pilot_secondary=pilot_secondary, data_secondary=data_secondary, data_bits=data_bits)
        self.rate = CHIP_RATE
        self.start = start
        self.start_epoch = start_epoch

    def render(self, case):
        # Satellite.render builds both sign functions over one name, so its pilot arm ends up with the
        # data secondary code. We bind each code to its own function here.
        pilot = gold_code(E5B_TAPS_A, self.pilot[1], E5B_TAPS_B, self.pilot[3], E5B_STAGES, self.code_len)
        data = gold_code(E5B_TAPS_A, self.data[1], E5B_TAPS_B, self.data[3], E5B_STAGES, self.code_len)
        pilot_chips = np.array(self.pilot_secondary)
        data_chips = np.array(self.data_secondary)
        bits = np.array(self.data_bits)

        def pilot_signs(epoch):
            return 1.0 - 2.0 * pilot_chips[epoch % len(pilot_chips)]

        def data_signs(epoch):
            return ((1.0 - 2.0 * data_chips[epoch % len(data_chips)])
                    * (1.0 - 2.0 * bits[(epoch // len(data_chips)) % len(bits)]))

        case.add_signal(self.fe_input, data, self.rate, self.epoch_sample, self.doppler, self.amplitude, self.phase,
                        quadrature_chips=pilot, epoch_signs=data_signs, quadrature_signs=pilot_signs)

    def edge_sample(self, epoch):
        """First sample whose prompt lies in signal epoch `epoch`."""
        return self.epoch_sample + epoch * EPOCH_SAMPLES


def warm_locked(case, sat, pilot_sec_len, data_sec_len, polarity=0):
    defs = case.defs
    return ((3 << defs.WARM_LADDER_LSB) | (1 << defs.WARM_EN)
            | ((sat.start_epoch % pilot_sec_len) << defs.WARM_PILOT_OFF_LSB)
            | ((sat.start_epoch % data_sec_len) << defs.WARM_DATA_OFF_LSB)
            | (polarity << defs.WARM_POLARITY) | (1 << defs.WARM_WIPE) | (1 << defs.WARM_LONG))


def start_warm(case, channel, sat, sec, pilot_sec_len, data_sec_len, pilot_len, data_len, doppler_error):
    start, frac, phase = sat.aligned_start(sat.start)
    if start != sat.start:
        raise ValueError(f"channel {channel}: aligned start {start}, expected {sat.start}")
    case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=doppler_error,
                                          pilot_len=pilot_len, data_len=data_len,
                                          warm=warm_locked(case, sat, pilot_sec_len, data_sec_len)))


def cadence_entry(channel, sat, pilot_sec_len, data_sec_len, pilot_len, data_len):
    return dict(channel=channel, epoch_sample=sat.epoch_sample, start_epoch=sat.start_epoch,
                pilot_sec_len=pilot_sec_len, data_sec_len=data_sec_len, pilot_len=pilot_len, data_len=data_len,
                bits=list(sat.data_bits))


def expected_dumps(entry, last_epoch):
    """Epoch edges of the pilot dumps and of the symbols, from the start and the integration rules.

    Effective positions equal the signal's secondary chip index, because the warm offsets say so.
    A data dump gives a symbol only when it counted its full length and the loop has seen the first
    pilot dump, since the loop state is not valid before that.
    """
    pilot_count = data_count = 0
    pilot_edges, symbol_edges = [], []
    for epoch in range(entry["start_epoch"], last_epoch):
        edge = epoch + 1
        pilot_count += 1
        data_count += 1
        if pilot_count == entry["pilot_len"] or edge % entry["pilot_sec_len"] == 0:
            pilot_edges.append(edge)
            pilot_count = 0
        if data_count == entry["data_len"] or edge % entry["data_sec_len"] == 0:
            if data_count == entry["data_len"] and pilot_edges:
                symbol_edges.append(edge)
            data_count = 0
    return pilot_edges, symbol_edges


def check_symbol_cadence(directory, check, lib):
    """One symbol per data integration at the expected epoch edges, in order, with the data bit's sign."""
    base, size = check["ring_base"], check["ring_size"]
    words = []
    for burst in lib.bursts(directory):
        if base <= burst["addr"] < base + size and burst["resp"] == 0 and burst["segment"] == 0:
            words.extend(burst["data"])
    seen = {}
    for index in range(0, len(words) - 1, 2):
        seen.setdefault(lib.field(words[index], 48, 6), []).append((words[index], words[index + 1]))
    cutoff = check["cutoff"]
    tolerance = check["tolerance"]
    epoch_samples = check["epoch_samples"]
    summary = []
    for entry in check["channels"]:
        channel = entry["channel"]
        last_epoch = entry["start_epoch"] + int(check["samples"] // epoch_samples) + 2
        pilot_edges, symbol_edges = expected_dumps(entry, last_epoch)

        def edge_sample(edge):
            return entry["epoch_sample"] + edge * epoch_samples

        due = [edge for edge in symbol_edges if edge_sample(edge) <= cutoff]
        records = seen.get(channel, [])
        if len(records) < len(due):
            raise lib.Failure(f"channel {channel}: {len(records)} symbols, expected {len(due)} by sample {cutoff} "
                              f"(epoch edges {due})")
        if len(records) > len(symbol_edges):
            raise lib.Failure(f"channel {channel}: {len(records)} symbols, more than the {len(symbol_edges)} possible")
        for number, ((head, prompt), edge) in enumerate(zip(records, symbol_edges)):
            sample = lib.field(head, 0, 48)
            if abs(sample - edge_sample(edge)) > tolerance:
                raise lib.Failure(f"channel {channel} symbol {number}: dump sample {sample}, expected the edge of "
                                  f"epoch {edge} at {edge_sample(edge):.1f} (within {tolerance})")
            if lib.field(head, 54, 1) or lib.field(head, 55, 1):
                raise lib.Failure(f"channel {channel} symbol {number} at {sample}: saturation "
                                  f"{lib.field(head, 54, 1)} polarity {lib.field(head, 55, 1)}, expected 0 and 0")

            # Pilot on I puts the data arm on -Q (the wipe multiplies by exp(-j*phase))
            bit = entry["bits"][((edge - 1) // entry["data_sec_len"]) % len(entry["bits"])]
            prompt_i = lib.field(prompt, 0, 32) - ((lib.field(prompt, 31, 1)) << 32)
            prompt_q = lib.field(prompt, 32, 32) - ((lib.field(prompt, 63, 1)) << 32)
            expected_sign = 1 if bit else -1
            if prompt_q * expected_sign <= 0 or abs(prompt_q) < 2 * abs(prompt_i):
                raise lib.Failure(f"channel {channel} symbol {number} at {sample}: data prompt ({prompt_i}, {prompt_q}), "
                                  f"expected Q of sign {expected_sign:+d} for data bit {bit} and |Q| > 2|I|")
        per_pilot = []
        for first, last in zip(pilot_edges, pilot_edges[1:]):
            if last - first == entry["pilot_len"] and edge_sample(last) <= cutoff:
                count = sum(1 for (head, _) in records
                            if edge_sample(first) + tolerance < lib.field(head, 0, 48) <= edge_sample(last) + tolerance)
                if count != entry["pilot_len"] // entry["data_len"]:
                    raise lib.Failure(f"channel {channel}: {count} symbols in the pilot integration ending at epoch "
                                      f"{last}, expected {entry['pilot_len'] // entry['data_len']}")
                per_pilot.append(count)
        if check.get("min_full_pilot", 1) > len(per_pilot):
            raise lib.Failure(f"channel {channel}: only {len(per_pilot)} whole pilot integrations before the end")
        summary.append(f"channel {channel} {len(records)} symbols, {per_pilot} per whole pilot integration")
    return "; ".join(summary)


def symbol_case(case, plan, pilot_chips, data_chips, pilot_len, data_len, epoch_start, epoch_period):
    """Loads the codes, starts every satellite of plan {channel: (sat, doppler_error)} warm and locked."""
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=120, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    case.noise(SAMPLES + 64)
    for sat, _ in plan.values():
        sat.render(case)
    case.secondary_entry(1, chips_value(pilot_chips))
    case.secondary_entry(2, chips_value(data_chips))
    sec = ((1 << defs.SEC_PILOT_IDX_LSB) | (len(pilot_chips) << defs.SEC_PILOT_LEN_LSB)
           | (2 << defs.SEC_DATA_IDX_LSB) | (len(data_chips) << defs.SEC_DATA_LEN_LSB))
    case.profile(0, short_epoch_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << reg.INT_SYMBOL)
    for channel, (sat, error) in plan.items():
        start_warm(case, channel, sat, sec, len(pilot_chips), len(data_chips), pilot_len, data_len, error)
    case.epochs(epoch_start, epoch_period)
    case.wait(SAMPLES - 100)

    # Still locked, wipe on, long stage, polarity 0, same generation, nothing late or stale
    for channel in plan:
        case.r(case.channel_reg(channel, defs.CTX_STATE), 0x0102, 0xFF0F)
        case.r(case.channel_reg(channel, defs.CTX_STATUS), 0x0063, 0x0073)
        case.r(case.channel_reg(channel, defs.CTX_LAST_DUMP), 0x100, 0x100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 1 << reg.INT_SYMBOL, 1 << reg.INT_SYMBOL)

    count = (SAMPLES - 100 - epoch_start) // epoch_period + 1
    idle = [ch for ch in range(64) if ch not in plan]
    case.check("host_log")
    case.check("irq", line=1, high=True)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=count, start=epoch_start, period=epoch_period, idle_channels=idle,
                            active_channels=list(plan))])
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=list(plan))
    case.check("case", module="top_symbols_e5b", function="check_symbol_cadence", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE, samples=SAMPLES, cutoff=SAMPLES - END_MARGIN, tolerance=EDGE_TOLERANCE,
               epoch_samples=EPOCH_SAMPLES, min_full_pilot=1,
               channels=[cadence_entry(channel, sat, len(pilot_chips), len(data_chips), pilot_len, data_len)
                         for channel, (sat, _) in plan.items()])
    case.check("model")


def build(case):
    pilot_chips = [int(b) for b in case.rng.integers(0, 2, 100)]
    bits = [int(b) for b in case.rng.integers(0, 2, 64)]

    # Channel 0 starts at pilot chip 88, so its first pilot integration is 12 epochs. Channel 21
    # starts at chip 53, in the middle of a data symbol, so some pilot dumps fall inside data
    # integrations and its first pilot integration after the code wraps is 7 epochs.
    plan = {
        0: (ShortCodeSatellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), 1500.0, 600, 88, pilot_chips, DATA_SEC,
                               bits), 10.0),
        21: (ShortCodeSatellite(2, (0x1F00, 0x00F1), (0x3003, 0x0ACE), -800.0, 700, 53, pilot_chips, DATA_SEC,
                                bits[::-1], phase=2.0), -15.0),
    }
    symbol_case(case, plan, pilot_chips, DATA_SEC, PILOT_LEN, DATA_LEN, 6000, 8192)
