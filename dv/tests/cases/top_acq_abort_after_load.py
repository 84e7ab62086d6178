"""An abort written while the handoff load runs is ignored, and the record gives the handoff's outcome."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, acq, defs, regs  # noqa: E402
from tbcase import e5b_code, plain_secondary, tracking_profile  # noqa: E402

ENGINES = 1
CODE_LEN = 1023
PERIOD = 2048
CHIPS_PER_SAMPLE = CODE_LEN / PERIOD
LOG2N = 12
DOPPLER_HZ = -1900.0
PILOT = (0x1B2C, 0x0D0E)
DATA = (0x0357, 0x2468)
CHANNEL = 3
PUSH = 300
STAMP = PUSH + 3
MARGIN = 9600
LOADING = 1 << 4
STAGE_MASK = (7 << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY)


def satellite():
    return AcqSatellite(0, e5b_code(*DATA), CODE_LEN, CHIPS_PER_SAMPLE, 1234, DOPPLER_HZ, amplitude=0.5,
                        pilot_code=e5b_code(*PILOT))


def words():
    constants = acqcase.handoff_constants(CODE_LEN, CHIPS_PER_SAMPLE, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=e5b_code(*PILOT),
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, 1 << LOG2N, acqcase.RATE_ONE), zone=4,
                                 threshold=2 << 12, ho_channel=CHANNEL, ho_en=True, template=3, margin=MARGIN,
                                 **constants)


ONE = acqcase.bound_samples(words())
SAMPLES = STAMP + ONE + 800


def build(case):
    reg = case.reg
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)

    sec = plain_secondary(case)
    case.profile(0, tracking_profile(PERIOD / acqcase.SAMPLE_RATE))
    host = acqcase.setup(case)
    template = case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), data_en=True, sec=sec)[:16]
    host.template(3, template)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()

    case.comment("after the snapshot, wait for the load to show on the channel, then abort")
    case.wait(STAMP + acq.Request(request).snapshot_samples())
    acqcase.poll(case, case.channel_reg(CHANNEL, defs.CTX_STATE), LOADING, LOADING, STAMP + ONE)
    # the read is served after the write, so it shows the stage that the abort left
    case.wr(acqcase.window(regs.ACQ_CTRL), 1 << regs.ACTRL_ABORT, acqcase.window(regs.ACQ_STATUS), 0, 0)
    acqcase.await_record(case, STAMP + ONE + 100)

    case.comment("one found record, the channel armed, nothing waiting")
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATE), 1 | (1 << 8), 0xFF1F)
    host.read(regs.ACQ_DONE_COUNT, 1)
    host.read(regs.ACQ_STATUS, 0, 0x7F)
    case.r(reg.REG_REFUSED_COUNT, 0)
    for word in range(defs.CTX_RESTART_LAST + 1):
        case.rv(case.channel_reg(CHANNEL, word))

    case.check("host_log")
    case.check("case", module="top_acq_abort_after_load", function="check_ignored")
    case.check("model")


def check_ignored(directory, check, lib):
    def run():
        log = lib.host_log(directory)
        state = regs.channel_word(CHANNEL, defs.CTX_STATE)
        polls = [e for e in log if e["command"] == "RP" and e["addr"] == state]
        acqcase.require(polls and polls[-1]["data"] & LOADING, "the poll never saw the load")
        abort = [i for i, e in enumerate(log) if e["command"] == "W" and e["addr"] == acqcase.window(regs.ACQ_CTRL)]
        acqcase.require(len(abort) == 1, f"{len(abort)} writes to ACQ_CTRL, expected 1")
        write = log[abort[0]]
        status = log[abort[0] + 1]
        acqcase.require(status["command"] == "R" and status["addr"] == acqcase.window(regs.ACQ_STATUS),
                        "no status read beside the abort")
        acqcase.require(polls[-1]["cycle"] < write["cycle"], "the abort was answered before the load was seen")
        stage = status["data"] & STAGE_MASK
        handoff = (defs.ACQ_STAGE_HANDOFF << regs.ASTAT_STAGE_LSB) | (1 << regs.ASTAT_BUSY)
        acqcase.require(stage == handoff, f"ACQ_STATUS read {status['data']:#010x} after the abort, so the request "
                                          f"was not in its handoff stage ({handoff:#x} under {STAGE_MASK:#x})")

        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 1, f"{len(records)} records, expected 1")
        fields, _, _ = records[0]
        acqcase.require(fields["status"] == defs.ACQ_FOUND and fields["channel"] == CHANNEL,
                        f"status {fields['status']} channel {fields['channel']}, expected found on {CHANNEL}")
        lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request 0")
        return (f"abort answered in cycle {write['cycle']} while the load ran, the request still in its handoff "
                f"stage, and the record found with the channel armed")
    return acqcase.run_check(lib, run)

