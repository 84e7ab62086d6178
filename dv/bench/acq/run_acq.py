#!/usr/bin/env python3
"""Acquisition unit bench: builds a scenario (samples, memory-code image and a
register script), runs tb_acq through tools/sim.sh and checks the log against
acq_ref.py, which follows the interface specification and numpy.fft."""

import argparse
import math
import os
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)
import acq_ref  # noqa: E402
from acq_ref import Request  # noqa: E402

OFFSETS = {name: 4 * index for index, name in enumerate(Request.NAMES)}
PUSH = 0x60
CTRL = 0x64
TPL_ADDR = 0x68
TPL_DATA = 0x6C
STATUS = 0x70
NEXT_SEQ = 0x74
DONE_COUNT = 0x78
REFUSED_COUNT = 0x7C
TRANSFORM_COUNT = 0x80
CACHE = 0x84
TOLERANCE_DB = 0.5

FOUND, NOT_FOUND, TARGET_BUSY, REFUSED, ABORTED, INVALID = range(6)

# Register A and B of a 1,023-chip Gold code (the GPS C/A polynomials)
GOLD_A = 0x009                   # x^10 + x^3 + 1
GOLD_B = 0x34D                   # x^10 + x^9 + x^8 + x^6 + x^3 + x^2 + 1
GOLD_GEN = 10 | (10 << 8)

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL: " + message)
    return condition


def db(a, b):
    return 10 * math.log10(max(a, 1e-9) / max(b, 1e-9))


class Scenario:
    def __init__(self, name, log2n_max, seed, samples):
        self.name = name
        self.log2n_max = log2n_max
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.samples_i = np.zeros((samples, 4), dtype=np.int64)
        self.samples_q = np.zeros((samples, 4), dtype=np.int64)
        self.blank = np.zeros((samples, 4), dtype=np.int64)
        self.mc_image = [int(v) for v in self.rng.integers(0, 1 << 63, 1024, dtype=np.int64)]
        self.templates = [[0] * 16 for _ in range(4)]
        self.max_cycles = 3_000_000
        self.mc_image_at_transform = {}
        for k in range(4):
            self.samples_i[:, k] = self.rng.integers(-6, 7, samples)
            self.samples_q[:, k] = self.rng.integers(-6, 7, samples)

    # Script
    def write(self, name_or_offset, value):
        offset = OFFSETS.get(name_or_offset, name_or_offset)
        self.lines.append("W %02x %08x" % (offset, value & 0xFFFFFFFF))

    def read(self, offset):
        self.lines.append("R %02x" % offset)

    def push(self, request):
        for name in Request.NAMES:
            self.write(name, request[name])
        self.write(PUSH, 0)

    def template(self, index, words):
        self.templates[index] = list(words)
        self.write(TPL_ADDR, 16 * index)
        for word in words:
            self.write(TPL_DATA, word)

    def add(self, text):
        self.lines.append(text)

    # Signal on one input
    def signal(self, input_index, chips, chip_rate, doppler, amplitude, noise, start_chip=0.0,
               phase=0.0, first=0, last=None):
        last = self.samples_i.shape[0] if last is None else last
        n = np.arange(first, last)
        position = start_chip + chip_rate * (n - first)
        chip = chips[np.floor(position).astype(np.int64) % chips.size]
        value = (1 - 2 * chip) * amplitude * np.exp(1j * (2 * np.pi * doppler * (n - first) + phase))
        value = value + noise * (self.rng.standard_normal(n.size) + 1j * self.rng.standard_normal(n.size))
        self.samples_i[first:last, input_index] = np.clip(np.round(value.real), -32, 31)
        self.samples_q[first:last, input_index] = np.clip(np.round(value.imag), -32, 31)

    def files(self, work):
        os.makedirs(work, exist_ok=True)
        with open(os.path.join(work, "script.txt"), "w") as handle:
            handle.write("\n".join(self.lines + ["END"]) + "\n")
        with open(os.path.join(work, "samples.txt"), "w") as handle:
            for row in range(self.samples_i.shape[0]):
                value = 0
                for k in range(4):
                    field = ((int(self.samples_i[row, k]) & 63) | ((int(self.samples_q[row, k]) & 63) << 6)
                             | (int(self.blank[row, k]) << 12))
                    value |= field << (13 * k)
                handle.write("%013x\n" % value)
        with open(os.path.join(work, "mcode.txt"), "w") as handle:
            for word in self.mc_image:
                handle.write("%016x\n" % word)


def run(scenario, work, seed, two_state=None):
    scenario.files(work)
    rtl = os.environ.get("RTL_DIR", os.path.join(ROOT, "rtl"))
    if not os.path.isabs(rtl):
        rtl = os.path.join(ROOT, rtl)
    sources = ["+incdir+" + os.path.join(rtl, "include"),
               "-F", os.path.join(rtl, "jnd_lib.f"),
               "-F", os.path.join(rtl, "jnd_macros.f"),
               os.path.join(rtl, "engine", "jnd_engine_lo.v"),
               "-F", os.path.join(rtl, "jnd_acq.f"),
               os.path.join(rtl, "checkers", "jnd_ram_sp_chk.sv"),
               os.path.join(rtl, "checkers", "jnd_ram_1r1w_chk.sv"),
               os.path.join(rtl, "checkers", "jnd_lib_binds.sv"),
               os.path.join(rtl, "checkers", "jnd_acq_fft_chk.sv"),
               os.path.join(rtl, "checkers", "jnd_acq_chk.sv"),
               os.path.join(ROOT, "dv", "bench", "fft", "fft_binds.sv"),
               os.path.join(HERE, "acq_binds.sv"),
               os.path.join(HERE, "tb_acq.sv"),
               "+define+ACQ_LOG2N_MAX=%d" % scenario.log2n_max,
               "+define+ACQ_MAX_CYCLES=%d" % scenario.max_cycles,
               '+define+ACQ_SCRIPT="%s"' % os.path.join(work, "script.txt"),
               '+define+ACQ_SAMPLES="%s"' % os.path.join(work, "samples.txt"),
               '+define+ACQ_MCODE="%s"' % os.path.join(work, "mcode.txt"),
               '+define+ACQ_LOG="%s"' % os.path.join(work, "log.txt")]
    command = [os.path.join(ROOT, "tools", "sim.sh"), "--top", "tb_acq", "--seed", str(seed),
               "--build", os.path.join(work, "sim")]
    env = dict(os.environ)
    if two_state is not None:
        command += ["--two-state", str(two_state)]
        env["TWO_STATE_MODULE"] = "jnd_acq"
    started = time.time()
    result = subprocess.run(command + ["--"] + sources, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "sim.log"), "w") as handle:
        handle.write(result.stdout)
    print("simulation: exit %d after %.1f s" % (result.returncode, time.time() - started))
    output = result.stdout
    ok = check(result.returncode == 0 and "TEST PASSED" in output,
               "simulator exit %d or no pass line" % result.returncode)
    for line in output.splitlines():
        lowered = line.lower()
        if ("error" in lowered or "assert" in lowered or "fatal" in lowered) and "0 errors" not in lowered:
            check(False, "simulator: " + line.strip())
    if not ok:
        print(output[-3000:])
    return parse(os.path.join(work, "log.txt"))


def parse(path):
    log = {"access": [], "rec": [], "ho": [], "release": [], "mcw": [], "reset": [], "end": None}
    if not os.path.exists(path):
        check(False, "no log")
        return log
    with open(path) as handle:
        for line in handle:
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            if tag in ("W", "R"):
                log["access"].append({"write": tag == "W", "addr": int(fields[1], 16),
                                      "data": int(fields[2], 16), "err": int(fields[3]),
                                      "cycle": int(fields[4]), "sample": int(fields[5]),
                                      "latency": int(fields[6])})
            elif tag == "REC":
                words = [int(v, 16) for v in fields[2:6]]
                log["rec"].append({"cycle": int(fields[1]), "words": words})
            elif tag == "HO":
                log["ho"].append({"cycle": int(fields[1]), "ch": int(fields[2]),
                                  "words": [int(v, 16) for v in fields[3:27]]})
            elif tag == "RELEASE":
                log["release"].append({"cycle": int(fields[1]), "line": int(fields[2])})
            elif tag == "MCW":
                log["mcw"].append(int(fields[1]))
            elif tag == "RESET":
                log["reset"].append(int(fields[1]))
            elif tag == "END":
                log["end"] = [int(v) for v in fields[1:]]
            else:
                check(False, "unparsed log line: " + line.strip())
    check(log["end"] is not None, "the log has no end line")
    return log


def decode(record):
    w0, w1, w2, w3 = record["words"]
    return {"type": w0 & 0xFF, "status": (w0 >> 8) & 7, "ho_en": (w0 >> 12) & 1,
            "cached": (w0 >> 13) & 1, "input": (w0 >> 14) & 3, "seq": (w0 >> 16) & 0xFFFF,
            "channel": (w0 >> 32) & 63, "shift": (w0 >> 40) & 15, "log2n": (w0 >> 44) & 15,
            "fine": (w0 >> 48) & 255, "segments": (w0 >> 56) & 63,
            "reserved0": (w0 >> 11) & 1 | ((w0 >> 38) & 3) << 1 | ((w0 >> 62) & 3) << 3,
            "stamp": w1 & acq_ref.MASK48, "coarse": acq_ref.signed(w1 >> 48, 16),
            "peak": w2 & 0xFFFFFFFF, "second": w2 >> 32,
            "start": w3 & acq_ref.MASK48, "lag": (w3 >> 48) & 0x7FFF, "reserved3": w3 >> 63}


def push_answers(log):
    return [access for access in log["access"] if access["write"] and access["addr"] == PUSH]


def check_search_record(scenario, log, record, request, push, label, expect_cached,
                        handoff_result=None):
    """A full record against the model: fields, stamp bounds, peak and second
    within 0.5 dB at the same cell and lag, and the handoff words."""
    fields = decode(record)
    check(fields["type"] == 0x41, "%s: type %02x" % (label, fields["type"]))
    check(fields["reserved0"] == 0 and fields["reserved3"] == 0, "%s: reserved bits set" % label)
    check(fields["input"] == request.input, "%s: input %d" % (label, fields["input"]))
    check(fields["log2n"] == request.log2n and fields["segments"] == request.segments,
          "%s: size fields %d %d" % (label, fields["log2n"], fields["segments"]))
    check(fields["ho_en"] == request.ho_en and fields["channel"] == request.ho_channel,
          "%s: handoff fields" % label)
    check(fields["cached"] == expect_cached, "%s: cache bit %d, expected %d"
          % (label, fields["cached"], expect_cached))
    # The request started at most one sample after the push answer
    stamp = fields["stamp"]
    check(push["sample"] + 2 <= stamp <= push["sample"] + 3,
          "%s: stamp %d, push answered at sample %d" % (label, stamp, push["sample"]))
    release = log["release"][-1]["line"]
    inp = request.input
    points_i, points_q = acq_ref.resample(scenario.samples_i[release:, inp], scenario.samples_q[release:, inp],
                                          scenario.blank[release:, inp], stamp, request)
    v = acq_ref.replica(request, scenario.mc_image_at_transform.get(fields["seq"], scenario.mc_image))
    model = acq_ref.peaks(acq_ref.surfaces(points_i, points_q, request, v), request)
    shift = acq_ref.value_shift(int(model["peak"]))
    print("%s: model peak %.0f at lag %d cell (%d, %d), second %.0f; record peak %d<<%d lag %d fine %d coarse %d second %d"
          % (label, model["peak"], model["lag"], model["fine"], model["coarse"], model["second"],
             fields["peak"], fields["shift"], fields["lag"], fields["fine"], fields["coarse"], fields["second"]))
    check(fields["fine"] == model["fine"] and fields["coarse"] == model["shift"],
          "%s: cell (%d, %d), model (%d, %d)" % (label, fields["fine"], fields["coarse"], model["fine"],
                                               model["shift"]))
    check(fields["lag"] == model["lag"], "%s: lag %d, model %d" % (label, fields["lag"], model["lag"]))
    peak = fields["peak"] << fields["shift"]
    second = fields["second"] << fields["shift"]
    check(abs(db(peak, model["peak"])) <= TOLERANCE_DB,
          "%s: peak %d is %.2f dB from the model's %.1f" % (label, peak, db(peak, model["peak"]), model["peak"]))
    check(abs(db(second, model["second"])) <= TOLERANCE_DB,
          "%s: second peak %d is %.2f dB from the model's %.1f"
          % (label, second, db(second, model["second"]), model["second"]))
    check(abs(fields["shift"] - shift) <= 1, "%s: value shift %d, model %d" % (label, fields["shift"], shift))
    passed = acq_ref.found(peak, second, request.threshold)
    model_passed = acq_ref.found(model["peak"], model["second"], request.threshold)
    if passed != model_passed:
        print("%s: the threshold decision sits within the tolerance; the record's own values decide" % label)
    expected_status = NOT_FOUND
    if passed:
        expected_status = FOUND if not request.ho_en else [FOUND, TARGET_BUSY, REFUSED][handoff_result]
    check(fields["status"] == expected_status, "%s: status %d, expected %d" % (label, fields["status"],
                                                                             expected_status))
    result = None
    if passed and request.ho_en:
        result = acq_ref.handoff(request, stamp, fields["lag"], fields["coarse"], request.fine(fields["fine"]))
        check(fields["start"] == result["start"] & acq_ref.MASK48,
              "%s: start sample %d, model %d" % (label, fields["start"], result["start"]))
    else:
        check(fields["start"] == 0, "%s: start sample %d without a handoff" % (label, fields["start"]))
    return fields, result


# Scenarios ----------------------------------------------------------------------------------

def gold_chips():
    code = acq_ref.Code(a_taps=GOLD_A, b_taps=GOLD_B, a_init=0x3FF, b_init=0x3FF, a_stages=10,
                        b_stages=10)
    return np.array(acq_ref.lfsr_epoch(code, 1023, 1023), dtype=np.int64)


def gold_request(log2n, segments, **extra):
    half = 1 << (log2n - 1)
    words = dict(CFG=(1 << 4) | (log2n << 8) | (segments << 16), RATE=1 << 30, CODE_LEN=1023,
                 A_TAPS=GOLD_A, B_TAPS=GOLD_B, A_INIT=0x3FF, B_INIT=0x3FF, CODE_GEN=GOLD_GEN,
                 CODE_RATE=round(1023 / half * (1 << 30)), CELLS=1 | (1 << 16), PEAK=(2 << 12) | (2 << 16))
    words.update(extra)
    return Request(**words)


def handoff_constants(request, chip_rate):
    """Constants for a code of CODE_LEN chips at chip_rate chips per sample."""
    rate = request["RATE"] / 2 ** 31
    period = request["CODE_LEN"] / chip_rate
    return dict(HO_SPP=round(2 ** 24 / rate), HO_OFFSET=(-(1 << 23)) & 0xFFFFFFFF,
                HO_PERIOD_LO=round(period * 2 ** 24) & 0xFFFFFFFF, HO_PERIOD_HI=round(period * 2 ** 24) >> 32,
                HO_PERIOD_K=round(-period / (118 * chip_rate) * 2 ** 16) & 0xFFFFFFFF,
                HO_INV_PERIOD=int(2 ** 42 / period), HO_CODE_BASE=round(chip_rate * 2 ** 30),
                HO_CODE_K=round(2 ** 36 / 118))


def scenario_search(args):
    """Gold code, N = 4,096, two segments, 2 x 7 cells, the signal in an early
    cell, handoff started; then the same request again from the cache."""
    log2n = 12
    s = Scenario("search", 12, args.seed, 80000)
    chips = gold_chips()
    rate = 0.5
    chip_rate = 1023 / 2048 * rate
    bin_hz = rate / (1 << log2n)
    doppler = (-2 + 0.4) * bin_hz
    s.signal(1, chips, chip_rate, doppler, 3.0, 2.0, start_chip=311.3, phase=0.7)
    fine_step = (1 << 32) // (2 << log2n)
    request = gold_request(log2n, 2, CFG=1 | (1 << 4) | (log2n << 8) | (2 << 16),
                           FINE_STEP=fine_step, COARSE=(-3 & 0xFFFF) | (1 << 16),
                           CELLS=2 | (7 << 16), HO_CTRL=5 | (1 << 8) | (1 << 12), HO_MARGIN=40000)
    request.words.update({k: v & 0xFFFFFFFF for k, v in handoff_constants(request, chip_rate).items()})
    template = [0x100 + k for k in range(16)]
    s.template(1, template)
    s.add("HO 0 4")
    s.push(request)
    s.add("WAITREC 1")
    s.read(STATUS)
    s.read(TRANSFORM_COUNT)
    s.read(CACHE)
    s.push(request)
    s.add("WAITREC 2")
    s.read(TRANSFORM_COUNT)
    s.read(DONE_COUNT)
    s.read(NEXT_SEQ)
    log = run(s, args.work, args.seed, args.two_state)
    pushes = push_answers(log)
    if not check(len(log["rec"]) == 2 and len(pushes) == 2 and len(log["ho"]) == 2,
                 "expected 2 records and 2 handoffs, got %d and %d" % (len(log["rec"]), len(log["ho"]))):
        return
    for index in range(2):
        check(pushes[index]["err"] == 0, "push %d refused" % index)
        fields, result = check_search_record(s, log, log["rec"][index], request, pushes[index],
                                             "request %d" % index, expect_cached=index, handoff_result=0)
        check(fields["seq"] == index, "request %d: sequence %d" % (index, fields["seq"]))
        if result is not None:
            ho = log["ho"][index]
            expected = acq_ref.handoff_words(request, template, result)
            check(ho["ch"] == 5, "handoff %d to channel %d" % (index, ho["ch"]))
            for word in range(24):
                check(ho["words"][word] == expected[word], "handoff %d word %d: %08x, expected %08x"
                      % (index, word, ho["words"][word], expected[word]))
    reads = [a for a in log["access"] if not a["write"]]
    check(reads[0]["data"] & 0x0F == 0, "status after the first record: %08x" % reads[0]["data"])
    check(reads[1]["data"] == 1, "transform count %d after one request" % reads[1]["data"])
    check(reads[2]["data"] & 0xFF == 1, "cache regions %02x after one 4k transform" % reads[2]["data"])
    check(reads[3]["data"] == 1, "transform count %d after a cache hit" % reads[3]["data"])
    check(reads[4]["data"] == 2, "done count %d" % reads[4]["data"])
    check(reads[5]["data"] == 2, "next sequence %d" % reads[5]["data"])


SCENARIOS = {"search": scenario_search}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--two-state", type=int, default=None)
    parser.add_argument("--work", default=None)
    args = parser.parse_args()
    build = os.environ.get("BUILD", "build")
    if not os.path.isabs(build):
        build = os.path.join(ROOT, build)
    if args.work is None:
        args.work = os.path.join(build, "acq_unit", args.scenario + "_s%d" % args.seed)
    started = time.time()
    SCENARIOS[args.scenario](args)
    print("acq %s: %d failures, %.1f s" % (args.scenario, len(failures), time.time() - started))
    if failures:
        print("TEST FAILED")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
