"""A strong signal of a two-chip code at N = 4,096, whose line spectrum gives the largest products."""

import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tb"))
import acqcase  # noqa: E402
from acqcase import AcqSatellite, acq, defs, regs  # noqa: E402
from tbcase import e5b_code  # noqa: E402

LOG2N = 12
SIZE = 1 << LOG2N
SEGMENTS = 2
CODE = e5b_code(0x0001, 0x3FFF)
# CODE_LEN of 1 acts as 2, and the two chips span the N/2 points of the replica
CODE_RATE = 1 << 20
POINTS_PER_CHIP = SIZE // 4
DOPPLER_HZ = 4000.0
AMPLITUDE = 3.0
# The correlation of a square wave has the same magnitude half a period from the peak, so the zone
# leaves only the lags near that point, and the threshold of 0.5 keeps the ratio test 3 dB from its edge.
ZONE = SIZE // 4 - 24
THRESHOLD = 1 << 11
# On the flat peak the noise moves the largest lag by a few lags
LAG_SPREAD = 24
PUSH = 300
STAMP = PUSH + 3


def words():
    return acqcase.request_words(log2n=LOG2N, segments=SEGMENTS, quant=1, code_len=1, code=CODE, code_rate=CODE_RATE,
                                 fine_start=acqcase.cell_of(DOPPLER_HZ, SIZE, acqcase.RATE_ONE), zone=ZONE,
                                 threshold=THRESHOLD)


def two_chips():
    chips = acq.code_bits(acq.Request(words()), None)
    if len(chips) != 2 or chips[0] == chips[1]:
        raise SystemExit("top_acq_two_chips: the code needs two different chips")
    return chips


def satellite():
    return AcqSatellite(0, None, 2, 1 / POINTS_PER_CHIP, STAMP + 700, DOPPLER_HZ, amplitude=AMPLITUDE,
                        data_chips=two_chips())


SAMPLES = STAMP + acqcase.bound_samples(words()) + 600


def build(case):
    case.params["stop_after_host"] = 1
    case.params["acq_flat_peak"] = [0]
    case.noise(SAMPLES + 64)
    satellite().render(case)
    host = acqcase.setup(case)
    request = words()
    host.stage(request)
    case.wait(PUSH)
    host.push()
    acqcase.await_record(case, STAMP + acqcase.bound_samples(request) + 100)
    host.read(regs.ACQ_DONE_COUNT, 1)

    case.check("host_log")
    case.check("case", module="top_acq_two_chips", function="check_peaks")
    case.check("model")


def check_peaks(directory, check, lib):
    def run():
        records = acqcase.case_records(directory)
        acqcase.require(len(records) == 1, f"{len(records)} records, expected 1")
        fields, _, _ = records[0]
        acqcase.require(fields["status"] == defs.ACQ_FOUND, f"status {fields['status']}, expected found")
        acqcase.require(fields["fine index"] == 0 and fields["coarse shift"] == 0,
                        f"cell ({fields['fine index']}, {fields['coarse shift']}), expected (0, 0)")
        half_period = SIZE // 4
        truth = satellite().lag_at(fields["stamp"], acqcase.RATE_ONE) % half_period
        distance = abs((fields["lag"] - truth + half_period / 2) % half_period - half_period / 2)
        acqcase.require(distance <= LAG_SPREAD, f"lag {fields['lag']} is {distance:.1f} lags from a chip edge of "
                                                f"the signal")
        result = acqcase.model_replay(directory).pushed[0].result
        shift = fields["value shift"]
        figures = []
        for name, model in (("peak", result.peak), ("second", result.second)):
            seen = fields[name] << shift
            acqcase.require(model > 0 and seen > 0, f"{name} {seen}, model {model:.6g}")
            error = acqcase.db(seen / model)
            acqcase.require(abs(error) <= 0.5, f"{name} {seen} is {error:+.2f} dB from the model's {model:.6g}")
            figures.append(f"{name} {error:+.3f} dB")
        return f"lag {fields['lag']}, value shift {shift}, " + ", ".join(figures) + " from the model"
    return acqcase.run_check(lib, run)
