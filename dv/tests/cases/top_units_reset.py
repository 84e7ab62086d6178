"""Two resets in mid-traffic while the blanker, the notch, the acquisition engine and the codeless monitor are all busy.

Every unit is set up the same way in each reset period: blanker 0 blanks bursts on input 0 under a
tracked satellite, both notch sections of input 1 adapt to a tone under another one, an acquisition
request on input 2 runs, and the codeless monitor follows channel 62 on input 3. An epoch just before
each reset keeps the master busy. The first reset falls in the acquisition search and cuts a read of
the notch window, whose next read is the first access after the release. The second falls in the
snapshot and cuts a write to the acquisition window, whose next write is the first access after it.
Records, symbols, monitor records, acquisition records and dumps of all three periods go to the
model, and the case checks that each unit was busy when the reset came.
"""

import math
import sys
from pathlib import Path

import numpy as np

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, defs, regs  # noqa: E402
from tbcase import (E5B_CHIP_RATE, MonitoredComponent, Satellite, code_rate_word, e5b_code,  # noqa: E402
                    exact_doppler, plain_secondary, tone)
from top_e5b_track import fast_lock_profile  # noqa: E402

CODE_LEN = 255
AID_CODE_LEN = 52
AID_CHANNEL = 62
TRACKED = {0: 0, 9: 1}
RING_BASE = 0x0002_0000
RING_SIZE = 0x0000_8000
SYMBOL_BASE = 0x0003_0000
SYMBOL_SIZE = 0x0000_8000
FLOOR_SHIFT = 8
NOISE_POWER = 32
LOG2N = 12
ACQ_CODE = e5b_code(0x0F0F, 0x1234)
ACQ_CODE_LEN = 1023
ACQ_PERIOD = 2048
ACQ_DOPPLER = 3000.0
TONE_HZ = 2.3e6
# rst_n falls in cycle 8R + 3 and stays low 11 cycles, so the next cycle 0 is front-end cycle 8(R + 2)
RESET_CYCLES = 11
RELEASE_SAMPLES = 2
# reset samples within their period, and the pushes before them
PUSH_0 = 1000
RESET_0 = PUSH_0 + 4096 + 1600
PUSH_1 = 900
RESET_1 = PUSH_1 + 2000
PUSH_2 = 900
TAIL = 10500
OFFSET_1 = RESET_0 + RELEASE_SAMPLES
OFFSET_2 = OFFSET_1 + RESET_1 + RELEASE_SAMPLES
SAMPLES = OFFSET_2 + TAIL
FIRST_READS = 300


def tracked_satellites():
    return [Satellite(0, (0x0321, 0x1ACE), (0x0F0F, 0x2222), CODE_LEN, 900.0, 520, amplitude=1.0),
            Satellite(1, (0x1234, 0x0777), (0x3001, 0x0135), CODE_LEN, -1700.0, 333, amplitude=1.0, phase=0.7)]


def aiding_satellite():
    sat = Satellite(3, (0x0456, 0x1234), (0x0321, 0x0FED), AID_CODE_LEN, exact_doppler(97000.0), 200, phase=1.3)
    sat.rate = code_rate_word(E5B_CHIP_RATE) / (1 << 30)
    return sat


def acq_satellite():
    return AcqSatellite(2, ACQ_CODE, ACQ_CODE_LEN, ACQ_CODE_LEN / ACQ_PERIOD, 1500, ACQ_DOPPLER, amplitude=0.5)


def acq_request():
    fine = acqcase.cell_of(ACQ_DOPPLER, 1 << LOG2N, acqcase.RATE_ONE)
    return acqcase.request_words(log2n=LOG2N, segments=1, quant=1, input=2, code_len=ACQ_CODE_LEN, code=ACQ_CODE,
                                 fine_start=fine, coarse_first=0, coarse_step=1, coarse_count=2, zone=4,
                                 threshold=3 << 12)


def bursts(periods, centres, seed):
    """Bursts of 600 front-end periods around each centre, far above the noise."""
    rng = np.random.default_rng(seed)
    values = np.zeros(periods, np.complex128)
    for centre in centres:
        values[centre - 300:centre + 300] = 30 * np.exp(2j * np.pi * rng.random(600))
    return values


def stimulus(case):
    case.params.update(axi_latency=200, axi_aw_stall=30, axi_w_stall=30, axi_b_stall=30)
    case.noise(case.params["samples"] + 64)
    for sat in tracked_satellites():
        sat.render(case)
    aid = aiding_satellite()
    aid.render(case)
    MonitoredComponent(aid, chip_ratio=0.5, sc_half=4, paths=[dict(amplitude=1.5, phase=-0.4)], seed=16).render(case)
    acq_satellite().render(case)
    values, _ = tone(case.fe_periods, 3.0, TONE_HZ, 0.3)
    case.add_interference(1, values)


def program(case, offset, earliest, push_at, epoch_at):
    """Sets up every unit in a reset period whose sample 0 is front-end sample `offset`, starts the
    channels from `earliest`, pushes the acquisition request at `push_at` and places an epoch on
    `epoch_at` (samples of the period)."""
    reg = case.reg
    case.w(case.blanker_reg(0, reg.BLANK_FLOOR), NOISE_POWER << FLOOR_SHIFT)
    case.blanker(0, 8.0, 30, 30, FLOOR_SHIFT, train=False)
    for section in range(2):
        case.notch(1, section)
    case.profile(0, fast_lock_profile())
    case.queue(0, RING_BASE, RING_SIZE)
    case.queue(1, SYMBOL_BASE, SYMBOL_SIZE)
    host = acqcase.setup(case)
    sec = plain_secondary(case)
    for channel, index in TRACKED.items():
        sat = tracked_satellites()[index]
        start, frac, phase = sat.aligned_start(earliest, offset)
        case.start_channel(channel, sat.words(case, start, frac, phase, sec, doppler_error=30.0))
    aid = aiding_satellite()
    start, frac, phase = aid.aligned_start(earliest + 20, offset)
    case.start_channel(AID_CHANNEL, aid.words(case, start, frac, phase, sec, doppler_error=15.0))
    case.monitor(aid=AID_CHANNEL, chip_ratio=0x0800, carr_ratio=0x8000,
                 carr_offset=round((-0.4 / (2 * math.pi) - 0.25) % 1.0 * 2 ** 32), spacing=round(2 ** 32 / 80),
                 subcarrier=4, ctrl=0x0101)
    case.epochs(epoch_at, 4096)
    host.stage(acq_request())
    case.wait(push_at)
    host.push()
    return host


def busy_reads(case, host):
    """Reads just before a reset that show each unit at work; the model judges them."""
    reg = case.reg
    host.read(reg.ACQ_STATUS)
    case.rv(case.monitor_reg(reg.MON_STATUS))
    case.rv(case.notch_reg(1, reg.NOTCH0_FREQ))
    case.rv(case.blanker_reg(0, reg.BLANK_COUNT))


def build(case):
    reg = case.reg
    stimulus(case)
    # a burst on input 0 spans each reset, and one more comes in the last period
    centres = [RESET_0, OFFSET_1 + RESET_1, OFFSET_2 + 3000]
    case.add_interference(0, bursts(case.fe_periods, centres, 3))

    case.comment("reset period 0: the reset comes in the acquisition search")
    host = program(case, 0, 400, PUSH_0, RESET_0 - 40)
    case.wait(RESET_0 - 60)
    busy_reads(case, host)
    case.reset(RESET_CYCLES, at_cycle=8 * RESET_0 + 3)
    notch_ctrl = case.notch_reg(1, reg.NOTCH0_CTRL)
    for _ in range(FIRST_READS):
        case.rv(notch_ctrl)

    case.comment("reset period 1: everything again, and the reset comes in the snapshot")
    for offset in (reg.BLANK_CTRL, reg.BLANK_FLOOR, reg.BLANK_COUNT):
        case.r(case.blanker_reg(0, offset), 0)
    case.r(case.notch_reg(1, reg.NOTCH1_CTRL), 0)
    case.r(case.notch_reg(1, reg.NOTCH0_FREQ), 0)
    host.read(reg.ACQ_STATUS, 0)
    host.read(reg.ACQ_NEXT_SEQ, 0)
    case.r(case.monitor_reg(reg.MON_CTRL), 0)
    case.r(case.monitor_reg(reg.MON_STATUS), 0)
    host = program(case, OFFSET_1, 800, PUSH_1, RESET_1 - 40)
    case.wait(RESET_1 - 60)
    busy_reads(case, host)
    case.reset(RESET_CYCLES, at_cycle=8 * RESET_1 + 3)
    margin = acqcase.window(reg.ACQ_HO_MARGIN)
    for value in range(FIRST_READS):
        case.w(margin, 0x5A00 + value)

    case.comment("reset period 2: everything again, run to the acquisition record")
    case.r(margin, 0x5A00 + FIRST_READS - 1)
    host.read(reg.ACQ_NEXT_SEQ, 0)
    host = program(case, OFFSET_2, 800, PUSH_2, PUSH_2 + 2500)
    acqcase.await_record(case, PUSH_2 + 40 + acqcase.bound_samples(acq_request()) + 100)
    host.read(reg.ACQ_DONE_COUNT, 1)
    case.wait(TAIL - 300)
    case.rv(case.monitor_reg(reg.MON_RECORD_COUNT))
    for offset in (reg.BLANK_COUNT, reg.BLANK_FLOOR):
        case.rv(case.blanker_reg(0, offset))
    case.r(reg.REG_LATE_COUNT, 0)

    case.check("host_log", allow_lost=True, need_lost=True)
    case.check("reads_by_segment", addr=notch_ctrl, values={"0": (1 | (6 << 4) | (14 << 8)), "1": 0})
    case.check("dumps", min_dumps=40)
    case.check("model")
    case.check("case", module="top_units_reset", function="check_busy", ring_base=SYMBOL_BASE,
               ring_size=SYMBOL_SIZE)


def check_busy(directory, check, lib):
    """Each unit was at work when each reset came, the resets cut master bursts and host accesses, and
    the last period's acquisition found the satellite where the stimulus put it."""
    import check_dumps

    def run():
        expected = check_dumps.replay_of(directory)
        acqcase.require(len(expected.segments) == 3, f"{len(expected.segments)} reset periods, expected 3")
        log = lib.host_log(directory)
        text = (Path(directory) / "axi_times.txt").read_text()
        drops = [line for line in text.splitlines() if line.startswith("# reset drops")]
        acqcase.require(len(drops) >= 2, f"{len(drops)} resets cut master bursts, expected both")
        lost = {entry["segment"] for entry in log if entry["resp"] == "LOST"}
        acqcase.require(lost == {0, 1}, f"accesses lost in reset periods {sorted(lost)}, expected 0 and 1")
        summary = []
        for number, end in ((0, RESET_0), (1, RESET_1)):
            segment = expected.segments[number]
            blanked = int(segment.samples.blank[0, end - 40:end].sum())
            acqcase.require(blanked == 40, f"period {number}: input 0 has {blanked} of its last 40 samples "
                                           "blanked, so the blanker was not busy at the reset")
            freqs = segment.traces[1].notch_freqs
            acqcase.require(all(int(f[end - 1]) != 0 for f in freqs),
                            f"period {number}: a notch section of input 1 still reads 0 at the reset")
            reads = [e for e in log if e["segment"] == number and e["command"] in ("RV", "R") and e["resp"] == "OKAY"]
            status = [e["data"] for e in reads if e["addr"] == acqcase.window(regs.ACQ_STATUS)]
            stage = (status[-1] >> regs.ASTAT_STAGE_LSB) & 7 if status else 0
            wanted = defs.ACQ_STAGE_SEARCH if number == 0 else defs.ACQ_STAGE_SNAPSHOT
            acqcase.require(stage == wanted, f"period {number}: acquisition stage {stage} at the reset, "
                                             f"expected {wanted}")
            monitor = [e["data"] for e in reads if e["addr"] == regs.CODELESS_WINDOW + regs.MON_STATUS]
            acqcase.require(monitor and monitor[-1] & 1, f"period {number}: no monitor run at the reset")
            records = lib.monitor_records(directory, check["ring_base"], check["ring_size"], segment=number)
            acqcase.require(len(records) >= 3, f"period {number}: {len(records)} monitor records before the reset")
            summary.append(f"period {number}: {len(records)} monitor records")
        found = acqcase.case_records(directory, segment=2)
        acqcase.require(len(found) == 1, f"{len(found)} acquisition records in the last period, expected 1")
        for number in (0, 1):
            early = acqcase.case_records(directory, segment=number)
            acqcase.require(not early, f"period {number} has {len(early)} acquisition records, expected none")
        fields = found[0][0]
        releases = [line.split() for line in open(Path(directory) / "host_log.txt") if line.startswith("RELEASE")]
        acqcase.require(len(releases) == 2 and int(releases[1][2], 16) == 8 * OFFSET_2,
                        f"releases at front-end cycles {[int(r[2], 16) for r in releases]}, expected the second "
                        f"at {8 * OFFSET_2}")
        lag = acq_satellite().lag_at(fields["stamp"] + OFFSET_2, acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request after the second reset")
        return "every unit busy at both resets; " + ", ".join(summary) + "; the last search found the satellite"
    return acqcase.run_check(lib, run)
