"""Double-delta profile rewrites with a dump pending and between two issues of a channel: fall-backs, their events and the records."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import (carrier_rate_word, code_rate_word, double_delta_profile, e5b_code, first_dump_sample,  # noqa: E402
                    plain_secondary, tracking_profile, warm_word)
from jndmodel import regs as spec_regs  # noqa: E402

SAMPLES = 8400
START = 2000
CODE_LEN = 63
CODE_RATE = code_rate_word(0.25)
PERIOD = 252
CARR_RATE = carrier_rate_word(1000.0)
RING_BASE = 0x0010_0000
RING_SIZE = 0x0001_0000

# Channels 0 to 62 run on profile 0 and dump together. Channel 63 runs alone on profile 1, half a
# code period later, so that its rewrites land well clear of its issues.
SHARED = list(range(63))
SINGLE = 63
OFFSET = PERIOD // 2

# The rewrite of profile 0 lands this many samples after the shared dump, so most of the 63
# issues of that dump come after it
PENDING_DUMP = 2
PENDING_LAG = 3
# The rewrites of profile 1 land this far after one of channel 63's dumps, after its update
CLEAR_LAG = 100

# An issue and its update follow the dump within 700 cycles
ISSUE_SAMPLES = 88


def profiles():
    # noise alone keeps the lock indicator low, so a long loss count keeps every channel locked
    base = tracking_profile(CODE_LEN / 0.25 / 56.25e6)
    base[11] = 10 | (200 << 8)
    shared = double_delta_profile(base, dd_count=0, cl_thr=255, dll_k1=(3000, 8))
    single = double_delta_profile(base, dd_count=0, cl_thr=255, dll_k1=(2500, 8))
    plain = double_delta_profile(base, dd_count=0, cl_thr=255, dll_k1=(2500, 8), enable=False)
    return shared, single, plain


def dump_samples(start):
    first = first_dump_sample(start, CODE_LEN, CODE_RATE)
    return [first + PERIOD * k for k in range(40)]


def timeline():
    shared = dump_samples(START)
    single = dump_samples(START + OFFSET)
    return dict(
        shared=shared, single=single,
        pending=shared[PENDING_DUMP],
        gain_write=single[1] + CLEAR_LAG,
        clear_single=single[4] + CLEAR_LAG,
        enable_single=single[6] + CLEAR_LAG,
        raise_count=single[8] + CLEAR_LAG,
        restore_count=single[10] + CLEAR_LAG,
        to_eml_profile=single[12] + CLEAR_LAG,
        to_dd_profile=single[15] + CLEAR_LAG,
        first_epoch=shared[PENDING_DUMP + 1] + ISSUE_SAMPLES + 10,
    )


def taps_address(profile):
    return spec_regs.PROF_BASE + spec_regs.PROF_STRIDE * profile + 4 * 8


def build(case):
    reg = case.reg
    times = timeline()
    case.params.update(axi_latency=50, host_skew=0)
    case.noise(SAMPLES + 64)
    sec = plain_secondary(case)
    shared, single, plain = profiles()
    case.profile(0, shared)
    case.profile(1, single)
    case.profile(2, plain)
    case.queue(0, RING_BASE, RING_SIZE)
    case.w(reg.REG_INT_ENABLE, 1 << spec_regs.INT_DD_FALLBACK)

    # Warm starts in the locked state with DD_COUNT 0, so every channel is on double-delta from its first update
    cfg = {}
    for channel in range(64):
        words = case.channel_words(CODE_LEN, e5b_code(1 + 37 * channel, 0x3FFF - 91 * channel), fe_input=channel % 4,
                                   profile=int(channel == SINGLE), sec=sec, carr_rate=CARR_RATE, code_rate=CODE_RATE,
                                   start_sample=START + (OFFSET if channel == SINGLE else 0), warm=warm_word(case))
        cfg[channel] = words[case.defs.CTX_CFG]
        case.start_channel(channel, words)
    case.epochs(times["first_epoch"], 4096)

    # Channel 63: new double-delta gains between two of its issues
    case.wait(times["gain_write"])
    case.w(spec_regs.PROF_BASE + spec_regs.PROF_STRIDE + 4 * 14, 5000 | (8 << 16))

    # Profile 0 loses DD_EN while the shared dump waits for its issues
    case.wait(times["pending"] + PENDING_LAG)
    case.w(taps_address(0), shared[8] & ~(1 << 24))

    # All 63 have fallen back, whichever update saw the rewrite
    case.wait(times["single"][3] + CLEAR_LAG)
    case.rv(spec_regs.REG_DD_FALLBACK_COUNT)
    case.r(reg.REG_INT_STATUS, 1 << spec_regs.INT_DD_FALLBACK, 1 << spec_regs.INT_DD_FALLBACK)
    case.w(reg.REG_INT_STATUS, 1 << spec_regs.INT_DD_FALLBACK)
    case.r(reg.REG_INT_STATUS, 0, 1 << spec_regs.INT_DD_FALLBACK)

    # Channel 63 loses DD_EN between two issues, then gets it back
    case.wait(times["clear_single"])
    case.w(taps_address(1), single[8] & ~(1 << 24))
    case.wait(times["clear_single"] + PERIOD)
    case.rv(spec_regs.REG_DD_FALLBACK_COUNT)
    case.r(spec_regs.REG_DD_FALLBACK_CHANNEL, SINGLE, 0x3F)
    case.r(reg.REG_INT_STATUS, 1 << spec_regs.INT_DD_FALLBACK, 1 << spec_regs.INT_DD_FALLBACK)
    case.wait(times["enable_single"])
    case.w(taps_address(1), single[8])

    # DD_COUNT raised above DN, then put back
    ladder = spec_regs.PROF_BASE + spec_regs.PROF_STRIDE + 4 * 11
    case.wait(times["raise_count"])
    case.w(ladder, single[11] | (255 << 16))
    case.wait(times["restore_count"])
    case.rv(spec_regs.REG_DD_FALLBACK_COUNT)
    case.w(ladder, single[11])

    # Channel 63 committed to a profile without DD_EN, and back
    profile_field = 7 << case.defs.CFG_PROFILE_LSB
    for when, profile in (("to_eml_profile", 2), ("to_dd_profile", 1)):
        case.wait(times[when])
        case.w(case.channel_reg(SINGLE, case.defs.CTX_CFG),
               (cfg[SINGLE] & ~profile_field) | (profile << case.defs.CFG_PROFILE_LSB))
        case.command(SINGLE, case.defs.CMD_COMMIT)
    case.rv(spec_regs.REG_DD_FALLBACK_COUNT)
    case.wait(SAMPLES - 100)
    case.rv(spec_regs.REG_DD_FALLBACK_COUNT)
    case.r(spec_regs.REG_DD_FALLBACK_CHANNEL, SINGLE, 0x3F)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_STALE_COUNT, 0)

    case.check("host_log")
    case.check("irq", line=3, high=True)
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=times["first_epoch"], period=4096, active_channels=list(range(64)))])
    case.check("case", module="top_dd_profile_rewrite", function="check_rewrites")


# Checks
def pending_write(accesses):
    """The host's rewrite of profile 0's TAPS word after the starts."""
    writes = [a for a in accesses if a.cmd == "W" and a.addr == taps_address(0)]
    return writes[-1]


def replay_pair(directory):
    """The model's replay with the pending rewrite seen after the shared dump's issues (as the model
    places it) and before them, with each channel's updates and fall-back events."""
    from jndmodel import loop as loop_module
    from jndmodel.meas import read_bursts
    from jndmodel.top import read_host_log, replay

    times = timeline()
    directory = Path(directory)
    bursts = read_bursts(str(directory / "axi_writes.txt"), str(directory / "axi_times.txt"))
    write = pending_write(read_host_log(str(directory / "host_log.txt"))[0].accesses)
    results = []
    for before in (False, True):
        events = {}

        def factory(channel, host, before=before, events=events):
            loop = loop_module.factory(channel, host)
            if before:
                loop.profiles.writes = sorted(
                    [(times["pending"] - 1 if (m, p, w) == (write.sample, 0, 8) else m, p, w, v)
                     for m, p, w, v in loop.profiles.writes], key=lambda item: item[0])
            events[channel] = loop.events
            return loop

        expected = replay(str(directory), loop_factory=factory, bursts=bursts)
        results.append((expected, events))
    return results, write


def check_rewrites(directory, check, lib):
    """Each shared channel follows the model with the pending rewrite on one side or the other of its
    issue, channel 63 follows the model exactly, and the fall-back counts and events agree."""
    sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
    import check_dumps
    from jndmodel.check import CHANNEL_FIELDS, HEADER_FIELDS, field_diffs

    times = timeline()
    ((after, after_events), (before, before_events)), write = replay_pair(directory)
    problems = list(after.segments[0].problems)
    hardware = check_dumps.hardware_dumps(directory, after)

    # dumps, channel by channel
    choice = {}
    for channel in range(64):
        seen = hardware.get((0, channel), [])
        options = [("after", after), ("before", before)] if channel in SHARED else [("after", after)]
        matched = None
        for name, expected in options:
            model = expected.segments[0].channels[channel].dumps
            due = sum(1 for m in model if m.sample <= expected.segments[0].end_sample - check_dumps.READ_MARGIN)
            if due <= len(seen) <= len(model) and all(not check_dumps.differences(m, s) for m, s in zip(model, seen)):
                matched = name
                break
        if matched is None:
            model = after.segments[0].channels[channel].dumps
            first = next((i for i, (m, s) in enumerate(zip(model, seen)) if check_dumps.differences(m, s)), None)
            detail = (f"dump {first}: " + "; ".join(check_dumps.differences(model[first], seen[first])[:4])
                      if first is not None else f"{len(seen)} dumps logged, model {len(model)}")
            raise lib.Failure(f"channel {channel} follows neither outcome of the rewrite ({detail})")
        choice[channel] = matched
    old = [ch for ch in SHARED if choice[ch] == "after"]

    # At most one issue per 8 cycles from the dump sample on, so only these can come before the write
    issued_by_write = (write.cycle - 8 * times["pending"]) // 8 + 3
    if len(old) > issued_by_write:
        raise lib.Failure(f"{len(old)} shared channels used the old profile at the pending dump, but at most "
                          f"{issued_by_write} can have been issued before the write at cycle {write.cycle}")

    # record sets, each channel against its own outcome
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    sets = {s.sample: s for s in after.segments[0].record_sets}
    sets_before = {s.sample: s for s in before.segments[0].record_sets}
    compared = 0
    for index in range(2):
        words = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
        if words[1] not in sets:
            raise lib.Failure(f"record set for sample {words[1]} is not in the model")
        diffs = field_diffs(sets[words[1]].words()[:4], words[:4], HEADER_FIELDS)
        if diffs:
            raise lib.Failure(f"record header at {words[1]}: " + "; ".join(diffs))
        for channel in range(64):
            source = sets if choice[channel] == "after" else sets_before
            expected = source[words[1]].words()[4 + 4 * channel: 8 + 4 * channel]
            diffs = field_diffs(expected, words[4 + 4 * channel: 8 + 4 * channel], CHANNEL_FIELDS)
            if diffs:
                raise lib.Failure(f"epoch {words[1]} channel {channel} ({choice[channel]} outcome): " + "; ".join(diffs))
            compared += 1

    # fall-back events: each channel's own outcome, once per shared channel, and the counter reads
    fallbacks = []
    for channel in range(64):
        events = (after_events if choice[channel] == "after" else before_events)[channel]
        fallbacks += [e[2] for e in events if e[0] == "dd_fallback"]
    for channel in SHARED:
        count = sum(1 for e in (after_events if choice[channel] == "after" else before_events)[channel]
                    if e[0] == "dd_fallback")
        if count != 1:
            raise lib.Failure(f"channel {channel} falls back {count} times in the model, the case needs once")
    reads = [e for e in lib.host_log(directory) if e["command"] == "RV"
             and e["addr"] == spec_regs.REG_DD_FALLBACK_COUNT]
    if len(reads) != 5:
        raise lib.Failure(f"{len(reads)} DD_FALLBACK_COUNT reads logged, expected 5")
    for entry in reads:
        low = sum(1 for s in fallbacks if s + ISSUE_SAMPLES < entry["sample"])
        high = sum(1 for s in fallbacks if s <= entry["sample"])
        if low != high:
            raise lib.Failure(f"DD_FALLBACK_COUNT read at sample {entry['sample']} lies within an update's reach of "
                              "a fall-back, so the case cannot judge it")
        if entry["data"] != low:
            raise lib.Failure(f"DD_FALLBACK_COUNT read {entry['data']} at sample {entry['sample']}, model {low}")
    if problems:
        raise lib.Failure(f"{len(problems)} model problems, first: {problems[0]}")

    # the statuses the case is about
    statuses = {index: lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
                for index in range(2)}
    for index, on_dd in ((0, [SINGLE]), (1, [SINGLE])):
        for channel in range(64):
            status = lib.field(statuses[index][4 + 4 * channel + 3], 48, 16)
            dd = lib.field(status, 0, 2) == 3 and not lib.field(status, 7, 1)
            if dd != (channel in on_dd):
                raise lib.Failure(f"set {index}: channel {channel} status {status:#06x}, "
                                  f"{'expected' if channel in on_dd else 'not expected'} on double-delta")
    return (f"{len(SHARED) - len(old)} shared channels used the rewrite at the pending dump and {len(old)} the old "
            f"words (at most {issued_by_write} could), {compared} records and {len(fallbacks)} fall-backs as the model")
