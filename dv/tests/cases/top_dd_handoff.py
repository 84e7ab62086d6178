"""A channel started 0.15 chip off the signal on a double-delta profile pulls in and locks on early-minus-late, then tracks on double-delta."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "model"))
from tbcase import Satellite, double_delta_profile, plain_secondary  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402
from jndmodel import defs as spec_defs, regs as spec_regs  # noqa: E402

SAMPLES = 140000
CODE_LEN = 127
RING_BASE = 0x0002_0000
RING_SIZE = 0x0004_0000
EPOCH_PERIOD = 4096
CHANNEL = 3

# The start puts the replica this far behind the signal, as a handoff from a 32,768-point search can
TAPS = (-24, -12, 0, 12, 24)
START_ERROR = -0.15
DD_COUNT = 10
CL_THR = 64

# Per-update loop gains of about 0.25 on early-minus-late and 0.15 on double-delta
EML_GAIN = (4900, 7)
DD_GAIN = (4300, 8)

# Debug reads after these updates: phase lock, locked on early-minus-late, and double-delta
DEBUG_UPDATES = (20, 134, 160, 190)
DEBUG_WORD = spec_defs.DBG_WORD_DD
ISSUE_SAMPLES = 88

# The last records, on double-delta, must put the prompt this close to the signal
SETTLED_RECORDS = 6
RECORD_TOLERANCE = 0.03
MEAN_TOLERANCE = 0.01


def satellite():
    return Satellite(1, (0x1F00, 0x00F1), (0x3003, 0x0ACE), CODE_LEN, -2200.0, 377, amplitude=2.0)


def profile():
    words = fast_lock_profile()
    words[5] = EML_GAIN[0] | (EML_GAIN[1] << 16)
    words[8] = 1 | (3 << 4) | (words[8] & 0xF00)
    words[12] = 100 | (40 << 8)    # SYNC: pilot sync on, so the channel can reach the locked state
    return double_delta_profile(words, inner=(1, 3), outer=(0, 4), dd_count=DD_COUNT, cl_thr=CL_THR, dll_k1=DD_GAIN)


def start_point():
    """A start whose code fraction can take the error without leaving chip 0."""
    earliest = 400
    while True:
        start, frac, phase = satellite().aligned_start(earliest)
        if frac / 2 ** 32 + START_ERROR >= 0.05:
            return start, frac, phase
        earliest = start + 1


# The first record comes before the first update, so it shows the start error
EPOCH_START = start_point()[0] + 60
EPOCH_COUNT = (SAMPLES - 600 - EPOCH_START) // EPOCH_PERIOD


def build(case):
    reg = case.reg
    case.build(engines=1)
    sat = satellite()
    case.noise(SAMPLES + 64)
    sat.render(case)
    sec = plain_secondary(case)
    case.profile(0, profile())
    case.queue(0, RING_BASE, RING_SIZE)
    start, frac, phase = start_point()
    words = sat.words(case, start, frac + int(START_ERROR * 2 ** 32), phase, sec)
    words[case.defs.CTX_TAPS_LO] = sum((TAPS[k] & 0xFF) << (8 * k) for k in range(4))
    words[case.defs.CTX_TAPS_HI] = TAPS[4] & 0xFF
    case.start_channel(CHANNEL, words)
    case.epochs(EPOCH_START, EPOCH_PERIOD)

    # The loop-state debug word of DDU and DN, half-way between two dumps
    for update in DEBUG_UPDATES:
        case.wait(start + int((update + 1.5) * sat.code_len / sat.rate))
        case.w(reg.REG_LOOP_DBG_ADDR, CHANNEL | (DEBUG_WORD << 8))
        case.rv(reg.REG_LOOP_DBG_DATA)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)

    idle = [ch for ch in range(64) if ch != CHANNEL]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=EPOCH_COUNT, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[CHANNEL])])
    case.check("case", module="top_dd_handoff", function="check_ladder")
    case.check("dumps", min_dumps=140)
    case.check("model")


def code_error(lib, record, sample):
    """Prompt code phase minus the signal's, in chips."""
    sat = satellite()
    chip = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
    truth = ((sample - sat.epoch_sample) * sat.rate) % CODE_LEN
    return (chip - truth + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2


def check_ladder(directory, check, lib):
    """The records climb the ladder on early-minus-late and end on double-delta on the peak. The
    model's updates show the same climb, with DD_COUNT locked updates before the first double-delta."""
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    seen = []
    for index in range(EPOCH_COUNT):
        words = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
        record = words[4 + 4 * CHANNEL: 8 + 4 * CHANNEL]
        status = lib.field(record[3], 48, 16)
        ladder = lib.field(status, 0, 2)
        on_dd = ladder == 3 and not lib.field(status, 7, 1)
        seen.append((words[1], ladder, on_dd, code_error(lib, record, words[1])))
    first = seen[0]
    if first[1] != 0 or first[2] or abs(first[3] - START_ERROR) > 0.01:
        raise lib.Failure(f"first record {first}: expected pull-in on early-minus-late near {START_ERROR} chip")
    ladders = [row[1] for row in seen]
    if ladders != sorted(ladders):
        raise lib.Failure(f"the ladder goes back: {ladders}")
    if any(row[2] for row in seen if row[1] < 3):
        raise lib.Failure("double-delta reported below the locked state")
    tail = seen[-SETTLED_RECORDS:]
    for sample, ladder, on_dd, error in tail:
        if not on_dd or abs(error) > RECORD_TOLERANCE:
            raise lib.Failure(f"epoch {sample}: ladder {ladder}, double-delta {on_dd}, code error {error:+.4f} chip")
    mean = sum(row[3] for row in tail) / len(tail)
    if abs(mean) > MEAN_TOLERANCE:
        raise lib.Failure(f"mean code error {mean:+.4f} chip over the last {len(tail)} records")

    # the model's update by update choice, which the dumps and records follow bit for bit
    from jndmodel import loop as loop_module
    from jndmodel.top import replay
    statuses = []
    loop_words = []

    def factory(channel, host):
        loop = loop_module.factory(channel, host)
        if channel != CHANNEL:
            return loop

        def step(dump):
            update, symbol = loop(dump)
            if update is not None:
                statuses.append(update.status)
                loop_words.append((dump.sample, loop.state.ddu | (loop.state.dn << 8)))
            return update, symbol
        return step

    replay(str(directory), loop_factory=factory)

    # debug reads against the state after the last update, with none on its way
    reads = [e for e in lib.host_log(directory) if e["command"] == "RV" and e["addr"] == spec_regs.REG_LOOP_DBG_DATA]
    if len(reads) != len(DEBUG_UPDATES):
        raise lib.Failure(f"{len(reads)} debug reads logged, expected {len(DEBUG_UPDATES)}")
    debug = []
    for entry in reads:
        done = [value for sample, value in loop_words if sample + ISSUE_SAMPLES < entry["sample"]]
        if any(entry["sample"] - ISSUE_SAMPLES <= sample <= entry["sample"] + 2 for sample, _ in loop_words) or not done:
            raise lib.Failure(f"the debug read at sample {entry['sample']} lies too close to an update")
        if entry["data"] & 0xFF01 != done[-1]:
            raise lib.Failure(f"debug word {DEBUG_WORD} read {entry['data']:#x} at sample {entry['sample']}, "
                              f"model DDU {done[-1] & 1} DN {done[-1] >> 8}")
        debug.append(entry["data"])
    states = [(s & 3, s & 3 == 3 and not (s >> 7) & 1) for s in statuses]
    locked = [k for k, (ladder, _) in enumerate(states) if ladder == 3]
    dd = [k for k, (_, on) in enumerate(states) if on]
    if not locked or not dd or dd[0] != locked[0] + DD_COUNT:
        raise lib.Failure(f"model: first locked update {locked[:1]}, first double-delta update {dd[:1]}, "
                          f"expected {DD_COUNT} locked updates between them")
    return (f"{len(states)} updates: pull-in {sum(1 for s in states if s[0] == 0)}, phase lock "
            f"{sum(1 for s in states if s[0] == 1)}, locked from update {locked[0]}, double-delta from {dd[0]}; "
            f"mean code error {mean:+.4f} chip over the last {len(tail)} records; debug words "
            + " ".join(f"{value:#06x}" for value in debug))
