"""New tap offsets committed on a channel locked in the long stage while its pilot integration runs (DR-1)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from top_symbols_e5b import (EDGE_TOLERANCE, END_MARGIN, EPOCH_SAMPLES, RING_BASE, RING_SIZE,  # noqa: E402
                             SYMBOL_BASE, SYMBOL_SIZE, ShortCodeSatellite, cadence_entry, chips_value,
                             short_epoch_profile, start_warm)

SAMPLES = 32500
CHANNEL = 9
PILOT_LEN = 20
DATA_LEN = 4
PILOT_SEC = [0, 0, 0, 0, 0, 1, 0, 0, 1, 1, 0, 1, 0, 1, 0, 0, 1, 1, 1, 0]
DATA_SEC = [1, 1, 1, 0]
EPOCH_START = 3000
EPOCH_PERIOD = 4096
COMMIT_SAMPLE = 15500
NEW_TAPS = (-24, -12, 0, 12, 24)

# The carrier phase is exact 48-bit arithmetic, so only rounding of the float sum is allowed
PHASE_TOLERANCE = 1e-3


def signed(value, width):
    return value - ((value >> (width - 1)) << width)


def check_carrier_continuity(directory, check, lib):
    """Carrier phase, generation and stage of one channel in every record set across the commit's apply."""
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    channel = check["channel"]
    previous = None
    straddled = False
    for index in range(check["count"]):
        words = lib.ring_words(memory, check["ring_base"], check["ring_size"], index * lib.MEAS_SET_BYTES,
                               lib.MEAS_SET_WORDS)
        sample = words[1]
        record = words[4 + 4 * channel: 8 + 4 * channel]
        state, generation = lib.field(record[1], 62, 2), lib.field(record[1], 48, 8)
        if state != 2 or generation != check["generation"]:
            raise lib.Failure(f"epoch {sample}: state {state} generation {generation}, "
                              f"expected 2 and {check['generation']}")
        status = lib.field(record[3], 48, 16)
        carrier_rate = signed(lib.field(record[3], 0, 48), 48)
        code_rate = lib.field(record[2], 32, 32)
        if sample > check["locked_from"]:
            if status & 0x73 != 0x63:
                raise lib.Failure(f"epoch {sample}: status {status:#06x}, expected locked, wipe on, long stage "
                                  "and polarity 0 (0x63 under 0x73)")
            if carrier_rate == check["start_carr_rate"] or code_rate == check["start_code_rate"]:
                raise lib.Failure(f"epoch {sample}: rates {carrier_rate:#x} {code_rate:#x} are back at the start rates")
        elif status != 0:
            raise lib.Failure(f"epoch {sample}: status {status:#06x} before the first update, expected 0")

        cycles = lib.field(record[2], 0, 32)
        phase = lib.field(record[1], 0, 48)
        rate = carrier_rate / 2.0 ** 48
        if previous is not None:
            last_sample, last_cycles, last_phase, last_rate = previous
            span = sample - last_sample
            advance = signed((cycles - last_cycles) & 0xFFFFFFFF, 32) + (phase - last_phase) / 2.0 ** 48
            expected = span * (rate + last_rate) / 2
            allowed = PHASE_TOLERANCE + span * abs(rate - last_rate) / 2
            if abs(advance - expected) > allowed:
                raise lib.Failure(f"carrier advanced {advance:.6f} cycles from epoch {last_sample} to {sample}, "
                                  f"expected {expected:.6f} within {allowed:.6f}")
            straddled |= last_sample < check["apply_sample"] < sample
        previous = (sample, cycles, phase, rate)
    if not straddled:
        raise lib.Failure(f"no two record sets on either side of the apply at sample {check['apply_sample']:.0f}")
    return f"{check['count']} record sets of channel {channel} continuous across the apply"


def build(case):
    reg = case.reg
    defs = case.defs
    case.params.update(axi_latency=120, axi_aw_stall=20, axi_w_stall=20, axi_b_stall=20)
    bits = [int(b) for b in case.rng.integers(0, 2, 64)]
    sat = ShortCodeSatellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), 1800.0, 600, 40, PILOT_SEC, DATA_SEC, bits)
    case.noise(SAMPLES + 64)
    sat.render(case)
    case.secondary_entry(1, chips_value(PILOT_SEC))
    case.secondary_entry(2, chips_value(DATA_SEC))
    sec = ((1 << defs.SEC_PILOT_IDX_LSB) | (len(PILOT_SEC) << defs.SEC_PILOT_LEN_LSB)
           | (2 << defs.SEC_DATA_IDX_LSB) | (len(DATA_SEC) << defs.SEC_DATA_LEN_LSB))
    case.profile(0, short_epoch_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    start_warm(case, CHANNEL, sat, sec, len(PILOT_SEC), len(DATA_SEC), PILOT_LEN, DATA_LEN, 25.0)
    case.epochs(EPOCH_START, EPOCH_PERIOD)
    words = sat.words(case, sat.start, 0, 0, sec, doppler_error=25.0)

    # Pilot dumps fall on epoch edges 60, 80 and 100, and the commit at epoch 69 waits for edge 80
    first_pilot = sat.edge_sample(60)
    apply_sample = sat.edge_sample(80)
    if not first_pilot + 84 < EPOCH_START + 2 * EPOCH_PERIOD < COMMIT_SAMPLE < apply_sample:
        raise ValueError("epoch sets, commit and apply are out of order")
    case.wait(COMMIT_SAMPLE)
    offsets = [t & 0xFF for t in NEW_TAPS]
    taps_lo = offsets[0] | (offsets[1] << 8) | (offsets[2] << 16) | (offsets[3] << 24)
    case.w(case.channel_reg(CHANNEL, defs.CTX_TAPS_LO), taps_lo)
    case.w(case.channel_reg(CHANNEL, defs.CTX_TAPS_HI), offsets[4])
    case.command(CHANNEL, defs.CMD_COMMIT)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATE), 0x0106, 0xFF0F)
    case.we(case.channel_reg(CHANNEL, defs.CTX_TAPS_HI), 0x20)
    case.r(case.channel_reg(CHANNEL, defs.CTX_TAPS_HI), offsets[4])

    # Applied on the pilot dump, same generation, tracking fields untouched
    case.wait(int(apply_sample) + 200)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATE), 0x0102, 0xFF0F)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATUS), 0x0063, 0x0073)
    case.wait(SAMPLES - 100)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATE), 0x0102, 0xFF0F)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATUS), 0x0063, 0x0073)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)
    case.r(reg.REG_LATE_COUNT, 0)

    count = (SAMPLES - 100 - EPOCH_START) // EPOCH_PERIOD + 1
    idle = [ch for ch in range(64) if ch != CHANNEL]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=count, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[CHANNEL])])
    case.check("case", module="top_commit_locked_long", function="check_carrier_continuity", ring_base=RING_BASE,
               ring_size=RING_SIZE, count=count, channel=CHANNEL, generation=1, apply_sample=apply_sample,
               locked_from=first_pilot + 84 + EDGE_TOLERANCE,
               start_carr_rate=signed(words[defs.CTX_CARR_RATE_LO] | (words[defs.CTX_CARR_RATE_HI] << 32), 48),
               start_code_rate=words[defs.CTX_CODE_RATE])
    case.check("symbols", ring_base=SYMBOL_BASE, ring_size=SYMBOL_SIZE, channels=[CHANNEL])
    case.check("case", module="top_symbols_e5b", function="check_symbol_cadence", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE, samples=SAMPLES, cutoff=SAMPLES - END_MARGIN, tolerance=EDGE_TOLERANCE,
               epoch_samples=EPOCH_SAMPLES, min_full_pilot=2,
               channels=[cadence_entry(CHANNEL, sat, len(PILOT_SEC), len(DATA_SEC), PILOT_LEN, DATA_LEN)])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=(count - 1) * 2080, channels=[CHANNEL])
    case.check("model")
