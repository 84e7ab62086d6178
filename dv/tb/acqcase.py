"""Acquisition requests, handoff constants and record checks for the top-level acquisition cases."""

import json
import math
import os
import sys
from pathlib import Path

import numpy as np

REPO = Path(__file__).resolve().parents[2]
if str(REPO / "dv" / "model") not in sys.path:
    sys.path.insert(0, str(REPO / "dv" / "model"))

from jndmodel import acq, defs, regs  # noqa: E402
from jndmodel.acqrun import RECORD_SLACK_CYCLES  # noqa: E402
from jndmodel.meas import read_bursts  # noqa: E402
from jndmodel.top import acq_records, read_host_log  # noqa: E402

SAMPLE_RATE = 450e6 / 8
RATE_ONE = 1 << 31
TIME_ONE = 1 << 24
ACQ_RING_BASE = 0x0004_0000
ACQ_RING_SIZE = 0x0000_1000


def window(offset):
    return regs.ACQ_WINDOW + offset


def rate_word(points_per_sample):
    return int(round(points_per_sample * RATE_ONE))


def request_words(log2n=12, segments=1, input=0, quant=0, boc=False, memory=False, rate=RATE_ONE, code_len=1023,
                  code=None, a_short=0, code_rate=None, fine_start=0, fine_step=0, fine_count=1, coarse_first=0,
                  coarse_step=1, coarse_count=1, threshold=2 << 12, zone=8, ho_channel=0, ho_en=False, template=0,
                  margin=0, spp=None, offset=0, period=0, period_k=0, inv_period=0, code_base=0, code_k=0):
    """Staging register values of one request, by offset.

    code is (taps_a, init_a, taps_b, init_b, n_a, n_b), or for a memory code its BASE word in taps_a.
    code_rate defaults to one primary period over N/2 points, and spp to the inverse of the rate.
    """
    size = 1 << log2n
    code = code or (0, 0, 0, 0, 0, 0)
    if code_rate is None:
        code_rate = int(round(code_len / (size // 2) * (1 << 30)))
    if spp is None:
        spp = int(round((1 << 55) / rate))
    cfg = ((input << defs.ACFG_INPUT_LSB) | (quant << defs.ACFG_QUANT_LSB) | (log2n << defs.ACFG_LOG2N_LSB)
           | (segments << defs.ACFG_SEGMENTS_LSB) | (int(boc) << defs.ACFG_BOC) | (int(memory) << defs.ACFG_MEM))
    taps_a, init_a, taps_b, init_b, n_a, n_b = code
    return {
        regs.ACQ_CFG: cfg,
        regs.ACQ_RATE: rate,
        regs.ACQ_CODE_LEN: code_len,
        regs.ACQ_A_TAPS: taps_a,
        regs.ACQ_B_TAPS: taps_b,
        regs.ACQ_A_INIT: init_a,
        regs.ACQ_B_INIT: init_b,
        regs.ACQ_CODE_GEN: n_a | (n_b << 8) | (a_short << 16),
        regs.ACQ_CODE_RATE: code_rate,
        regs.ACQ_FINE_START: fine_start & 0xFFFFFFFF,
        regs.ACQ_FINE_STEP: fine_step & 0xFFFFFFFF,
        regs.ACQ_COARSE: (coarse_first & 0xFFFF) | ((coarse_step & 0xFFFF) << 16),
        regs.ACQ_CELLS: fine_count | (coarse_count << 16),
        regs.ACQ_PEAK: threshold | (zone << 16),
        regs.ACQ_HO_CTRL: ho_channel | (int(ho_en) << defs.AHO_EN) | (template << defs.AHO_TEMPLATE_LSB),
        regs.ACQ_HO_MARGIN: margin,
        regs.ACQ_HO_SPP: spp,
        regs.ACQ_HO_OFFSET: offset & 0xFFFFFFFF,
        regs.ACQ_HO_PERIOD_LO: period & 0xFFFFFFFF,
        regs.ACQ_HO_PERIOD_HI: period >> 32,
        regs.ACQ_HO_PERIOD_K: period_k & 0xFFFFFFFF,
        regs.ACQ_HO_INV_PERIOD: inv_period,
        regs.ACQ_HO_CODE_BASE: code_base,
        regs.ACQ_HO_CODE_K: code_k & 0xFFFFFFFF,
    }


def handoff_constants(code_len, chips_per_sample, rate, carrier_hz=None):
    """ACQ_HO_* values for a code of code_len chips at chips_per_sample, with the snapshot rate `rate`.

    carrier_hz gives the code Doppler (the chip rate follows the carrier), None a signal without it.
    The epoch offset puts the estimate in the middle of a point's samples.
    """
    period_samples = code_len / chips_per_sample
    samples_per_point = RATE_ONE / rate
    code_k = chips_per_sample * SAMPLE_RATE / carrier_hz if carrier_hz else 0.0
    return dict(
        spp=int(round(samples_per_point * TIME_ONE)),
        offset=int(round((samples_per_point - 1) / 2 * TIME_ONE)),
        period=int(round(period_samples * TIME_ONE)),
        inv_period=int((1 << 42) // period_samples),
        code_base=int(round(chips_per_sample * (1 << 30))),
        code_k=int(round(code_k * (1 << 36))),
        # change of the period, in samples, per cycle per sample of carrier rate, times 2^16
        period_k=int(round(-period_samples * code_k / chips_per_sample * (1 << 16))),
    )


def cell_of(doppler_hz, size, rate):
    """Doppler in cycles per point times 2^32 for a signal at doppler_hz and a snapshot at `rate`."""
    points_per_second = SAMPLE_RATE * rate / RATE_ONE
    return int(round(doppler_hz / points_per_second * (1 << 32)))


class AcqHost:
    """Host accesses to the acquisition window."""

    def __init__(self, case):
        self.case = case

    def stage(self, words):
        for offset in sorted(words):
            self.case.w(window(offset), words[offset])

    def push(self, refused=False):
        (self.case.we if refused else self.case.w)(window(regs.ACQ_PUSH), 1)

    def push_either(self):
        self.case.wv(window(regs.ACQ_PUSH), 1)

    def ctrl(self, abort=False, flush=False, clear=False):
        value = (int(abort) << regs.ACTRL_ABORT) | (int(flush) << regs.ACTRL_FLUSH) | (int(clear) << regs.ACTRL_CACHE_CLEAR)
        self.case.w(window(regs.ACQ_CTRL), value)

    def template(self, index, words):
        self.case.w(window(regs.ACQ_TPL_ADDR), defs.ACQ_TPL_WORDS * index)
        for word in words[:defs.ACQ_TPL_WORDS]:
            self.case.w(window(regs.ACQ_TPL_DATA), word)

    def read(self, offset, expected=None, mask=0xFFFFFFFF):
        if expected is None:
            self.case.rv(window(offset))
        else:
            self.case.r(window(offset), expected, mask)

    def ring(self, base=ACQ_RING_BASE, size=ACQ_RING_SIZE):
        self.case.queue(defs.Q_ACQ, base, size)


# Checks run after the simulation, from the logs
def case_records(directory, base=ACQ_RING_BASE, size=ACQ_RING_SIZE, segment=0):
    """Acquisition records of one reset segment in ring order: (fields, words, cycle of the last B response)."""
    directory = str(directory)
    times = os.path.join(directory, "axi_times.txt")
    bursts = read_bursts(os.path.join(directory, "axi_writes.txt"), times)
    timing = [line.split() for line in open(times) if line.strip() and not line.startswith("#")]
    for burst, row in zip(bursts, timing):
        burst.aw_cycle, burst.b_cycle = int(row[3]), int(row[5])
    segments = read_host_log(os.path.join(directory, "host_log.txt"))
    from jndmodel.top import HostState
    host = HostState()
    for access in segments[segment].accesses:
        host.apply(access)
    queue = host.queues[defs.Q_ACQ]
    records, cycles = acq_records(queue, [b for b in bursts if b.segment == segment])
    out = []
    for offset, words in records:
        burst = cycles.get(offset)
        out.append((acq.unpack_record(words), words, burst.aw_cycle if burst else None))
    return out


def host_accesses(directory, segment=0):
    return read_host_log(os.path.join(str(directory), "host_log.txt"))[segment].accesses


class CheckFailure(Exception):
    pass


def require(condition, text):
    if not condition:
        raise CheckFailure(text)


def record_by_seq(records, seq):
    for fields, words, cycle in records:
        if fields["sequence"] == seq:
            return fields, words, cycle
    raise CheckFailure(f"no record with sequence number {seq}")


def print_figure(name, value, text):
    print(f"FIGURE {name} {value} ({text})")


def load_json(directory, name):
    return json.loads((Path(directory) / name).read_text())


def expect_found(fields, fine_index, shift, lag, lag_tolerance=0, what="request", status=None):
    """A found record (or one with `status`) at the cell and lag that the stimulus puts the satellite in."""
    status = defs.ACQ_FOUND if status is None else status
    require(fields["status"] == status, f"{what}: status {fields['status']}, expected {status}")
    require(fields["fine index"] == fine_index and fields["coarse shift"] == shift,
            f"{what}: cell ({fields['fine index']}, {fields['coarse shift']}), the satellite is in ({fine_index}, {shift})")
    distance = abs(fields["lag"] - lag)
    require(distance <= lag_tolerance, f"{what}: lag {fields['lag']}, the satellite's code epoch is at {lag}")


def truth_lag(epoch_sample, stamp, period_samples, rate):
    """Lag (in points) of the first code epoch at or after the stamp, for a signal whose epochs fall on
    epoch_sample + k * period_samples (processed samples)."""
    delay = (epoch_sample - stamp) % period_samples
    return int(round(delay * rate / RATE_ONE))


def db(value):
    return 10 * math.log10(value)


__all__ = ["AcqHost", "request_words", "handoff_constants", "cell_of", "case_records", "record_by_seq", "require",
           "CheckFailure", "expect_found", "truth_lag", "print_figure", "rate_word", "np", "acq", "defs", "regs"]


class AcqSatellite:
    """A satellite for the acquisition cases: data code on I, optional pilot code on Q.

    Chip 0 of an epoch is processed on epoch_sample (and every code_len / rate samples from it), the
    carrier has doppler_hz and the code runs faster by doppler_hz * code_doppler of its rate.
    """

    def __init__(self, fe_input, data_code, code_len, chips_per_sample, epoch_sample, doppler_hz, amplitude=0.5,
                 phase=0.0, pilot_code=None, data_secondary=None, pilot_secondary=None, code_doppler=0.0,
                 data_chips=None, pilot_chips=None):
        self.fe_input = fe_input
        self.data_code = data_code
        self.pilot_code = pilot_code
        self.code_len = code_len
        self.rate = chips_per_sample
        self.epoch_sample = epoch_sample
        self.doppler = doppler_hz
        self.amplitude = amplitude
        self.phase = phase
        self.data_secondary = data_secondary
        self.pilot_secondary = pilot_secondary
        self.code_doppler = code_doppler
        self.data_chips = data_chips
        self.pilot_chips = pilot_chips

    @property
    def chips_per_sample(self):
        return self.rate * (1.0 + self.doppler * self.code_doppler)

    @property
    def period(self):
        return self.code_len / self.chips_per_sample

    def chips(self, code, given):
        if given is not None:
            return np.asarray(given, dtype=np.uint8)
        if code is None:
            return None
        from tbcase import gold_code
        taps_a, init_a, taps_b, init_b, n_a, _ = code
        return gold_code(taps_a, init_a, taps_b, init_b, n_a, self.code_len)

    def render(self, case):
        data = self.chips(self.data_code, self.data_chips)
        pilot = self.chips(self.pilot_code, self.pilot_chips)
        signs = None
        if self.data_secondary is not None:
            chips = np.asarray(self.data_secondary)
            signs = lambda epoch: 1.0 - 2.0 * chips[epoch % len(chips)]  # noqa: E731
        pilot_signs = None
        if self.pilot_secondary is not None:
            pilot_chips = np.asarray(self.pilot_secondary)
            pilot_signs = lambda epoch: 1.0 - 2.0 * pilot_chips[epoch % len(pilot_chips)]  # noqa: E731
        case.add_signal(self.fe_input, data, self.rate, self.epoch_sample, self.doppler, self.amplitude, self.phase,
                        quadrature_chips=pilot, epoch_signs=signs, quadrature_signs=pilot_signs,
                        code_doppler=self.code_doppler)

    def position(self, sample):
        """Code position in chips since chip 0 of epoch 0 at a processed sample."""
        return (sample - self.epoch_sample) * self.chips_per_sample

    def carrier_phase(self, sample):
        """Carrier phase in cycles at a processed sample."""
        return self.doppler * sample / SAMPLE_RATE + self.phase / (2 * math.pi)

    def lag_at(self, stamp, rate):
        """Point lag of the first code epoch at or after the stamp, for a snapshot at `rate`."""
        position = self.position(stamp) % self.code_len
        delay = (self.code_len - position) % self.code_len / self.chips_per_sample
        return delay * rate / RATE_ONE

    def phase_for(self, sample, cycles):
        """Phase parameter that puts the carrier at `cycles` on a processed sample."""
        return 2 * math.pi * (cycles - self.doppler * sample / SAMPLE_RATE)


def bound_samples(words):
    """Samples from the stamp to the end of a request's search, by the specification's bound."""
    request = acq.Request(words)
    return request.snapshot_samples() + -(-request.search_bound_cycles() // 8) + 2


def setup(case, ring=True, interrupts=True):
    """Acquisition ring on queue 2 and the ACQ interrupt enabled."""
    host = AcqHost(case)
    if ring:
        host.ring()
    if interrupts:
        case.w(case.reg.REG_INT_ENABLE, 1 << case.reg.INT_ACQ)
    return host


def poll(case, addr, expected, mask, limit):
    """Reads addr until its value under mask is `expected`, and fails the run at sample `limit`.

    The reads are logged as RP lines, which the model does not judge.
    """
    case.host.append(f"POLL {addr:04x} {expected & 0xFFFFFFFF:08x} {mask & 0xFFFFFFFF:08x} {int(limit)}")


def await_record(case, limit):
    """Waits for the acquisition interrupt (a record in memory) and clears it."""
    case.wait_irq(case.reg.INT_ACQ, limit)
    case.w(case.reg.REG_INT_STATUS, 1 << case.reg.INT_ACQ)


def run_check(lib, function, *arguments):
    """Runs a case check, turning its failures into the checker's own."""
    try:
        return function(*arguments)
    except CheckFailure as failure:
        raise lib.Failure(str(failure))


def search_cycles(fields, written, words):
    """Cycles from the end of a request's snapshot to its record's first write, and the specification's bound."""
    request = acq.Request(words)
    last = fields["stamp"] + request.snapshot_samples() - 1
    return written - 8 * (last + 1), request.search_bound_cycles()


def model_replay(directory, segment=0):
    """The model's acquisition replay of a finished case (the same one that the model check runs)."""
    from jndmodel.top import replay
    directory = str(directory)
    times = os.path.join(directory, "axi_times.txt")
    bursts = read_bursts(os.path.join(directory, "axi_writes.txt"), times)
    expected = replay(directory, bursts=bursts)
    run = expected.segments[segment].acq
    require(run is not None, "the model found no acquisition request")
    return run


def code_fields(code_def):
    """Request code tuple and A_SHORT of a jndmodel CodeDef."""
    return (code_def.a_taps, code_def.a_init, code_def.b_taps, code_def.b_init, code_def.a_stages,
            code_def.b_stages), code_def.a_short
