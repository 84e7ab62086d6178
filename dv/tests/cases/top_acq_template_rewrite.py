"""Rewrites of a handoff template while a request that names it waits and runs, and of another template."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import e5b_code, load_localparams, plain_secondary, tracking_profile  # noqa: E402

ENGINES = 1
CODE_LEN = 1023
PERIOD = 2048
CHIPS_PER_SAMPLE = CODE_LEN / PERIOD
LOG2N = 12
DOPPLER_HZ = 2300.0
PILOT = (0x0C5A, 0x1E3F)
DATA = (0x0471, 0x2B09)
CHANNEL = 5
TEMPLATE = 1
OTHER_TEMPLATE = 2
PUSH = 300
STAMP = PUSH + 3
MARGIN = 9600
# values that would change the channel if a refused write got through
NEW_CODE_LEN = 2046
NEW_TAPS_LO = 0x30180000
OTHER_WORD = 5
OTHER_VALUE = 0x0BAD_F00D
BUSY_MASK = (0xFFFF << regs.ASTAT_SEQ_LSB) | (1 << regs.ASTAT_BUSY)


def satellite():
    return AcqSatellite(0, e5b_code(*DATA), CODE_LEN, CHIPS_PER_SAMPLE, 1500, DOPPLER_HZ, amplitude=0.5,
                        pilot_code=e5b_code(*PILOT))


def words(ho_en):
    constants = acqcase.handoff_constants(CODE_LEN, CHIPS_PER_SAMPLE, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=e5b_code(*PILOT),
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, 1 << LOG2N, acqcase.RATE_ONE), zone=4,
                                 threshold=2 << 12, ho_channel=CHANNEL, ho_en=ho_en, template=TEMPLATE,
                                 margin=MARGIN, **constants)


ONE = acqcase.bound_samples(words(True))
SAMPLES = STAMP + 2 * ONE + 1200


def tpl_address(template, word):
    return defs.ACQ_TPL_WORDS * template + word


def build(case):
    case.build("default", engines=ENGINES)
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)

    sec = plain_secondary(case)
    case.profile(0, tracking_profile(PERIOD / acqcase.SAMPLE_RATE))
    host = acqcase.setup(case)
    template = case.channel_words(CODE_LEN, e5b_code(*PILOT), e5b_code(*DATA), data_en=True, sec=sec)[:16]
    host.template(TEMPLATE, template)
    host.template(OTHER_TEMPLATE, [0x100 + k for k in range(defs.ACQ_TPL_WORDS)])

    case.comment("a search without handoff, and behind it a request that hands off with template 1")
    host.stage(words(False))
    case.wait(PUSH)
    host.push()
    host.stage(words(True))
    host.push()

    case.comment("template 1 is guarded while the request waits: refused, address kept, reads go ahead")
    case.wait(STAMP + 400)
    host.read(regs.ACQ_STATUS, 1 << regs.ASTAT_BUSY | 1, BUSY_MASK | 7)
    tpl_addr, tpl_data = acqcase.window(regs.ACQ_TPL_ADDR), acqcase.window(regs.ACQ_TPL_DATA)
    case.w(tpl_addr, tpl_address(TEMPLATE, defs.CTX_CODE_LEN))
    case.we(tpl_data, NEW_CODE_LEN)
    case.r(tpl_addr, tpl_address(TEMPLATE, defs.CTX_CODE_LEN))
    case.r(tpl_data, CODE_LEN)
    case.r(tpl_addr, tpl_address(TEMPLATE, defs.CTX_CODE_LEN) + 1)

    case.comment("template 2 is not named, so its write goes ahead")
    case.w(tpl_addr, tpl_address(OTHER_TEMPLATE, OTHER_WORD))
    case.w(tpl_data, OTHER_VALUE)
    case.w(tpl_addr, tpl_address(OTHER_TEMPLATE, OTHER_WORD))
    case.r(tpl_data, OTHER_VALUE)

    case.comment("still refused while the request runs")
    acqcase.poll(case, acqcase.window(regs.ACQ_STATUS), (1 << regs.ASTAT_SEQ_LSB) | (1 << regs.ASTAT_BUSY), BUSY_MASK,
                 STAMP + ONE + 200)
    case.w(tpl_addr, tpl_address(TEMPLATE, defs.CTX_TAPS_LO))
    case.we(tpl_data, NEW_TAPS_LO)
    case.r(tpl_addr, tpl_address(TEMPLATE, defs.CTX_TAPS_LO))
    acqcase.poll(case, acqcase.window(regs.ACQ_DONE_COUNT), 2, 0xFFFFFFFF, STAMP + 2 * ONE + 400)

    case.comment("the channel started from the words that stood at the push")
    case.r(case.channel_reg(CHANNEL, defs.CTX_CODE_LEN), CODE_LEN)
    case.r(case.channel_reg(CHANNEL, defs.CTX_TAPS_LO), template[defs.CTX_TAPS_LO])
    for word in range(defs.CTX_RESTART_LAST + 1):
        case.rv(case.channel_reg(CHANNEL, word))
    case.rv(case.channel_reg(CHANNEL, defs.CTX_STATE))

    case.comment("after the record the guard is gone")
    case.w(tpl_addr, tpl_address(TEMPLATE, defs.CTX_CODE_LEN))
    case.w(tpl_data, NEW_CODE_LEN)
    case.w(tpl_addr, tpl_address(TEMPLATE, defs.CTX_CODE_LEN))
    case.r(tpl_data, NEW_CODE_LEN)
    host.read(regs.ACQ_DONE_COUNT, 2)
    host.read(regs.ACQ_STATUS, 1 << regs.ASTAT_SEQ_LSB, BUSY_MASK | 7)

    case.check("host_log")
    case.check("case", module="top_acq_template_rewrite", function="check_rewrites")
    case.check("model")


def check_rewrites(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 2, f"{len(records)} records, expected 2")
        statuses = [(fields["sequence"], fields["status"]) for fields, _, _ in records]
        acqcase.require(statuses == [(0, defs.ACQ_FOUND), (1, defs.ACQ_FOUND)],
                        f"(sequence, status) {statuses}, expected both found")
        fields = records[1][0]
        acqcase.require(fields["HO_EN"] == 1 and fields["start sample"] != 0, "request 1 made no handoff")
        accesses = acqcase.host_accesses(directory)
        tpl_data = acqcase.window(regs.ACQ_TPL_DATA)
        answers = [a.resp for a in accesses if a.addr == tpl_data and a.cmd in ("W", "WE")]
        # the two templates written whole, the rewrites and the write to template 2, and the write after the record
        expected = ["OKAY"] * (2 * defs.ACQ_TPL_WORDS) + ["SLVERR", "OKAY", "SLVERR", "OKAY"]
        acqcase.require(answers == expected, f"ACQ_TPL_DATA write answers {answers[-4:]} after the first 32, "
                                             f"expected {expected[-4:]}")
        stamp = fields["stamp"]
        refused = [a for a in accesses if a.addr == tpl_data and a.resp == "SLVERR"]
        waiting = refused[0].sample < stamp - defs.ACQ_START_LEAD
        running = refused[1].sample >= stamp - defs.ACQ_START_LEAD
        acqcase.require(waiting and running, f"refused writes at samples {refused[0].sample} and "
                                             f"{refused[1].sample}, request 1 stamped {stamp}")
        reg = load_localparams("jnd_regs.vh")
        state_addr = reg.CH_BASE + reg.CH_STRIDE * CHANNEL + 4 * defs.CTX_STATE
        state = [a for a in accesses if a.addr == state_addr][-1].data
        acqcase.require(state & 0x3 in (defs.CH_ARMED, defs.CH_ACTIVE), f"channel {CHANNEL} state {state:#x} after "
                                                                        "the handoff")
        return (f"template rewrites refused while request 1 waited (sample {refused[0].sample}) and ran (sample "
                f"{refused[1].sample}), the other template written, and the channel started from the old words")
    return acqcase.run_check(lib, run)
