"""Every select of an absent input (6 and 7) refused where it is given, and a channel on input 5 tracking.

Two satellites are on input 5 only: an E5b-like one that channel 2 tracks and a 1,023-chip one
that the acquisition finds. Inputs 0 to 4 carry noise, so a select of input 5 folded onto two
bits (input 1) would give dumps that differ from the model. The refusals, in order:

* START of idle channel 4 with its shadow CFG on input 6 and then 7,
* COMMIT and RESTART of the tracking channel with its shadow CFG on input 6 and then 7,
* ACQ_PUSH with ACQ_CFG on input 6 and then 7, before the one accepted push,
* a handoff whose template CFG names input 6, to idle channel 5,
* MON_AID writes with OWN_INPUT set and AID_INPUT 6 or 7, while the monitor runs on channel 2.

Each refused command must answer SLVERR, set CMD_REFUSED and count in REFUSED_COUNT, and leave
the channel's state, generation and pending flags as they were, and a legal command afterwards
must be accepted. Refused pushes take no sequence number and give no record. The handoff must
give the record status refused, leave channel 5 idle with the handed words in its shadow and
count nothing in REFUSED_COUNT. A refused MON_AID write keeps the register, counts in
MON_REFUSED_COUNT and does not restart the monitor, while a write with OWN_INPUT clear is
accepted whatever its AID_INPUT. The one-engine build keeps the run short.
"""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqHost, AcqSatellite, defs, regs  # noqa: E402
from tbcase import Satellite, e5b_code, plain_secondary  # noqa: E402
from top_e5b_track import fast_lock_profile  # noqa: E402

ENGINES = 1
FE_INPUT = 5
TRACK = 2
LATE_START = 4
HANDOFF = 5
TRACK_LEN = 255
TRACK_PILOT = (0x0123, 0x3ABC)
TRACK_DATA = (0x02F0, 0x1111)

ACQ_LEN = 1023
ACQ_PERIOD = 2048
ACQ_PILOT = (0x0A31, 0x1C07)
ACQ_DATA = (0x0B44, 0x0321)
ACQ_DOPPLER = 1100.0
LOG2N = 12
MARGIN = 9600
TEMPLATE = 2
PUSH = 1100
STAMP = PUSH + 3

RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
SYMBOL_BASE = 0x0003_0000
SYMBOL_SIZE = 0x0000_8000
FIRST_EPOCH = 3000
EPOCH_PERIOD = 4096

# Monitor: refused writes at REFUSED_AID, accepted ones (each a restart) at ACCEPTED_AID
REFUSED_AID = (3000, 6900)
ACCEPTED_AID = (4400, 8000)

OWN = 1 << regs.MON_AID_OWN_INPUT
CMD_REFUSED = 1 << regs.INT_CMD_REFUSED
STATE_MASK = 0xFF1F


def aid(channel, fe_input, own):
    return channel | (fe_input << regs.MON_AID_INPUT_LSB) | (OWN if own else 0)


def state(kind, generation):
    return kind | (generation << 8)


def tracker():
    return Satellite(FE_INPUT, TRACK_PILOT, TRACK_DATA, TRACK_LEN, 1500.0, 600, amplitude=1.0)


def acq_satellite():
    return AcqSatellite(FE_INPUT, e5b_code(*ACQ_DATA), ACQ_LEN, ACQ_LEN / ACQ_PERIOD, 517, ACQ_DOPPLER,
                        amplitude=0.6, pilot_code=e5b_code(*ACQ_PILOT))


def request(fe_input):
    constants = acqcase.handoff_constants(ACQ_LEN, ACQ_LEN / ACQ_PERIOD, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, input=fe_input, quant=1, code_len=ACQ_LEN,
                                 code=e5b_code(*ACQ_PILOT),
                                 fine_start=acqcase.cell_of(ACQ_DOPPLER, 1 << LOG2N, acqcase.RATE_ONE), zone=4,
                                 threshold=2 << 12, ho_channel=HANDOFF, ho_en=True, template=TEMPLATE,
                                 margin=MARGIN, **constants)


SEARCH = acqcase.bound_samples(request(FE_INPUT))
RECORD_BY = STAMP + SEARCH + 300
SAMPLES = max(RECORD_BY, FIRST_EPOCH + EPOCH_PERIOD) + 1400


def build(case):
    reg = case.reg
    d = case.defs
    case.build("default", engines=ENGINES)
    case.params["samples"] = SAMPLES
    case.noise(SAMPLES + 64)
    sat = tracker()
    sat.render(case)
    acq_satellite().render(case)
    sec = plain_secondary(case)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    acquisition = acqcase.setup(case)

    start, frac, phase = sat.aligned_start(500)
    track = sat_words(case, sat, start, frac, phase, sec, FE_INPUT, 25.0)
    case.start_channel(TRACK, track)
    case.monitor(aid=aid(TRACK, 0, False), chip_ratio=0x0800, carr_ratio=0x8000, spacing=round(2 ** 32 / 80),
                 subcarrier=4, ctrl=0x0101)
    template = case.channel_words(ACQ_LEN, e5b_code(*ACQ_PILOT), e5b_code(*ACQ_DATA), data_en=True, sec=sec,
                                  cfg_extra=case.input_cfg(6))[:16]
    acquisition.template(TEMPLATE, template)
    case.epochs(FIRST_EPOCH, EPOCH_PERIOD)

    case.comment("START of an idle channel on input 6, then on input 7")
    case.wait(start + 50)
    late = case.channel_words(TRACK_LEN, e5b_code(*TRACK_PILOT), e5b_code(*TRACK_DATA), data_en=True, sec=sec,
                              cfg_extra=case.input_cfg(6), carr_rate=0, code_rate=track[d.CTX_CODE_RATE],
                              start_sample=start + 3000)
    refused = [0]

    def refuse(channel, op, kind, generation):
        """A refused command: SLVERR, CMD_REFUSED raised anew, one more refusal, the state kept."""
        case.w(reg.REG_INT_STATUS, CMD_REFUSED)
        case.r(reg.REG_INT_STATUS, 0, CMD_REFUSED)
        case.command(channel, op, refused=True)
        refused[0] += 1
        case.r(reg.REG_INT_STATUS, CMD_REFUSED, CMD_REFUSED)
        case.r(reg.REG_REFUSED_COUNT, refused[0])
        case.r(case.channel_reg(channel, d.CTX_STATE), state(kind, generation), STATE_MASK)

    for index, value in enumerate(late):
        case.w(case.channel_reg(LATE_START, index), value)
    refuse(LATE_START, d.CMD_START, d.CH_IDLE, 0)
    seven = (late[d.CTX_CFG] & ~case.input_cfg(6)) | case.input_cfg(7)
    case.w(case.channel_reg(LATE_START, d.CTX_CFG), seven)
    case.r(case.channel_reg(LATE_START, d.CTX_CFG), seven)
    refuse(LATE_START, d.CMD_START, d.CH_IDLE, 0)

    case.comment("pushes on inputs 6 and 7 are refused and take no sequence number")
    words = request(6)
    acquisition.stage(words)
    acquisition.read(regs.ACQ_CFG, words[regs.ACQ_CFG])
    acquisition.push(refused=True)
    acquisition.read(regs.ACQ_REFUSED_COUNT, 1)
    case.w(acqcase.window(regs.ACQ_CFG), request(7)[regs.ACQ_CFG])
    acquisition.push(refused=True)
    acquisition.read(regs.ACQ_REFUSED_COUNT, 2)
    acquisition.read(regs.ACQ_NEXT_SEQ, 0)
    acquisition.read(regs.ACQ_DONE_COUNT, 0)
    acquisition.read(regs.ACQ_STATUS, 0, 0xF)

    case.comment("the accepted push on input 5, whose handoff template names input 6")
    case.w(acqcase.window(regs.ACQ_CFG), request(FE_INPUT)[regs.ACQ_CFG])
    case.wait(PUSH)
    acquisition.push()
    acquisition.read(regs.ACQ_NEXT_SEQ, 1)

    case.comment("a legal START of the channel that was refused")
    case.w(case.channel_reg(LATE_START, d.CTX_CFG), late[d.CTX_CFG] & ~case.input_cfg(6))
    late_start = PUSH + 300
    case.w(case.channel_reg(LATE_START, d.CTX_START_SAMPLE_LO), late_start)
    case.command(LATE_START, d.CMD_START)
    case.r(reg.REG_REFUSED_COUNT, refused[0])
    case.wait(late_start + 10)
    case.r(case.channel_reg(LATE_START, d.CTX_STATE), state(d.CH_ACTIVE, 1), STATE_MASK)

    case.comment("COMMIT and RESTART of the tracking channel on inputs 6 and 7")
    case.wait(2000)
    for fe_input in (6, 7):
        case.w(case.channel_reg(TRACK, d.CTX_CFG), (track[d.CTX_CFG] & ~case.input_cfg(FE_INPUT))
               | case.input_cfg(fe_input))
        refuse(TRACK, d.CMD_COMMIT, d.CH_ACTIVE, 1)
        refuse(TRACK, d.CMD_RESTART, d.CH_ACTIVE, 1)
    case.w(case.channel_reg(TRACK, d.CTX_CFG), track[d.CTX_CFG])
    case.command(TRACK, d.CMD_COMMIT)
    case.rv(case.channel_reg(TRACK, d.CTX_STATE))

    case.comment("MON_AID: refused with OWN_INPUT and an absent input, accepted with OWN_INPUT clear")
    monitor = case.monitor_reg
    case.wait(REFUSED_AID[0])
    case.r(monitor(reg.MON_STATUS), 1 << reg.MON_STATUS_RUNNING, 3)
    for fe_input, count in ((6, 1), (7, 2)):
        case.we(monitor(reg.MON_AID), aid(TRACK, fe_input, True))
        case.r(monitor(reg.MON_AID), aid(TRACK, 0, False))
        case.r(monitor(reg.MON_REFUSED_COUNT), count)
    case.r(monitor(reg.MON_STATUS), 1 << reg.MON_STATUS_RUNNING, 3)

    case.comment("the legal COMMIT has applied at the next pilot dump, and kept the generation")
    case.wait(REFUSED_AID[0] + 700)
    case.r(case.channel_reg(TRACK, d.CTX_STATE), state(d.CH_ACTIVE, 1), STATE_MASK)
    case.r(reg.REG_REFUSED_COUNT, refused[0])
    case.wait(ACCEPTED_AID[0])
    case.w(monitor(reg.MON_AID), aid(TRACK, 6, False))
    case.r(monitor(reg.MON_AID), aid(TRACK, 6, False))
    case.wait(REFUSED_AID[1])
    case.we(monitor(reg.MON_AID), aid(TRACK, 7, True))
    case.r(monitor(reg.MON_AID), aid(TRACK, 6, False))
    case.r(monitor(reg.MON_REFUSED_COUNT), 3)
    case.wait(ACCEPTED_AID[1])
    case.w(monitor(reg.MON_AID), aid(TRACK, FE_INPUT, True))
    case.r(monitor(reg.MON_AID), aid(TRACK, FE_INPUT, True))
    case.r(monitor(reg.MON_REFUSED_COUNT), 3)
    case.r(monitor(reg.MON_BREAK_COUNT), 0)

    case.comment("the handoff to channel 5 is refused for its input, and counts no refused command")
    case.w(reg.REG_INT_STATUS, CMD_REFUSED)
    acqcase.await_record(case, RECORD_BY)
    case.wait(RECORD_BY + 20)
    acquisition.read(regs.ACQ_DONE_COUNT, 1)
    acquisition.read(regs.ACQ_REFUSED_COUNT, 2)
    acquisition.read(regs.ACQ_STATUS, 0, 0xF)
    case.r(case.channel_reg(HANDOFF, d.CTX_STATE), state(d.CH_IDLE, 0), STATE_MASK)
    case.r(case.channel_reg(HANDOFF, d.CTX_CFG), template[d.CTX_CFG])
    for word in (d.CTX_CARR_RATE_LO, d.CTX_CODE_RATE, d.CTX_START_FRAC, d.CTX_START_SAMPLE_LO):
        case.rv(case.channel_reg(HANDOFF, word))
    case.r(reg.REG_REFUSED_COUNT, refused[0])
    case.r(reg.REG_INT_STATUS, 0, CMD_REFUSED)
    case.wait(SAMPLES - 60)
    case.r(reg.REG_LATE_COUNT, 0)
    case.rv(monitor(reg.MON_RECORD_COUNT))

    idle = [ch for ch in range(64) if ch not in (TRACK, LATE_START)]
    case.check("host_log")
    case.check("meas_sets", ring_base=RING_BASE, ring_size=RING_SIZE,
               groups=[dict(count=2, start=FIRST_EPOCH, period=EPOCH_PERIOD, idle_channels=idle,
                            active_channels=[TRACK, LATE_START])])
    case.check("tracking", ring_base=RING_BASE, ring_size=RING_SIZE, offset=2080, channels=[TRACK])
    case.check("dumps", channels=[TRACK, LATE_START], min_dumps=8)
    case.check("case", module="top_absent_inputs", function="check_record")
    case.check("case", module="top_absent_inputs", function="check_monitor_runs", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)
    case.check("model")


def sat_words(case, sat, start, frac, phase, sec, fe_input, doppler_error):
    """Satellite.words on input 0 with the CFG bits of `fe_input` added."""
    words = sat.words(case, start, frac, phase, sec, doppler_error=doppler_error)
    d = case.defs
    words[d.CTX_CFG] = (words[d.CTX_CFG] & ~case.input_cfg(7)) | case.input_cfg(fe_input)
    return words


def check_record(directory, check, lib):
    """One record: sequence 0 after the two refused pushes, input 5, found and the handoff refused."""
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 1, f"{len(records)} acquisition records, expected 1 (refused pushes give none)")
        fields, words, _ = records[0]
        acqcase.require(fields["sequence"] == 0, f"sequence {fields['sequence']}, expected 0")
        low = lib.field(words[0], defs.AREC_INPUT_LSB, 2)
        high = lib.field(words[0], defs.AREC_INPUT_HI, 1)
        acqcase.require((high << 2 | low) == FE_INPUT, f"record input {high << 2 | low}, expected {FE_INPUT}")
        lag = acq_satellite().lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request 0", status=defs.ACQ_REFUSED)
        acqcase.require(lib.field(words[0], defs.AREC_CHANNEL_LSB, 6) == HANDOFF, "record names another channel")
        acqcase.require(fields["start sample"] >= fields["stamp"] + MARGIN,
                        f"start sample {fields['start sample']} inside the margin, so the lead could refuse it")
        return f"found at lag {fields['lag']}, handoff to channel {HANDOFF} refused for input 6"
    return acqcase.run_check(lib, run)


def check_monitor_runs(directory, check, lib):
    """The monitor restarts at each accepted MON_AID write and at no refused one."""
    records = lib.monitor_records(directory, check["ring_base"], check["ring_size"])
    writes = [e for e in lib.host_log(directory) if e["addr"] == regs.CODELESS_WINDOW + regs.MON_AID
              and e["command"] in ("W", "WE")]
    # a write acts on sample m + 2, m being the sample count in the cycle before its bvalid
    acts = [((e["cycle"] - 1) // 8 + 2, e["command"]) for e in writes]
    accepted = [sample for sample, command in acts if command == "W"]
    refused = [sample for sample, command in acts if command == "WE"]
    firsts = [r["n_end"] for r in records if r["first"]]
    text = f"{len(records)} records, runs' first records end on {firsts}, writes act on {acts}"
    if len(refused) != 3 or len(accepted) != 1 + len(ACCEPTED_AID):
        raise lib.Failure("unexpected MON_AID writes in the host log: " + text)
    if len(firsts) != len(accepted):
        raise lib.Failure(f"{len(firsts)} runs, expected one at the start and one after each accepted write: " + text)
    for sample, first in zip(accepted[1:], firsts[1:]):
        if first <= sample:
            raise lib.Failure(f"a run's first record ends on {first}, before the write acting on {sample}: " + text)

    # Across a refused write, the records on either side belong to one run, one integration apart
    ends = [r["n_end"] for r in records]
    steps = sorted(b - a for (a, b), record in zip(zip(ends, ends[1:]), records[1:]) if not record["first"])
    if not steps:
        raise lib.Failure("no two records of one run: " + text)
    step = steps[len(steps) // 2]
    for sample in refused:
        before = [r for r in records if r["n_end"] < sample]
        after = [r for r in records if r["n_end"] >= sample]
        if not before or not after:
            raise lib.Failure(f"no records on both sides of the refused write acting on {sample}: " + text)
        gap = after[0]["n_end"] - before[-1]["n_end"]
        if after[0]["first"] or abs(gap - step) > 2:
            raise lib.Failure(f"the refused write acting on {sample} broke the run: records end on "
                              f"{before[-1]['n_end']} and {after[0]['n_end']} (step {step}): " + text)
    return text
