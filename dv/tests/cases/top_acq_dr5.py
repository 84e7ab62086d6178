"""Handoffs to an armed channel and to an active one are refused as busy, and one inside the lead is refused (DR-5)."""

import math
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import carrier_rate_word, code_rate_word, e5b_code, plain_secondary, tracking_profile  # noqa: E402

CODE_LEN = 1023
PERIOD = 2048
CHIPS_PER_SAMPLE = CODE_LEN / PERIOD
LOG2N = 12
DOPPLER_HZ = -700.0
PILOT = (0x0A31, 0x1C07)
DATA = (0x02F0, 0x1111)
ARMED = 9
ACTIVE = 5
LEAD = 12
PUSH = 400
STAMP = PUSH + 3
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
EPOCH_PERIOD = 4096
SAMPLES = 30000


def satellite():
    return AcqSatellite(0, e5b_code(*DATA), CODE_LEN, CHIPS_PER_SAMPLE, 333, DOPPLER_HZ, amplitude=0.5,
                        pilot_code=e5b_code(*PILOT))


def words(channel, margin):
    constants = acqcase.handoff_constants(CODE_LEN, CHIPS_PER_SAMPLE, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=e5b_code(*PILOT),
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, 1 << LOG2N, acqcase.RATE_ONE), zone=4,
                                 threshold=2 << 12, ho_channel=channel, ho_en=True, template=1, margin=margin,
                                 **constants)


def host_start(case, sat, sec, earliest):
    """Start words of a channel on the satellite from the first epoch at or after `earliest`."""
    position = sat.position(earliest) % CODE_LEN
    start = earliest + math.ceil((CODE_LEN - position) / sat.chips_per_sample)
    frac = int((sat.position(start) % CODE_LEN) * (1 << 32)) & 0xFFFFFFFF
    phase = int(((sat.carrier_phase(start) + 0.25) % 1.0) * (1 << 32)) & 0xFFFFFFFF
    return case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), data_en=True, sec=sec,
                              carr_rate=carrier_rate_word(DOPPLER_HZ), code_rate=code_rate_word(CHIPS_PER_SAMPLE),
                              start_frac=frac, start_phase=phase, start_sample=start)


def build(case):
    reg = case.reg
    sat = satellite()
    one = acqcase.bound_samples(words(ARMED, 0))
    # the armed channel must still be armed when the second request hands off, however slow the searches
    margin = 2 * one + 200
    first_epoch = STAMP + margin + 2 * PERIOD + 600
    # the four searches run one after the other, and the run stops with the host program
    case.params["samples"] = max(STAMP + 4 * one + 600, first_epoch + 300)
    case.params["stop_after_host"] = 1
    case.noise(case.params["samples"] + 64)
    sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(PERIOD / acqcase.SAMPLE_RATE)
    case.profile(0, profile)
    case.queue(0, RING_BASE, RING_SIZE)
    host = acqcase.setup(case)
    template = case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), data_en=True, sec=sec)[:16]
    host.template(1, template)
    case.start_channel(ACTIVE, host_start(case, sat, sec, 300))
    case.epochs(first_epoch, EPOCH_PERIOD)

    case.comment("one to an idle channel, then one to it while armed, one to an active channel, one inside the lead")
    case.wait(PUSH)
    for channel, request_margin in ((ARMED, margin), (ARMED, margin), (ACTIVE, margin), (LEAD, 100)):
        host.stage(words(channel, request_margin))
        host.push()
    acqcase.await_record(case, STAMP + one + 100)
    case.r(case.channel_reg(ARMED, defs.CTX_STATE), 1 | (1 << 8), 0xFF1F)
    case.command(ARMED, defs.CMD_COMMIT, refused=True)
    case.command(ARMED, defs.CMD_START, refused=True)
    # read before the last handoff, whose refusal the specification does not say it counts
    case.r(reg.REG_REFUSED_COUNT, 2)
    acqcase.await_record(case, STAMP + 2 * one + 100)
    # the margin keeps the first handoff's start after the second search's end
    case.r(case.channel_reg(ARMED, defs.CTX_STATE), 1 | (1 << 8), 0xFF1F)
    for index in range(2):
        acqcase.await_record(case, STAMP + (index + 3) * one + 100)
    case.r(case.channel_reg(ACTIVE, defs.CTX_STATE), 2 | (1 << 8), 0xFF1F)
    case.r(case.channel_reg(LEAD, defs.CTX_STATE), 0, 0xFF1F)
    # a START refused for the lead leaves the handed words in the shadow, a busy target its own
    for channel in (LEAD, ACTIVE):
        for word in range(defs.CTX_RESTART_LAST + 1):
            case.rv(case.channel_reg(channel, word))
    host.read(regs.ACQ_DONE_COUNT, 4)
    case.wait(first_epoch + 200)
    case.r(case.channel_reg(ARMED, defs.CTX_STATE), 2 | (1 << 8), 0xFF1F)

    idle = [ch for ch in range(64) if ch not in (ARMED, ACTIVE)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=1, start=first_epoch, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[ARMED, ACTIVE])])
    case.check("case", module="top_acq_dr5", function="check_outcomes")
    case.check("model")


def check_outcomes(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        statuses = [(f["sequence"], f["status"], f["channel"]) for f, _, _ in records]
        expected = [(0, defs.ACQ_FOUND, ARMED), (1, defs.ACQ_TARGET_BUSY, ARMED), (2, defs.ACQ_TARGET_BUSY, ACTIVE),
                    (3, defs.ACQ_REFUSED, LEAD)]
        acqcase.require(statuses == expected, f"(sequence, status, channel) {statuses}, expected {expected}")
        start = records[0][0]["start sample"]
        written = records[1][2]
        acqcase.require(written < 8 * start, f"the second record was written at cycle {written}, after the armed "
                                             f"channel started at sample {start}")
        for fields, _, _ in records:
            lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
            acqcase.expect_found(fields, 0, 0, round(lag), what=f"request {fields['sequence']}",
                                 status=fields["status"])
        return "started, busy while armed, busy while active, refused inside the lead"
    return acqcase.run_check(lib, run)
