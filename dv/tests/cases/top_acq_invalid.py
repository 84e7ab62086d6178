"""Acquisition window access rules, refused pushes, and requests whose coarse range leaves the bins."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, acq, defs, regs, window  # noqa: E402
from tbcase import e5b_code  # noqa: E402

SAMPLES = 9000
LOG2N = 12
CODE = e5b_code(0x05A5, 0x2B1C)
CODE_LEN = 1023
PERIOD = 2048
# The boundary request searches the last coarse bin, so the satellite sits near +28 MHz
EDGE_SHIFT = (1 << LOG2N) // 2 - 1
EDGE_DOPPLER = EDGE_SHIFT / (1 << LOG2N) * acqcase.SAMPLE_RATE

STAGING_ONES = {offset: acq.staging_mask(offset) for offset in acq.STAGING_OFFSETS}
READ_ONLY = [regs.ACQ_STATUS, regs.ACQ_NEXT_SEQ, regs.ACQ_DONE_COUNT, regs.ACQ_REFUSED_COUNT,
             regs.ACQ_TRANSFORM_COUNT, regs.ACQ_CACHE]
UNMAPPED = [0x88, 0xC0, 0xFC]


def base(**changes):
    fields = dict(log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=CODE, fine_count=1, coarse_count=1,
                  zone=4)
    fields.update(changes)
    return acqcase.request_words(**fields)


REFUSED = {
    "LOG2N below 12": base(log2n=11),
    "LOG2N above the maximum": base(log2n=16),
    "no segment": base(segments=0),
    "snapshot over 131,072 points": base(log2n=15, segments=8),
    "rate below 2^27": base(rate=(1 << 27) - 1),
    "rate above 2^31": base(rate=(1 << 31) + 1),
    "no fine cell": base(fine_count=0),
    "no coarse cell": base(coarse_count=0),
}
INVALID = {
    "first shift below -N/2": base(coarse_first=-(1 << LOG2N) // 2 - 1, ho_en=True, ho_channel=33, template=2),
    "last shift at N/2": base(coarse_first=0, coarse_step=(1 << LOG2N) // 2, coarse_count=2),
}
# First and last shifts on the ends of the bins: valid, and searched
EDGE = base(coarse_first=-(1 << LOG2N) // 2, coarse_step=(1 << LOG2N) - 1, coarse_count=2, threshold=3 << 12)


def satellite():
    return AcqSatellite(0, CODE, CODE_LEN, CODE_LEN / PERIOD, 1100, EDGE_DOPPLER, amplitude=0.5)


def build(case):
    reg = case.reg
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    case.r(reg.REG_CAPS, (1 << reg.CAPS_ACQ) | ((15 - reg.CAPS_ACQ_LOG2N_BASE) << reg.CAPS_ACQ_LOG2N_LSB),
           (1 << reg.CAPS_ACQ) | (0xF << reg.CAPS_ACQ_LOG2N_LSB))

    case.comment("staging registers keep their named fields")
    for offset, mask in STAGING_ONES.items():
        case.w(window(offset), 0xFFFFFFFF)
        case.r(window(offset), mask)
    case.we(window(regs.ACQ_CFG), 0x0000_0300, strb=0x3)
    case.r(window(regs.ACQ_CFG), STAGING_ONES[regs.ACQ_CFG])
    for offset in READ_ONLY:
        case.we(window(offset), 0)
    for offset in UNMAPPED:
        case.we(window(offset), 0)
        case.re(window(offset))
    case.r(window(regs.ACQ_PUSH), 0)
    case.r(window(regs.ACQ_CTRL), 0)

    case.comment("template words wrap at 64")
    case.w(window(regs.ACQ_TPL_ADDR), 62)
    for value in (0x1111_0001, 0x2222_0002, 0x3333_0003, 0x4444_0004):
        case.w(window(regs.ACQ_TPL_DATA), value)
    case.r(window(regs.ACQ_TPL_ADDR), 2)
    case.w(window(regs.ACQ_TPL_ADDR), 62)
    for _ in range(4):
        case.rv(window(regs.ACQ_TPL_DATA))
    case.r(window(regs.ACQ_TPL_ADDR), 2)

    case.comment("refused pushes")
    for words in REFUSED.values():
        host.stage(words)
        host.push(refused=True)
    host.read(regs.ACQ_REFUSED_COUNT, len(REFUSED))
    host.read(regs.ACQ_NEXT_SEQ, 0)

    case.comment("invalid requests give records")
    for words in INVALID.values():
        host.stage(words)
        host.push()
    case.wait(700)
    case.w(reg.REG_INT_STATUS, 1 << reg.INT_ACQ)
    host.stage(EDGE)
    host.push()
    acqcase.await_record(case, 700 + acqcase.bound_samples(EDGE) + 200)
    host.read(regs.ACQ_NEXT_SEQ, 3)
    host.read(regs.ACQ_DONE_COUNT, 3)
    host.read(regs.ACQ_REFUSED_COUNT, len(REFUSED))
    host.read(regs.ACQ_STATUS)
    case.r(case.queue_reg(defs.Q_ACQ, reg.Q_WRITE_IDX), 3 * defs.ACQ_WORDS * 8)

    case.check("host_log")
    case.check("case", module="top_acq_invalid", function="check_records")
    case.check("model")


def check_records(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 3, f"{len(records)} records, expected 3")
        for seq in (0, 1):
            fields, words, _ = records[seq]
            acqcase.require(fields["sequence"] == seq and fields["status"] == defs.ACQ_INVALID,
                            f"record {seq}: sequence {fields['sequence']} status {fields['status']}, expected "
                            f"{seq} and invalid")
            acqcase.require(words[1] == words[2] == words[3] == 0, f"record {seq}: words 1 to 3 are not 0")
        fields, _, _ = records[2]
        acqcase.require(fields["status"] in (defs.ACQ_FOUND, defs.ACQ_NOT_FOUND),
                        f"boundary request: status {fields['status']}, expected it searched")
        lag = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, EDGE_SHIFT, round(lag), what="boundary request")
        return "two invalid records with word 0 only, and the boundary shifts searched"
    return acqcase.run_check(lib, run)
