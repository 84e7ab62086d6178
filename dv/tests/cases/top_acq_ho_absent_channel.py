"""Handoffs on the one-engine build to its last channel and to two channels it lacks (8 and 63)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code, plain_secondary, tracking_profile  # noqa: E402

ENGINES = 1
CODE_LEN = 1023
PERIOD = 2048
CHIPS_PER_SAMPLE = CODE_LEN / PERIOD
LOG2N = 12
DOPPLER_HZ = 1100.0
PILOT = (0x0A31, 0x1C07)
DATA = (0x02F0, 0x1111)
LAST = 8 * ENGINES - 1
ABSENT = (8 * ENGINES, 63)
TARGETS = (LAST,) + ABSENT
PUSH = 300
STAMP = PUSH + 3
# each margin covers its own snapshot, search, start lead and load
MARGIN = 9600


def satellite():
    return AcqSatellite(0, e5b_code(*DATA), CODE_LEN, CHIPS_PER_SAMPLE, 517, DOPPLER_HZ, amplitude=0.5,
                        pilot_code=e5b_code(*PILOT))


def words(channel):
    constants = acqcase.handoff_constants(CODE_LEN, CHIPS_PER_SAMPLE, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=e5b_code(*PILOT),
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, 1 << LOG2N, acqcase.RATE_ONE), zone=4,
                                 threshold=2 << 12, ho_channel=channel, ho_en=True, template=2, margin=MARGIN,
                                 **constants)


ONE = acqcase.bound_samples(words(LAST))
SAMPLES = STAMP + len(TARGETS) * (ONE + 100) + 600


def build(case):
    reg = case.reg
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)

    sec = plain_secondary(case)
    case.profile(0, tracking_profile(PERIOD / acqcase.SAMPLE_RATE))
    host = acqcase.setup(case)
    case.w(reg.REG_INT_ENABLE, (1 << reg.INT_ACQ) | (1 << reg.INT_CMD_REFUSED))
    template = case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), data_en=True, sec=sec)[:16]
    host.template(2, template)

    case.comment("one request per target, all queued at once")
    case.wait(PUSH)
    for channel in TARGETS:
        host.stage(words(channel))
        host.push()
    for index in range(len(TARGETS)):
        acqcase.await_record(case, STAMP + (index + 1) * (ONE + 100))

    case.comment("the last channel has started, and no refusal is counted for the missing ones")
    # its start lies within a margin and a period of the first stamp, before the third snapshot ends
    case.r(case.channel_reg(LAST, defs.CTX_STATE), 2 | (1 << 8), 0xFF1F)
    case.r(reg.REG_REFUSED_COUNT, 0)
    case.r(reg.REG_INT_STATUS, 0, 1 << reg.INT_CMD_REFUSED)
    host.read(regs.ACQ_DONE_COUNT, len(TARGETS))
    host.read(regs.ACQ_STATUS, 0, 0x7F)

    case.check("host_log")
    case.check("case", module="top_acq_ho_absent_channel", function="check_outcomes")
    case.check("model")


def check_outcomes(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        seen = [(f["sequence"], f["status"], f["channel"], f["HO_EN"]) for f, _, _ in records]
        expected = [(0, defs.ACQ_FOUND, LAST, 1)] + [(index + 1, defs.ACQ_REFUSED, channel, 1)
                                                     for index, channel in enumerate(ABSENT)]
        acqcase.require(seen == expected, f"(sequence, status, channel, HO_EN) {seen}, expected {expected}")
        sat = satellite()
        for fields, _, _ in records:
            lag = sat.lag_at(fields["stamp"], acqcase.RATE_ONE)
            acqcase.expect_found(fields, 0, 0, round(lag), what=f"request {fields['sequence']}",
                                 status=fields["status"])
            # the handoff arithmetic runs for a refused target too, so the start is given
            acqcase.require(fields["start sample"] >= fields["stamp"] + MARGIN,
                            f"request {fields['sequence']}: start sample {fields['start sample']} is not at least "
                            f"the margin after the stamp {fields['stamp']}")
        return f"started on channel {LAST}, refused on channels {ABSENT[0]} and {ABSENT[1]}"
    return acqcase.run_check(lib, run)
