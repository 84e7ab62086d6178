"""A channel held off the peak by an asymmetric early-minus-late pair is switched to double-delta by a profile rewrite and converges."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
from tbcase import Satellite, double_delta_profile, plain_secondary, warm_word  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

SAMPLES = 80000
CODE_LEN = 255
RING_BASE = 0x0002_0000
RING_SIZE = 0x0001_0000
EPOCH_START = 4000
EPOCH_PERIOD = 4096
EPOCH_COUNT = (SAMPLES - 600 - EPOCH_START) // EPOCH_PERIOD

# Taps in 1/64 chip. Early-minus-late on taps 0 and 3 balances where the prompt lags the signal by
# half their sum, 6/64 chip. Double-delta on 1 and 3 with 0 and 4 outside is symmetric.
TAPS = (-24, -12, 0, 12, 24)
BIASED = (0, 3)
EML_BIAS = -(TAPS[BIASED[0]] + TAPS[BIASED[1]]) / 2 / 64

# Per-update loop gains of about 0.25 on early-minus-late and 0.15 on the noisier double-delta
EML_GAIN = (5150, 6)
DD_GAIN = (4300, 7)

SWITCHED = 0
CONTROL = 1
SWITCH_SAMPLE = 30000
# Records judged for each discriminator. Each one's code phase must lie within RECORD_TOLERANCE of the
# expected point, which is several times the noise of one record, and their mean within MEAN_TOLERANCE.
SETTLED_EML = 16000
SETTLED_DD = 54000
RECORD_TOLERANCE = 0.03
MEAN_TOLERANCE = 0.01


def satellite():
    return Satellite(0, (0x0123, 0x3ABC), (0x02F0, 0x1111), CODE_LEN, 1500.0, 600, amplitude=2.0)


def eml_profile():
    words = fast_lock_profile()
    words[5] = EML_GAIN[0] | (EML_GAIN[1] << 16)
    words[8] = BIASED[0] | (BIASED[1] << 4) | (words[8] & 0xF00)
    return words


def dd_profile():
    return double_delta_profile(eml_profile(), inner=(1, 3), outer=(0, 4), dd_count=4, cl_thr=64, dll_k1=DD_GAIN)


def build(case):
    reg = case.reg
    case.build(engines=1)
    sat = satellite()
    case.noise(SAMPLES + 64)
    sat.render(case)
    sec = plain_secondary(case)
    case.profile(0, eml_profile())
    case.profile(1, eml_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    start, frac, phase = sat.aligned_start(400)
    for channel in (SWITCHED, CONTROL):
        words = sat.words(case, start, frac, phase, sec, profile=channel, warm=warm_word(case))
        words[case.defs.CTX_TAPS_LO] = sum((TAPS[k] & 0xFF) << (8 * k) for k in range(4))
        words[case.defs.CTX_TAPS_HI] = TAPS[4] & 0xFF
        case.start_channel(channel, words)
    case.epochs(EPOCH_START, EPOCH_PERIOD)

    # The double-delta fields first and DD_EN last, so no issue sees DD_EN with the old fields
    case.wait(SWITCH_SAMPLE)
    switched = dd_profile()
    for word in (14, 15, 11, 8):
        case.w(reg.PROF_BASE + 4 * word, switched[word])
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)
    case.r(reg.REG_LOCK_LOSS_COUNT, 0)

    idle = [ch for ch in range(64) if ch not in (SWITCHED, CONTROL)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=EPOCH_COUNT, start=EPOCH_START, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[SWITCHED, CONTROL])])
    case.check("case", module="top_dd_biased_switch", function="check_switch")
    case.check("dumps", min_dumps=60)
    case.check("model")


def code_error(lib, record, sample):
    """Prompt code phase minus the signal's, in chips."""
    sat = satellite()
    chip = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
    truth = ((sample - sat.epoch_sample) * sat.rate) % CODE_LEN
    return (chip - truth + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2


def check_switch(directory, check, lib):
    """Both channels sit at the early-minus-late bias before the rewrite. After it the switched channel
    reports double-delta and sits on the peak, while the other one keeps its bias on early-minus-late."""
    memory, _ = lib.memory_of(lib.bursts(directory), 0)
    judged = {"biased": [], "peak": []}
    for index in range(EPOCH_COUNT):
        words = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
        sample = words[1]
        for channel in (SWITCHED, CONTROL):
            record = words[4 + 4 * channel: 8 + 4 * channel]
            status = lib.field(record[3], 48, 16)
            if lib.field(status, 0, 2) != 3:
                raise lib.Failure(f"channel {channel} at epoch {sample}: status {status:#06x}, not locked")
            on_dd = not lib.field(status, 7, 1)
            if on_dd and (channel == CONTROL or sample < SWITCH_SAMPLE):
                raise lib.Failure(f"channel {channel} at epoch {sample} reports double-delta before any rewrite")
            if channel == SWITCHED and sample >= SETTLED_DD and not on_dd:
                raise lib.Failure(f"channel {channel} at epoch {sample}: status {status:#06x}, not on double-delta")
            error = code_error(lib, record, sample)
            if sample >= SETTLED_EML and (sample < SWITCH_SAMPLE or channel == CONTROL):
                judged["biased"].append((sample, channel, error, EML_BIAS))
            elif channel == SWITCHED and sample >= SETTLED_DD:
                judged["peak"].append((sample, channel, error, 0.0))
    summary = []
    for name, rows in judged.items():
        if len(rows) < 4:
            raise lib.Failure(f"only {len(rows)} records judged {name}")
        for sample, channel, error, point in rows:
            if abs(error - point) > RECORD_TOLERANCE:
                raise lib.Failure(f"channel {channel} at epoch {sample}: code error {error:+.4f} chip, expected "
                                  f"{point:+.4f} within {RECORD_TOLERANCE}")
        mean = sum(row[2] for row in rows) / len(rows)
        if abs(mean - rows[0][3]) > MEAN_TOLERANCE:
            raise lib.Failure(f"mean code error {mean:+.4f} chip over {len(rows)} records {name}, expected "
                              f"{rows[0][3]:+.4f} within {MEAN_TOLERANCE}")
        summary.append(f"{name}: mean {mean:+.4f} chip over {len(rows)} records (expected {rows[0][3]:+.4f})")
    return "; ".join(summary)
