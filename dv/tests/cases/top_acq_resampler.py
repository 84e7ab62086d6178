"""BOC(1,1) on a conditioned input, resampled at 0.75 points per sample and summed over three segments."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, acq, defs, np, regs  # noqa: E402
from jndmodel.cond import CondSetting, FeInput, condition  # noqa: E402
from tbcase import e5b_code  # noqa: E402

LOG2N = 12
SIZE = 1 << LOG2N
RATE = 3 << 29
CODE = e5b_code(0x0BAD, 0x1F2E)
CODE_LEN = 1023
POINTS_PER_PERIOD = SIZE // 2
CHIPS_PER_SAMPLE = CODE_LEN / POINTS_PER_PERIOD * RATE / acqcase.RATE_ONE
NCO_HZ = 20000.0
DOPPLER_HZ = 23000.0
CELL_HZ = DOPPLER_HZ - NCO_HZ
COND_CTRL = 1 | (1 << 1) | (9 << 4) | (10 << 8)
NCO_RATE = int(round(NCO_HZ / acqcase.SAMPLE_RATE * (1 << 32)))
PUSH = 300
# Epoch offsets tried, in samples, and the stamps a push answered near PUSH can give
OFFSETS = [0.0, 0.25, 0.5, 0.75, 1.0]
STAMPS = range(PUSH + 1, PUSH + 6)


def satellite(offset):
    sat = AcqSatellite(2, CODE, CODE_LEN, CHIPS_PER_SAMPLE, PUSH + 700 + offset, DOPPLER_HZ, amplitude=0.6)
    sat.render = lambda case, sat=sat: case.add_signal(
        sat.fe_input, sat.chips(sat.data_code, None), sat.rate, sat.epoch_sample, sat.doppler, sat.amplitude,
        sat.phase, boc=True)
    return sat


def words():
    bin_word = 1 << (32 - LOG2N)
    return acqcase.request_words(log2n=LOG2N, segments=3, quant=2, input=2, boc=True, rate=RATE, code_len=CODE_LEN,
                                 code=CODE, fine_start=acqcase.cell_of(CELL_HZ, SIZE, RATE), fine_step=bin_word,
                                 fine_count=2, coarse_first=0, coarse_step=2, coarse_count=2, zone=6,
                                 threshold=2 << 12)


# The run stops with the host program, so the stimulus only has to outlast the specification's bound
SAMPLES = PUSH + 3 + acqcase.bound_samples(words()) + 600


def worst_lag_margin(case):
    """Smallest margin of the peak lag over the stamps the push may give, from the model."""
    entry = case.fe[2]
    fe = FeInput(np.full(len(entry["i"]), ord("N"), dtype=np.uint8), entry["i"], entry["q"])
    cond_i, cond_q, _ = condition(fe, [CondSetting(0), CondSetting(4, COND_CTRL, NCO_RATE)], SAMPLES)
    delay = defs.FE_DELAY
    cond_i = np.concatenate([np.zeros(delay, np.int64), cond_i])
    cond_q = np.concatenate([np.zeros(delay, np.int64), cond_q])
    request = acq.Request(words())
    values = acq.replica(request, [0] * defs.MCODE_DEPTH)
    worst = np.inf
    for stamp in STAMPS:
        points = acq.resample(cond_i, cond_q, stamp, RATE, request.quant_shift, request.points)
        power = acq.exact_surface(points[0], points[1], values, request, cells=request.cells[:1])
        row = np.sort(power[0])[::-1]
        worst = min(worst, 10 * np.log10(row[0] / row[1]))
    return worst


def render(case):
    """Chooses the epoch offset whose peak lag is clearest for every stamp, then renders it."""
    best = None
    for offset in OFFSETS + [None]:
        case.rng = np.random.default_rng(case.seed)
        case.noise(SAMPLES + 64)
        satellite(offset if offset is not None else best[0]).render(case)
        if offset is None:
            return best[0]
        margin = worst_lag_margin(case)
        if best is None or margin > best[1]:
            best = (offset, margin)


def build(case):
    case.params["stop_after_host"] = 1
    offset = render(case)
    case.w(case.cond_reg(2, case.reg.COND_CTRL), COND_CTRL)
    case.w(case.cond_reg(2, case.reg.COND_NCO_RATE), NCO_RATE)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    acqcase.await_record(case, PUSH + 3 + acqcase.bound_samples(request) + 100)
    host.read(regs.ACQ_DONE_COUNT, 1)

    case.check("host_log")
    case.check("case", module="top_acq_resampler", function="check_found", offset=offset)
    case.check("model")


def check_found(directory, check, lib):
    def run():
        fields, _, _ = acqcase.case_records(directory)[0]
        lag = satellite(check["offset"]).lag_at(fields["stamp"], RATE)
        acqcase.expect_found(fields, 0, 0, round(lag), lag_tolerance=1, what="request 0")
        return f"found at lag {fields['lag']} (the epoch {lag:.2f} points after the stamp)"
    return acqcase.run_check(lib, run)
