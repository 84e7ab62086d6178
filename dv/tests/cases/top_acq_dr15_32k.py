"""L5-I with its 10-chip secondary code at N = 32,768, the snapshot starting halfway through chip 5 (DR-15)."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, acq, defs, np, regs  # noqa: E402
from jndmodel import codes  # noqa: E402

LOG2N = 15
SIZE = 1 << LOG2N
CODE = codes.l5_like(0x0155)
CODE_LEN = CODE.code_len
PERIOD = SIZE // 2
CHIPS_PER_SAMPLE = CODE_LEN / PERIOD
CARRIER_HZ = 1176.45e6
CELL_HZ = -2500.0
DOPPLER_HZ = CELL_HZ + 150.0
PUSH = 300
# The stamp lands one to three samples after the push's answer, which comes a sample after the wait
STAMP = PUSH + 3
SECONDARY_CHIP = 5
CHANNEL = 3
MARGIN = 90000


def satellite():
    epoch = STAMP - (SECONDARY_CHIP + 0.5) * PERIOD
    return AcqSatellite(0, None, CODE_LEN, CHIPS_PER_SAMPLE, epoch, DOPPLER_HZ, amplitude=0.25,
                        data_chips=codes.lfsr_code(CODE), data_secondary=codes.NH10, code_doppler=1.0 / CARRIER_HZ)


def words():
    code, a_short = acqcase.code_fields(CODE)
    constants = acqcase.handoff_constants(CODE_LEN, CHIPS_PER_SAMPLE, acqcase.RATE_ONE, CARRIER_HZ)
    return acqcase.request_words(
        log2n=LOG2N, segments=1, quant=1, code_len=CODE_LEN, code=code, a_short=a_short,
        fine_start=acqcase.cell_of(CELL_HZ, SIZE, acqcase.RATE_ONE), coarse_first=-1, coarse_step=1, coarse_count=3,
        zone=8, threshold=2 << 12, ho_channel=CHANNEL, ho_en=True, template=0, margin=MARGIN, **constants)


SAMPLES = STAMP + acqcase.bound_samples(words()) + 600


def build(case):
    case.params["stop_after_host"] = 1
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    code, a_short = acqcase.code_fields(CODE)
    template = case.channel_words(CODE_LEN, code, code, a_short=a_short | (a_short << 16))[:16]
    host.template(0, template)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    acqcase.await_record(case, STAMP + acqcase.bound_samples(request) + 100)
    case.r(case.channel_reg(CHANNEL, defs.CTX_STATE), 1 | (1 << 8), 0xFF1F)
    host.read(regs.ACQ_DONE_COUNT, 1)
    # the load wrote the handed rates, start and template words into the shadow, which the model judges
    for word in range(defs.CTX_RESTART_LAST + 1):
        case.rv(case.channel_reg(CHANNEL, word))

    case.check("host_log")
    case.check("case", module="top_acq_dr15_32k", function="check_dr15")
    case.check("case", module="top_acq_dr15_32k", function="check_search_cycles")
    case.check("model")


def check_dr15(directory, check, lib):
    """Found at the true Doppler and lag, where one-period segments over the same points are not."""
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 1, f"{len(records)} records, expected 1")
        fields, _, _ = records[0]
        sat = satellite()
        lag = sat.lag_at(fields["stamp"], acqcase.RATE_ONE)
        acqcase.expect_found(fields, 0, 0, round(lag), what="request 0")
        position = sat.position(fields["stamp"]) / CODE_LEN
        chip = int(np.floor(position)) % len(codes.NH10)
        acqcase.require(chip == SECONDARY_CHIP and abs(position % 1 - 0.5) < 0.01,
                        f"the snapshot starts at secondary chip {chip}, {position % 1:.3f} through it")

        # The same points searched with one-period segments miss the true cell
        pushed = acqcase.model_replay(directory).pushed[0]
        point_i, point_q = pushed.points
        snapshot = point_i + 1j * point_q
        request = pushed.request
        cells = [acq.Cell(acq.signed(fine, 32) / 2 ** 32, 0) for _, fine, _ in request.cells]
        shifts = [shift / SIZE for _, _, shift in request.cells]
        cells = [acq.Cell(cell.fine + shift, 0) for cell, shift in zip(cells, shifts)]
        replica = acq.replica(request, [0] * defs.MCODE_DEPTH)
        two = acq.surface(snapshot, replica, SIZE, cells, 1)
        one = acq.surface(snapshot, replica, PERIOD, cells, 2, two_period=False)
        best_two = int(np.argmax(two.max(axis=1)))
        best_one = int(np.argmax(one.max(axis=1)))
        true_cell = 1
        acqcase.require(best_two == true_cell, f"two-period floating-point search picks cell {best_two}")
        acqcase.require(best_one != true_cell, "one-period segments would also find the true cell, so the case "
                                               "does not show the reversal")
        loss = 10 * np.log10(one[true_cell].max() / two[true_cell].max())

        # The handoff starts within a fraction of a chip and of a bin
        ho = pushed.expected.handoff
        acqcase.require(ho is not None, "the model made no handoff")
        doppler = acq.signed(ho.carr_rate, 48) / 2 ** 48 * acqcase.SAMPLE_RATE
        acqcase.require(abs(doppler - DOPPLER_HZ) < 300, f"handoff at {doppler:.1f} Hz, the satellite at {DOPPLER_HZ}")
        start_chip = ho.start_frac / 2 ** 32
        truth = sat.position(ho.start_sample) % CODE_LEN
        error = (start_chip - truth + CODE_LEN / 2) % CODE_LEN - CODE_LEN / 2
        # the lag is known to half a point, and a point is 0.62 chip here
        tolerance = 0.5 * CHIPS_PER_SAMPLE + 0.02
        acqcase.require(abs(error) < tolerance, f"handoff code phase {start_chip:.4f}, the signal at {truth:.4f}")
        return (f"found at lag {fields['lag']}; one-period segments pick cell {best_one} and lose "
                f"{-loss:.1f} dB in the true cell; handoff {doppler - DOPPLER_HZ:+.1f} Hz and {error:+.4f} chip off")
    return acqcase.run_check(lib, run)


def check_search_cycles(directory, check, lib):
    """Cycles from the end of the snapshot to the record's first write on the master port."""
    def run():
        fields, _, written = acqcase.case_records(directory)[0]
        request = acq.Request(words())
        last = fields["stamp"] + request.snapshot_samples() - 1
        cycles = written - 8 * (last + 1)
        fine, coarse = request.fine_counts
        bound = request.search_bound_cycles()
        acqcase.print_figure("acq_search_cycles", cycles, f"N = {SIZE}, {fine * coarse} cells, "
                             f"{request.segments} segment, snapshot end to the record's write, bound {bound}")
        acqcase.require(cycles <= bound + 200, f"search took {cycles} cycles, the bound is {bound}")
        return f"{cycles} cycles from the snapshot's end to the record"
    return acqcase.run_check(lib, run)
