"""Two channels on double-delta lose their satellite: fall-back and loss-of-lock events, then the return to double-delta."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import Satellite, plain_secondary, warm_word  # noqa: E402
from top_dd_handoff import TAPS, profile as handoff_profile, satellite  # noqa: E402
from jndmodel import regs as spec_regs  # noqa: E402

SAMPLES = 136000
CODE_LEN = 127
RING_BASE = 0x0002_0000
RING_SIZE = 0x0004_0000
EPOCH_START = 4000
EPOCH_PERIOD = 4096
EPOCH_COUNT = (SAMPLES - 600 - EPOCH_START) // EPOCH_PERIOD

# Channel 2 passes the code-lock test on noise too, so it falls back on the update that loses lock.
# Channel 5 has a tighter test, which noise fails first. Its satellite's epochs come half a code
# period later, so the two channels never have events on one sample.
BOTH = 2
FIRST = 5
CL_THR = {BOTH: 255, FIRST: 40}
DD_COUNT = 4


def satellites():
    first = Satellite(2, (0x0123, 0x3ABC), (0x02F0, 0x1111), CODE_LEN, 1500.0, satellite().epoch_sample + 349,
                      amplitude=2.0)
    return {BOTH: satellite(), FIRST: first}

# The satellite is gone between these front-end periods
GONE = 12000
BACK = 28000

# An event reaches the host registers within an update's latency of its dump
ISSUE_SAMPLES = 88


def profile(channel):
    words = handoff_profile()
    words[11] = 2 | (4 << 8) | (DD_COUNT << 16) | (CL_THR[channel] << 24)
    return words


def build(case):
    reg = case.reg
    case.build(engines=1)
    case.noise(SAMPLES + 64)
    for sat in satellites().values():
        sat.render(case)
        case.fe[sat.fe_input]["signal"][GONE - case.defs.FE_DELAY:BACK - case.defs.FE_DELAY] = 0
        case.add_waveform(sat.fe_input, 0)
    sec = plain_secondary(case)
    case.queue(0, RING_BASE, RING_SIZE)
    case.w(reg.REG_INT_ENABLE, (1 << spec_regs.INT_DD_FALLBACK) | (1 << reg.INT_LOCK_LOSS))
    for number, channel in enumerate((BOTH, FIRST)):
        case.profile(number, profile(channel))
        sat = satellites()[channel]
        start, frac, phase = sat.aligned_start(400)
        words = sat.words(case, start, frac, phase, sec, profile=number, warm=warm_word(case))
        words[case.defs.CTX_TAPS_LO] = sum((TAPS[k] & 0xFF) << (8 * k) for k in range(4))
        words[case.defs.CTX_TAPS_HI] = TAPS[4] & 0xFF
        case.start_channel(channel, words)
    case.epochs(EPOCH_START, EPOCH_PERIOD)

    # before the signal goes, while it is gone, and at the end
    for sample in (GONE - 200, BACK - 200, SAMPLES - 200):
        case.wait(sample)
        for addr in (spec_regs.REG_DD_FALLBACK_COUNT, spec_regs.REG_DD_FALLBACK_CHANNEL, reg.REG_LOCK_LOSS_COUNT,
                     reg.REG_LOCK_LOSS_CHANNEL, reg.REG_INT_STATUS):
            case.rv(addr)
    case.r(reg.REG_LATE_COUNT, 0)

    idle = [ch for ch in range(64) if ch not in (BOTH, FIRST)]
    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=EPOCH_COUNT, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[BOTH, FIRST])])
    case.check("case", module="top_dd_lock_loss", function="check_events")
    case.check("dumps", min_dumps=300)
    case.check("model")


def model_events(directory):
    """Fall-back and loss-of-lock events and every update's status of both channels, by the model."""
    from jndmodel import loop as loop_module
    from jndmodel.top import replay
    loops = {}
    statuses = {BOTH: [], FIRST: []}

    def factory(channel, host):
        loop = loop_module.factory(channel, host)
        loops[channel] = loop
        if channel not in statuses:
            return loop

        def step(dump):
            update, symbol = loop(dump)
            if update is not None:
                statuses[channel].append((dump.sample, update.status))
            return update, symbol
        return step

    replay(str(directory), loop_factory=factory)
    events = sorted((event[2], event[0], event[1]) for loop in loops.values() for event in loop.events)
    return events, statuses


def check_events(directory, check, lib):
    """The scenario happened in the model: channel 5 falls back on its code-lock test before it loses
    lock (and may return to double-delta and fall back again), channel 2 falls back and loses lock on
    one update, and both return to double-delta. The
    counter, channel and INT_STATUS reads agree with the model's events."""
    events, statuses = model_events(directory)
    kinds = {channel: [(kind, sample) for sample, kind, ch in events if ch == channel] for channel in (BOTH, FIRST)}
    both = kinds[BOTH]
    if len(both) != 2 or both[0][1] != both[1][1] or {k for k, _ in both} != {"lock_loss", "dd_fallback"}:
        raise lib.Failure(f"channel {BOTH} should fall back and lose lock on one update, the model has {both}")
    first = kinds[FIRST]
    losses = [sample for kind, sample in first if kind == "lock_loss"]
    if len(losses) != 1 or not any(kind == "dd_fallback" and sample < losses[0] for kind, sample in first):
        raise lib.Failure(f"channel {FIRST} should fall back before it loses lock, the model has {first}")
    for channel, rows in statuses.items():
        if not all(status & 3 == 3 and not (status >> 7) & 1 for _, status in rows[-5:]):
            raise lib.Failure(f"channel {channel} is not back on double-delta at the end in the model")

    # the last record shows both channels on double-delta near the signal
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    words = lib.ring_words(memory, RING_BASE, RING_SIZE, (EPOCH_COUNT - 1) * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
    for channel, sat in satellites().items():
        record = words[4 + 4 * channel: 8 + 4 * channel]
        status = lib.field(record[3], 48, 16)
        chip = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
        error = (chip - (words[1] - sat.epoch_sample) * sat.rate + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2
        if lib.field(status, 0, 2) != 3 or lib.field(status, 7, 1) or abs(error) > 0.05:
            raise lib.Failure(f"channel {channel} at the last epoch: status {status:#06x}, code error {error:+.4f} chip")
    # reads against the events before them, none of which may be on its way then
    checked = 0
    for entry in lib.host_log(directory):
        if entry["command"] != "RV":
            continue
        close = [sample for sample, _, _ in events if entry["sample"] - ISSUE_SAMPLES - 2 <= sample <= entry["sample"] + 2]
        if close:
            raise lib.Failure(f"an event at sample {close[0]} lies too close to the read at {entry['sample']}")
        before = [(kind, ch) for sample, kind, ch in events if sample < entry["sample"]]
        fallbacks = [ch for kind, ch in before if kind == "dd_fallback"]
        losses = [ch for kind, ch in before if kind == "lock_loss"]
        expected = {spec_regs.REG_DD_FALLBACK_COUNT: (len(fallbacks), 0xFFFFFFFF),
                    spec_regs.REG_DD_FALLBACK_CHANNEL: (fallbacks[-1] if fallbacks else 0, 0x3F),
                    spec_regs.REG_LOCK_LOSS_COUNT: (len(losses), 0xFFFFFFFF),
                    spec_regs.REG_LOCK_LOSS_CHANNEL: (losses[-1] if losses else 0, 0x3F),
                    spec_regs.REG_INT_STATUS: ((int(bool(fallbacks)) << spec_regs.INT_DD_FALLBACK)
                                               | (int(bool(losses)) << spec_regs.INT_LOCK_LOSS),
                                               (1 << spec_regs.INT_DD_FALLBACK) | (1 << spec_regs.INT_LOCK_LOSS))}
        if entry["addr"] not in expected:
            continue
        value, mask = expected[entry["addr"]]
        if (entry["data"] ^ value) & mask:
            raise lib.Failure(f"read of {entry['addr']:#06x} at sample {entry['sample']} gave {entry['data']:#x}, "
                              f"the model's events give {value:#x} under {mask:#x}")
        checked += 1
    if checked != 15:
        raise lib.Failure(f"{checked} event reads judged, expected 15")
    return (f"channel {BOTH}: {both}, channel {FIRST}: {first}, both back on double-delta; {checked} reads "
            "agree with the model's events")
