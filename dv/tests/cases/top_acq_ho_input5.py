"""An acquisition request on input 5, found at N = 4,096 and handed to an idle channel on input 5, which then tracks it.

ACQ_CFG selects input 5 with its three-bit field, and the handoff template's CFG names input 5
with bit 2 in [21]. Input 1, which a select folded onto two bits would read, carries noise only.
The record must give input 5 (bits 1 and 0 in [15:14], bit 2 in [11]) and the satellite's cell
and lag, and the record, the channel's dumps from its first one on and the measurement records
must match the model.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqHost, AcqSatellite, acq, defs, regs  # noqa: E402
from tbcase import e5b_code, plain_secondary, tracking_profile  # noqa: E402

FE_INPUT = 5
CODE_LEN = 1023
PERIOD = 2048
CHIPS_PER_SAMPLE = CODE_LEN / PERIOD
CARRIER_HZ = 1227.6e6
DOPPLER_HZ = -2100.0
LOG2N = 12
RATE = acqcase.RATE_ONE
PUSH_WAIT = 400
MARGIN = 9600
CHANNEL = 44
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
EPOCH_PERIOD = 4096
PILOT = (0x0B13, 0x0E29)
DATA = (0x1705, 0x2222)
START_PHASE_ERROR = 0.05
SAMPLES = 24000


def satellite(phase=0.0):
    return AcqSatellite(FE_INPUT, e5b_code(*DATA), CODE_LEN, CHIPS_PER_SAMPLE, 517, DOPPLER_HZ, amplitude=0.5,
                        phase=phase, pilot_code=e5b_code(*PILOT), code_doppler=1.0 / CARRIER_HZ)


def request():
    fine = acqcase.cell_of(DOPPLER_HZ, 1 << LOG2N, RATE)
    constants = acqcase.handoff_constants(CODE_LEN, CHIPS_PER_SAMPLE, RATE, CARRIER_HZ)
    return acqcase.request_words(
        log2n=LOG2N, segments=1, input=FE_INPUT, quant=1, rate=RATE, code_len=CODE_LEN, code=e5b_code(*PILOT),
        fine_start=fine - (1 << (32 - LOG2N)), fine_step=1 << (32 - LOG2N), fine_count=2, coarse_first=0,
        coarse_count=1, threshold=3 << 12, zone=4, ho_channel=CHANNEL, ho_en=True, template=2, margin=MARGIN,
        **constants)


def predicted_start(words):
    """Start sample of the handoff for a stamp two samples after the push, from the model's arithmetic."""
    stamp = PUSH_WAIT + 3
    lag = round(satellite().lag_at(stamp, RATE))
    fine = words[regs.ACQ_FINE_START] + (1 << (32 - LOG2N))
    return acq.handoff(acq.Request(words), stamp, fine & 0xFFFFFFFF, 0, lag).start_sample


def build(case):
    global SAMPLES
    reg = case.reg
    words = request()
    start = predicted_start(words)
    # pilot on Q: the prompt lies on I when the carrier phase at the start is -0.25 cycles
    sat = satellite(satellite().phase_for(start, -0.25 + START_PHASE_ERROR))
    first_epoch = start + 3 * PERIOD + 1000
    SAMPLES = first_epoch + EPOCH_PERIOD + 300
    case.params["samples"] = SAMPLES
    case.noise(SAMPLES + 64)
    sat.render(case)

    sec = plain_secondary(case)
    profile = tracking_profile(PERIOD / acqcase.SAMPLE_RATE)
    profile[9] = 32768 | (1 << 16)
    profile[11] = 2 | (20 << 8)
    aid = CHIPS_PER_SAMPLE * acqcase.SAMPLE_RATE / CARRIER_HZ
    profile[7] = int(round(aid * (1 << 20))) | (30 << 16)
    case.profile(0, profile)
    case.queue(0, RING_BASE, RING_SIZE)
    acquisition = AcqHost(case)
    acquisition.ring()
    template = case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), fe_input=FE_INPUT, data_en=True,
                                  sec=sec)[:16]
    acquisition.template(2, template)
    acquisition.stage(words)
    acquisition.read(regs.ACQ_CFG, words[regs.ACQ_CFG])
    case.epochs(first_epoch, EPOCH_PERIOD)
    case.wait(PUSH_WAIT)
    acquisition.push()
    case.wait(start + 200)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATE), 2 | (1 << 8), 0xFF1F)
    case.r(case.channel_reg(CHANNEL, defs.CTX_CFG), template[defs.CTX_CFG])
    acquisition.read(regs.ACQ_STATUS, 0, 0x7F)
    acquisition.read(regs.ACQ_DONE_COUNT, 1)
    acquisition.read(regs.ACQ_REFUSED_COUNT, 0)
    case.wait(SAMPLES - 100)
    case.r(reg.REG_LATE_COUNT, 0)

    idle = [ch for ch in range(64) if ch != CHANNEL]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=first_epoch, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[CHANNEL])])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=[CHANNEL])
    case.check("case", module="top_acq_ho_input5", function="check_record", phase=sat.phase)
    case.check("dumps", channels=[CHANNEL], min_dumps=4)
    case.check("model")


def check_record(directory, check, lib):
    """One record, found on input 5 at the satellite's cell and lag, with the handoff the model makes."""
    try:
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 1, f"{len(records)} acquisition records, expected 1")
        fields, words, _ = records[0]
        low = lib.field(words[0], defs.AREC_INPUT_LSB, 2)
        high = lib.field(words[0], defs.AREC_INPUT_HI, 1)
        acqcase.require((high << 2 | low) == FE_INPUT,
                        f"record input bits [15:14] {low} and [11] {high}, expected input {FE_INPUT}")
        sat = satellite(check["phase"])
        lag = sat.lag_at(fields["stamp"], RATE)
        acqcase.expect_found(fields, 1, 0, round(lag), what="request 0")
        acqcase.require(lib.field(words[0], defs.AREC_CHANNEL_LSB, 6) == CHANNEL, "record names another channel")
        ho = acqcase.model_replay(directory).pushed[0].expected.handoff
        acqcase.require(ho is not None and ho.start_sample == fields["start sample"],
                        "the model makes no handoff at the record's start sample")
        memory, _ = lib.memory_of(lib.bursts(directory), 0)
        worst = 0.0
        for index in range(2):
            record_set = lib.ring_words(memory, RING_BASE, RING_SIZE, index * lib.MEAS_SET_BYTES, lib.MEAS_SET_WORDS)
            record = record_set[4 + 4 * CHANNEL: 8 + 4 * CHANNEL]
            chip = lib.field(record[0], 32, 25) + lib.field(record[0], 0, 32) / 2 ** 32
            truth = sat.position(record_set[1]) % CODE_LEN
            error = (chip - truth + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2
            worst = max(worst, abs(error))
            acqcase.require(abs(error) < 0.25, f"epoch {record_set[1]}: channel at chip {chip:.4f}, "
                            f"the signal at {truth:.4f}")
        return (f"found on input {FE_INPUT} at lag {fields['lag']}, handed off to start at {ho.start_sample}, "
                f"tracked within {worst:.4f} chip")
    except acqcase.CheckFailure as failure:
        raise lib.Failure(str(failure))
