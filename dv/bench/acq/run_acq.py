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
MAX_INPUTS = 6
MCODE_DEPTH = 4096

FOUND, NOT_FOUND, TARGET_BUSY, REFUSED, ABORTED, INVALID = range(6)

# Register A and B of a 1,023-chip Gold code (the GPS C/A polynomials)
GOLD_A = 0x009                   # x^10 + x^3 + 1
GOLD_B = 0x34D                   # x^10 + x^9 + x^8 + x^6 + x^3 + x^2 + 1
GOLD_GEN = 10 | (10 << 8)
GOLD_B_INIT = 0x2A5              # not all ones, so a wrong stage mask shows

failures = []


def check(condition, message):
    if not condition:
        failures.append(message)
        print("FAIL: " + message)
    return condition


def db(a, b):
    return 10 * math.log10(max(a, 1e-9) / max(b, 1e-9))


class Scenario:
    # NUM_INPUTS of the build under test, from the command line
    inputs = MAX_INPUTS

    def __init__(self, name, log2n_max, seed, samples):
        self.name = name
        self.log2n_max = log2n_max
        self.rng = np.random.default_rng(seed)
        self.lines = []
        self.samples_i = np.zeros((samples, MAX_INPUTS), dtype=np.int64)
        self.samples_q = np.zeros((samples, MAX_INPUTS), dtype=np.int64)
        self.blank = np.zeros((samples, MAX_INPUTS), dtype=np.int64)
        # Drawn in the order of the four-input bench of release 1.0, so that
        # its scenarios keep their stimulus: the first 1,024 code words, inputs
        # 0 to 3, then inputs 4 and 5 and the rest of the code RAM
        self.mc_image = [int(v) for v in self.rng.integers(0, 1 << 63, 1024, dtype=np.int64)]
        self.templates = [[0] * 16 for _ in range(4)]
        self.max_cycles = 3_000_000
        self.mc_image_at_transform = {}
        for k in range(MAX_INPUTS):
            self.samples_i[:, k] = self.rng.integers(-6, 7, samples)
            self.samples_q[:, k] = self.rng.integers(-6, 7, samples)
        self.mc_image += [int(v) for v in self.rng.integers(0, 1 << 63, MCODE_DEPTH - 1024, dtype=np.int64)]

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
        # The front end drives an absent input as zeros with the blanked flag
        self.samples_i[:, self.inputs:] = 0
        self.samples_q[:, self.inputs:] = 0
        self.blank[:, self.inputs:] = 1
        os.makedirs(work, exist_ok=True)
        with open(os.path.join(work, "script.txt"), "w") as handle:
            handle.write("\n".join(self.lines + ["END"]) + "\n")
        # Inputs 0 to 3 fill the low 52 bits of a line and inputs 4 and 5 the rest
        fields = (self.samples_i & 63) | ((self.samples_q & 63) << 6) | (self.blank << 12)
        low = fields[:, 0] | (fields[:, 1] << 13) | (fields[:, 2] << 26) | (fields[:, 3] << 39)
        high = fields[:, 4] | (fields[:, 5] << 13)
        with open(os.path.join(work, "samples.txt"), "w") as handle:
            handle.write("".join("%07x%013x\n" % pair for pair in zip(high.tolist(), low.tolist())))
        with open(os.path.join(work, "mcode.txt"), "w") as handle:
            for word in self.mc_image:
                handle.write("%016x\n" % word)


def run(scenario, work, seed, two_state=None):
    scenario.files(work)
    rtl = os.environ.get("RTL_DIR", os.path.join(ROOT, "rtl"))
    if not os.path.isabs(rtl):
        rtl = os.path.join(ROOT, rtl)
    sources = ["--timescale", "1ns/1ps", "+incdir+" + os.path.join(rtl, "include"),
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
               os.path.join(HERE, "acq_tpl_meet.sv"),
               os.path.join(HERE, "tb_acq.sv"),
               "+define+ACQ_LOG2N_MAX=%d" % scenario.log2n_max,
               "+define+TB_NUM_INPUTS=%d" % scenario.inputs,
               "+ACQ_MAX_CYCLES=%d" % scenario.max_cycles,
               "+ACQ_SCRIPT=" + os.path.join(work, "script.txt"),
               "+ACQ_SAMPLES=" + os.path.join(work, "samples.txt"),
               "+ACQ_MCODE=" + os.path.join(work, "mcode.txt"),
               "+ACQ_LOG=" + os.path.join(work, "log.txt")]
    command = [os.path.join(ROOT, "tools", "sim.sh"), "--top", "tb_acq", "--seed", str(seed),
               "--build", os.path.join(os.path.dirname(os.path.abspath(work)), "sim")]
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
    log = {"access": [], "rec": [], "ho": [], "release": [], "mcw": [], "reset": [], "flushpop": [],
           "pop": [], "stage": [], "end": None}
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
            elif tag == "POP":
                log["pop"].append({"cycle": int(fields[1]), "sample": int(fields[2]), "phase": int(fields[3])})
            elif tag == "FLUSHPOP":
                log["flushpop"].append(int(fields[1]))
            elif tag == "STAGE":
                log["stage"].append({"cycle": int(fields[1]), "stage": int(fields[2])})
            elif tag == "END":
                log["end"] = [int(v) for v in fields[1:]]
            else:
                check(False, "unparsed log line: " + line.strip())
    check(log["end"] is not None, "the log has no end line")
    return log


def decode(record):
    w0, w1, w2, w3 = record["words"]
    return {"type": w0 & 0xFF, "status": (w0 >> 8) & 7, "ho_en": (w0 >> 12) & 1,
            "cached": (w0 >> 13) & 1, "input": (w0 >> 14) & 3 | ((w0 >> 11) & 1) << 2, "seq": (w0 >> 16) & 0xFFFF,
            "channel": (w0 >> 32) & 63, "shift": (w0 >> 40) & 15, "log2n": (w0 >> 44) & 15,
            "fine": (w0 >> 48) & 255, "segments": (w0 >> 56) & 63,
            "reserved0": ((w0 >> 38) & 3) | ((w0 >> 62) & 3) << 2,
            "stamp": w1 & acq_ref.MASK48, "coarse": acq_ref.signed(w1 >> 48, 16),
            "peak": w2 & 0xFFFFFFFF, "second": w2 >> 32,
            "start": w3 & acq_ref.MASK48, "lag": (w3 >> 48) & 0x7FFF, "reserved3": w3 >> 63}


def push_answers(log):
    return [access for access in log["access"] if access["write"] and access["addr"] == PUSH]


def check_search_record(scenario, log, record, request, push, label, expect_cached,
                        handoff_result=None, flat_peak=False):
    """A full record against the model: fields, stamp bounds, peak and second
    within 0.5 dB at the same cell and lag, and the handoff words. With
    flat_peak, for a replica whose correlation has no single sharp peak, the
    record's lag may be any lag where the model's surface is within 0.5 dB of
    its peak, and the second peak is taken around that lag."""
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
    release = [r["line"] for r in log["release"] if r["cycle"] <= push["cycle"]][-1]
    inp = request.input
    points_i, points_q = acq_ref.resample(scenario.samples_i[release:, inp], scenario.samples_q[release:, inp],
                                          scenario.blank[release:, inp], stamp, request)
    v = acq_ref.replica(request, scenario.mc_image_at_transform.get(fields["seq"], scenario.mc_image))
    surface_map = acq_ref.surfaces(points_i, points_q, request, v)
    model = acq_ref.peaks(surface_map, request)
    if flat_peak and fields["lag"] != model["lag"] and fields["lag"] < (1 << (request.log2n - 1)):
        surface = surface_map[(model["fine"], model["coarse"])]
        at_lag = surface[fields["lag"]]
        check(abs(db(at_lag, model["peak"])) <= TOLERANCE_DB,
              "%s: model surface at lag %d is %.2f dB from its peak" % (label, fields["lag"],
                                                                     db(at_lag, model["peak"])))
        model["lag"] = fields["lag"]
        model["second"] = acq_ref.second_peak(surface, fields["lag"], request.zone)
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
    code = acq_ref.Code(a_taps=GOLD_A, b_taps=GOLD_B, a_init=0x3FF, b_init=GOLD_B_INIT, a_stages=10,
                        b_stages=10)
    return np.array(acq_ref.lfsr_epoch(code, 1023, 1023), dtype=np.int64)


def gold_request(log2n, segments, **extra):
    half = 1 << (log2n - 1)
    words = dict(CFG=(1 << 4) | (log2n << 8) | (segments << 16), RATE=1 << 30, CODE_LEN=1023,
                 A_TAPS=GOLD_A, B_TAPS=GOLD_B, A_INIT=0x3FF, B_INIT=GOLD_B_INIT, CODE_GEN=GOLD_GEN,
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
    check_search_time(log["rec"][0], request, decode(log["rec"][0]), pushes[0])
    reads = [a for a in log["access"] if not a["write"]]
    check(reads[0]["data"] & 0x0F == 0, "status after the first record: %08x" % reads[0]["data"])
    check(reads[1]["data"] == 1, "transform count %d after one request" % reads[1]["data"])
    check(reads[2]["data"] & 0xFF == 1, "cache regions %02x after one 4k transform" % reads[2]["data"])
    check(reads[3]["data"] == 1, "transform count %d after a cache hit" % reads[3]["data"])
    check(reads[4]["data"] == 2, "done count %d" % reads[4]["data"])
    check(reads[5]["data"] == 2, "next sequence %d" % reads[5]["data"])


def expect_short_record(record, request, seq, status, label, stamp=None):
    """Aborted and invalid records: the request's own fields in word 0 and,
    for an abort after the start, the stamp."""
    fields = decode(record)
    check(fields["type"] == 0x41 and fields["status"] == status,
          "%s: type %02x status %d, expected status %d" % (label, fields["type"], fields["status"], status))
    check(fields["seq"] == seq, "%s: sequence %d, expected %d" % (label, fields["seq"], seq))
    check(fields["input"] == request.input and fields["log2n"] == request.log2n
          and fields["segments"] == request.segments and fields["ho_en"] == request.ho_en
          and fields["channel"] == request.ho_channel, "%s: request fields in word 0" % label)
    check(fields["cached"] == 0 and fields["shift"] == 0 and fields["fine"] == 0
          and fields["reserved0"] == 0, "%s: result fields in word 0 not 0" % label)
    if stamp is None:
        check(record["words"][1] == 0, "%s: word 1 %016x, expected 0" % (label, record["words"][1]))
    else:
        check(fields["stamp"] == stamp and fields["coarse"] == 0,
              "%s: word 1 %016x, expected stamp %d" % (label, record["words"][1], stamp))
    check(record["words"][2] == 0 and record["words"][3] == 0, "%s: words 2 and 3 not 0" % label)
    return fields


def memory_request(log2n, base, code_len, **extra):
    half = 1 << (log2n - 1)
    words = dict(CFG=(1 << 4) | (log2n << 8) | (1 << 16) | (1 << 25), RATE=1 << 31, CODE_LEN=code_len,
                 A_TAPS=base, CODE_RATE=round(code_len / half * (1 << 30)), CELLS=1 | (1 << 16),
                 PEAK=(1 << 12) | (3 << 16))
    words.update(extra)
    return Request(**words)


def memory_chips(image, base, code_len):
    code = acq_ref.Code(mem=True, a_taps=base)
    return np.array(acq_ref.memory_epoch(code, code_len, code_len, image), dtype=np.int64)


def scenario_cache(args):
    """Code-FFT cache on a two-region build: a memory code found again in the
    cache, a code-RAM write between two requests for the same code forcing a
    new transform whose surface matches the new code (DR-12), eviction by
    the replacement pointer and by a larger transform, a write while a
    memory-code transform runs, a Gold code over two segments and two coarse
    cells, and a clear."""
    log2n = 12
    s = Scenario("cache", 13, args.seed, 200000)
    base = 1000
    code_len = 1023
    chips = memory_chips(s.mc_image, base, code_len)
    chip_rate = code_len / 2048
    s.signal(0, chips, chip_rate, 0.0, 3.0, 2.0, start_chip=100.5)
    mem_a = memory_request(log2n, base, code_len)
    lfsr_b = gold_request(log2n, 1, RATE=1 << 31, CELLS=1 | (1 << 16))
    lfsr_b8k = gold_request(13, 1, RATE=1 << 31, CELLS=1 | (1 << 16))
    new_word = s.mc_image[base + 3] ^ 0xFFFF_0000_FFFF_0000
    plan = []

    def request(req, cached, image, label, surface=True):
        plan.append((req, cached, image, label, surface))
        s.push(req)
        s.add("WAITREC %d" % len(plan))
        s.read(CACHE)
        s.read(TRANSFORM_COUNT)

    old_image = list(s.mc_image)
    request(mem_a, 0, old_image, "memory code, first")
    request(mem_a, 1, old_image, "memory code from the cache")
    s.add("MCW %03x %016x" % (base + 3, new_word))
    new_image = list(old_image)
    new_image[base + 3] = new_word
    request(mem_a, 0, new_image, "memory code after a code-RAM write")
    request(lfsr_b, 0, new_image, "LFSR code into the other region")
    request(mem_a, 1, new_image, "memory code still cached")
    request(lfsr_b8k, 0, new_image, "8k LFSR code over both regions")
    request(mem_a, 0, new_image, "memory code after the 8k eviction")
    # A code-RAM write while the memory code is being transformed
    plan.append((mem_a, 0, None, "memory code written during its transform", False))
    s.write(CTRL, 4)
    s.push(mem_a)
    s.add("WAIT 60")
    s.add("MCW %03x %016x" % (base + 3, new_word))
    s.add("WAITREC %d" % len(plan))
    s.read(CACHE)
    s.read(TRANSFORM_COUNT)
    request(mem_a, 0, new_image, "memory code after the spoiled transform")
    # Two segments and two coarse cells of a Gold code on input 1, no lag outside the zone
    s.signal(1, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=333.3, phase=0.6)
    request(gold_request(log2n, 2, CFG=1 | (1 << 4) | (log2n << 8) | (2 << 16), RATE=1 << 31,
                         COARSE=(-1 & 0xFFFF) | (1 << 16), CELLS=1 | (2 << 16), PEAK=(2 << 12) | (0x3FFF << 16)),
            0, new_image, "Gold code, two segments and two coarse cells")
    s.write(CTRL, 4)
    s.read(CACHE)
    s.max_cycles = 4_000_000
    log = run(s, args.work, args.seed, args.two_state)
    pushes = push_answers(log)
    if not check(len(log["rec"]) == len(plan), "%d records for %d requests" % (len(log["rec"]), len(plan))):
        return
    reads = [a["data"] for a in log["access"] if not a["write"]]
    expected_cache = [0x0101, 0x0101, 0x0202, 0x0203, 0x0203, 0x0003, 0x0101, 0x0000, 0x0101, 0x0103]
    expected_transforms = [1, 1, 2, 3, 3, 4, 5, 6, 7, 8]
    for index, (req, cached, image, label, surface) in enumerate(plan):
        record = log["rec"][index]
        fields = decode(record)
        check(fields["cached"] == cached, "%s: cache bit %d, expected %d" % (label, fields["cached"], cached))
        check(fields["seq"] == index, "%s: sequence %d" % (label, fields["seq"]))
        if surface:
            s.mc_image_at_transform[index] = image
            check_search_record(s, log, record, req, pushes[index], label, cached)
        check(reads[2 * index] & 0xFFFF == expected_cache[index],
              "%s: ACQ_CACHE %08x, expected %04x" % (label, reads[2 * index], expected_cache[index]))
        check(reads[2 * index + 1] == expected_transforms[index],
              "%s: %d transforms, expected %d" % (label, reads[2 * index + 1], expected_transforms[index]))
    check(reads[-1] & 0x1FFFF == 0, "ACQ_CACHE %08x after a clear" % reads[-1])


def scenario_regs(args):
    """Register window: staging masks, every push refusal, read-only and
    unmapped addresses, the template window, a full FIFO, abort and flush,
    aborts in every stage, an abort after the handoff request, invalid coarse
    ranges, every handoff outcome, a failed test, and a reset in mid-search."""
    log2n = 12
    s = Scenario("regs", 13, args.seed, 400000)
    chips = gold_chips()
    s.signal(0, chips, 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    good = gold_request(log2n, 1, RATE=1 << 31)
    ho_request = gold_request(log2n, 1, RATE=1 << 31, HO_CTRL=9 | (1 << 8) | (2 << 12), HO_MARGIN=30000)
    ho_request.words.update({k: v & 0xFFFFFFFF for k, v in handoff_constants(ho_request, 1023 / 2048 * 2).items()})
    template = [0x5A000000 + 3 * k for k in range(16)]
    expect = []          # records in order: (kind, request, seq, extra)
    reads = []           # (label, expected data, expected err, mask)

    def read(offset, label, value, err=0, mask=0xFFFFFFFF):
        s.read(offset)
        reads.append((label, offset, value, err, mask))

    def staged(request):
        for name in Request.NAMES:
            s.write(name, request[name])

    # Staging masks
    masks = {"CFG": 0x033F0F77, "CODE_LEN": 0x01FFFFFF, "A_TAPS": 0x01FFFFFF, "B_TAPS": 0x01FFFFFF,
             "A_INIT": 0x01FFFFFF, "B_INIT": 0x01FFFFFF, "CODE_GEN": 0x1FFF1F1F, "CELLS": 0x00FF00FF,
             "PEAK": 0x3FFFFFFF, "HO_CTRL": 0x0000313F, "HO_PERIOD_HI": 0x0000FFFF}
    for name in Request.NAMES:
        s.write(name, 0xFFFFFFFF)
        read(OFFSETS[name], "staging " + name, masks.get(name, 0xFFFFFFFF))

    # Refused pushes
    bad = [dict(CFG=(1 << 4) | (11 << 8) | (1 << 16)), dict(CFG=(1 << 4) | (14 << 8) | (1 << 16)),
           dict(CFG=(1 << 4) | (12 << 8)), dict(CFG=(1 << 4) | (13 << 8) | (32 << 16)),
           dict(RATE=(1 << 27) - 1), dict(RATE=(1 << 31) + 1), dict(CELLS=1 << 16), dict(CELLS=1)]
    for variant in bad:
        words = dict(good.words)
        words.update(variant)
        staged(Request(**words))
        s.write(PUSH, 0)
    read(REFUSED_COUNT, "refused count", len(bad))
    read(NEXT_SEQ, "next sequence after refusals", 0)

    # Read-only, unmapped and write-only addresses
    s.write(STATUS, 1)
    s.write(0x8C, 1)
    read(0x88, "unmapped read", 0, 1)
    read(0xFC, "unmapped read", 0, 1)
    read(PUSH, "push reads 0", 0)
    read(CTRL, "control reads 0", 0)

    # Templates: the address wraps at 64
    s.write(TPL_ADDR, 62)
    for word in (0x11111111, 0x22222222, 0x33333333):
        s.write(TPL_DATA, word)
    read(TPL_ADDR, "template address after three writes", 1)
    s.write(TPL_ADDR, 62)
    for word in (0x11111111, 0x22222222, 0x33333333):
        read(TPL_DATA, "template word", word)
    s.template(2, template)

    # A full FIFO, then abort and flush together
    staged(good)
    for _ in range(6):
        s.write(PUSH, 0)
    read(STATUS, "status with four waiting", 0x00000008 | 4, mask=0xFFFF000F)
    read(NEXT_SEQ, "next sequence", 5)
    read(REFUSED_COUNT, "refused count with a full FIFO", len(bad) + 1)
    s.write(CTRL, 3)
    s.add("WAITREC 5")
    read(STATUS, "status after the flush", 0, mask=0x0000007F)
    expect.append(("aborted", good, 0, "stamped"))
    for seq in range(1, 5):
        expect.append(("aborted", good, seq, None))

    # Aborts in each stage, each followed by the clean case
    seq = 5
    for stage in (1, 2, 3):
        s.push(good)
        s.add("WAITSTAGE %d" % stage)
        s.add("WAIT %d" % (200 if stage == 1 else 3000))
        s.write(CTRL, 1)
        s.add("WAITREC %d" % (len(expect) + 1))
        expect.append(("aborted", good, seq, "stamped"))
        seq += 1
    s.add("HO 0 3")
    s.push(ho_request)
    s.add("WAITSTAGE 4")
    s.write(CTRL, 1)
    s.add("WAITREC %d" % (len(expect) + 1))
    expect.append(("aborted", ho_request, seq, "stamped"))
    seq += 1
    # An abort after the handoff request is raised is ignored
    s.add("HO 0 400")
    s.push(ho_request)
    s.add("WAITHO 1")
    s.write(CTRL, 1)
    s.add("WAITREC %d" % (len(expect) + 1))
    expect.append(("full", ho_request, seq, 0))
    seq += 1
    for result in (1, 2):
        s.add("HO %d 5" % result)
        s.push(ho_request)
        s.add("WAITREC %d" % (len(expect) + 1))
        expect.append(("full", ho_request, seq, result))
        seq += 1

    # Invalid coarse ranges: the first shift, then the last
    for coarse, cells in ((-2049 & 0xFFFF, 1 | (1 << 16)), (2040 | (5 << 16), 1 | (3 << 16))):
        words = dict(good.words)
        words.update(COARSE=coarse, CELLS=cells)
        invalid = Request(**words)
        s.push(invalid)
        s.add("WAITREC %d" % (len(expect) + 1))
        expect.append(("invalid", invalid, seq, None))
        seq += 1

    # Noise only, with a ratio of 16 to pass: not found
    words = dict(good.words)
    words.update(CFG=3 | (1 << 4) | (log2n << 8) | (1 << 16), PEAK=0xFFFF | (2 << 16))
    noise = Request(**words)
    s.push(noise)
    s.add("WAITREC %d" % (len(expect) + 1))
    expect.append(("full", noise, seq, None))
    seq += 1
    read(DONE_COUNT, "done count", len(expect))

    # Reset in mid-search, then a clean request
    s.push(good)
    s.add("WAITSTAGE 2")
    s.add("WAIT 500")
    s.add("RESET 6")
    for offset, label in ((STATUS, "status"), (NEXT_SEQ, "next sequence"), (DONE_COUNT, "done count"),
                          (REFUSED_COUNT, "refused count"), (TRANSFORM_COUNT, "transform count"),
                          (CACHE, "cache"), (OFFSETS["CFG"], "staging word"), (TPL_ADDR, "template address")):
        read(offset, label + " after reset", 0)
    s.push(good)
    s.add("WAITREC 1")
    expect.append(("full", good, 0, None))
    s.max_cycles = 8_000_000

    log = run(s, args.work, args.seed, args.two_state)
    accesses = log["access"]
    read_log = [a for a in accesses if not a["write"]]
    if check(len(read_log) == len(reads), "%d reads logged, %d scripted" % (len(read_log), len(reads))):
        for (label, offset, value, err, mask), got in zip(reads, read_log):
            check(got["addr"] == offset and (got["data"] & mask) == (value & mask) and got["err"] == err,
                  "%s: read %02x gave %08x err %d, expected %08x err %d"
                  % (label, offset, got["data"], got["err"], value, err))
    writes = [a for a in accesses if a["write"]]
    pushes = [a for a in writes if a["addr"] == PUSH]
    refused = [a for a in pushes if a["err"]]
    check(len(refused) == len(bad) + 1, "%d pushes refused, expected %d" % (len(refused), len(bad) + 1))
    check(all(a["err"] for a in writes if a["addr"] in (STATUS, 0x8C)), "read-only or unmapped write accepted")
    for access in accesses:
        check(access["latency"] <= 16, "answer after %d cycles" % access["latency"])
    accepted = [a for a in pushes if not a["err"]]
    if not check(len(log["rec"]) == len(expect), "%d records, expected %d" % (len(log["rec"]), len(expect))):
        return
    push_of_seq = {}
    epoch = 0
    for access in accepted:
        if log["reset"] and access["cycle"] > log["reset"][0]:
            epoch = 1
        push_of_seq[(epoch, len([k for k in push_of_seq if k[0] == epoch]))] = access
    epoch = 0
    for index, (kind, request, seq, extra) in enumerate(expect):
        record = log["rec"][index]
        if log["reset"] and record["cycle"] > log["reset"][0]:
            epoch = 1
        push = push_of_seq[(epoch, seq)]
        label = "record %d (%s, sequence %d)" % (index, kind, seq)
        if kind == "aborted":
            stamp = None
            if extra == "stamped":
                stamp = decode(record)["stamp"]
                check(push["sample"] + 2 <= stamp <= push["sample"] + 3 or seq == 0,
                      "%s: stamp %d for a push at sample %d" % (label, stamp, push["sample"]))
            expect_short_record(record, request, seq, ABORTED, label, stamp)
        elif kind == "invalid":
            expect_short_record(record, request, seq, INVALID, label)
        else:
            fields, result = check_search_record(s, log, record, request, push, label,
                                                 expect_cached=decode(record)["cached"],
                                                 handoff_result=extra)
            check(fields["seq"] == seq, "%s: sequence %d" % (label, fields["seq"]))
            if result is not None:
                ho = [h for h in log["ho"] if h["cycle"] < record["cycle"]][-1]
                expected = acq_ref.handoff_words(request, template, result)
                check(ho["ch"] == request.ho_channel and ho["words"] == expected,
                      "%s: handoff words %s, expected %s" % (label, ho["words"], expected))
    statuses = [decode(r)["status"] for r in log["rec"]]
    check(statuses.count(TARGET_BUSY) == 1 and statuses.count(REFUSED) == 1,
          "handoff outcomes in the records: %s" % statuses)
    check(statuses[-2] == NOT_FOUND, "noise-only request: status %d" % statuses[-2])


def boc_chips_signal(s, input_index, chips, chip_rate, doppler, amplitude, noise, start_chip, phase):
    """A BOC(1,1) signal: the chip value times a square subcarrier of one
    cycle per chip."""
    n = np.arange(s.samples_i.shape[0])
    position = start_chip + chip_rate * n
    chip = chips[np.floor(position).astype(np.int64) % chips.size]
    sub = np.floor(2 * position).astype(np.int64) & 1
    value = (1 - 2 * chip) * (1 - 2 * sub) * amplitude * np.exp(1j * (2 * np.pi * doppler * n + phase))
    value = value + noise * (s.rng.standard_normal(n.size) + 1j * s.rng.standard_normal(n.size))
    s.samples_i[:, input_index] = np.clip(np.round(value.real), -32, 31)
    s.samples_q[:, input_index] = np.clip(np.round(value.imag), -32, 31)


def scenario_flush(args):
    """Flushes, which empty the FIFO at once: three requests flushed behind a
    search and four pushes taken after it, a second flush in the same search,
    which leaves seven flushed requests and room for one push, a flush while
    the flushed records are still going out, flushes swept across the pops of
    a chain of invalid requests, and a reset with flushed requests held."""
    log2n = 12
    s = Scenario("flush", 12, args.seed, 200000)
    s.signal(0, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    good = gold_request(log2n, 1, RATE=1 << 31)
    busy = 0x8
    level_mask = 0x0F
    expect = []          # records in order: (kind, request, seq, epoch, sweep step)
    reads = []           # (label, offset, expected data, expected err, mask)
    staged_words = {}
    refused = 0

    def read(offset, label, value, err=0, mask=0xFFFFFFFF):
        s.read(offset)
        reads.append((label, offset, value, err, mask))

    def variant(seq, invalid):
        """good with word-0 fields of its own, so that every record shows whose
        fields it carries, and a coarse range outside the bins if invalid."""
        words = dict(good.words)
        words["CFG"] = (good["CFG"] & ~0x003F0003) | (seq % 4) | ((1 + seq % 5) << 16)
        words["HO_CTRL"] = ((7 * seq + 3) % 64) | ((seq & 1) << 8)
        if invalid:
            words["COARSE"] = (-(1 << (log2n - 1)) - 1) & 0xFFFF
        return Request(**words)

    def stage(request):
        for name in Request.NAMES:
            if staged_words.get(name) != request[name]:
                s.write(name, request[name])
                staged_words[name] = request[name]

    def push(request):
        stage(request)
        s.write(PUSH, 0)

    # A search, three requests flushed behind it, and four pushes after the flush
    push(good)
    expect.append(("full", good, 0, 0, None))
    s.add("WAITSTAGE 1")
    seq = 1
    for _ in range(3):
        request = variant(seq, False)
        push(request)
        expect.append(("flushed", request, seq, 0, None))
        seq += 1
    read(STATUS, "status with three waiting", busy | 3, mask=level_mask)
    s.write(CTRL, 2)
    read(STATUS, "status after the flush", busy, mask=level_mask)
    for _ in range(4):
        request = variant(seq, True)
        push(request)
        expect.append(("flushed", request, seq, 0, None))
        seq += 1
    s.write(PUSH, 0)
    refused += 1
    read(STATUS, "status with four pushed after the flush", busy | 4, mask=level_mask)

    # A second flush: seven flushed and one waiting fill the eight places
    s.write(CTRL, 2)
    read(STATUS, "status after the second flush", busy, mask=level_mask)
    request = variant(seq, True)
    push(request)
    expect.append(("flushed", request, seq, 0, None))
    seq += 1
    s.write(PUSH, 0)
    refused += 1
    read(STATUS, "status with one waiting behind seven flushed", busy | 1, mask=level_mask)
    read(NEXT_SEQ, "next sequence after the second flush", seq)
    read(REFUSED_COUNT, "refused count after the second flush", refused)

    # A push and a flush while the flushed records go out after the search's
    request = variant(seq, True)
    stage(request)
    s.add("WAITREC 1")
    s.write(PUSH, 0)
    s.write(CTRL, 2)
    expect.append(("flushed", request, seq, 0, None))
    seq += 1
    s.add("WAITREC %d" % seq)
    read(STATUS, "status once the flushed records are out", 0, mask=level_mask)
    read(DONE_COUNT, "done count after the flushes", seq)

    # Flushes swept across the pops of three invalid requests behind an abort
    sweep = 14
    for step in range(sweep):
        push(good)
        expect.append(("aborted", good, seq, 0, None))
        seq += 1
        s.add("WAITSTAGE 1")
        s.add("WAIT 200")
        for _ in range(3):
            request = variant(seq, True)
            push(request)
            expect.append(("split", request, seq, 0, step))
            seq += 1
        s.write(CTRL, 1)
        s.add("WAITREC %d" % (seq - 3))
        s.add("WAIT %d" % step)
        s.write(CTRL, 2)
        s.add("WAITREC %d" % seq)
    read(STATUS, "status after the sweep", 0, mask=level_mask)
    read(DONE_COUNT, "done count after the sweep", seq)

    # Reset with a search in progress and two flushed requests held
    push(good)
    s.add("WAITSTAGE 1")
    for index in range(2):
        push(variant(seq + 1 + index, False))
    s.write(CTRL, 2)
    read(STATUS, "status with two flushed held", busy, mask=level_mask)
    s.add("RESET 6")
    staged_words.clear()
    read(STATUS, "status after reset", 0)
    read(NEXT_SEQ, "next sequence after reset", 0)
    read(DONE_COUNT, "done count after reset", 0)
    request = variant(0, True)
    push(request)
    expect.append(("invalid", request, 0, 1, None))
    s.add("WAITREC 1")
    s.add("WAIT 100")
    read(DONE_COUNT, "done count after one request", 1)
    s.max_cycles = 4_000_000

    log = run(s, args.work, args.seed, args.two_state)
    read_log = [a for a in log["access"] if not a["write"]]
    if check(len(read_log) == len(reads), "%d reads logged, %d scripted" % (len(read_log), len(reads))):
        for (label, offset, value, err, mask), got in zip(reads, read_log):
            check(got["addr"] == offset and (got["data"] & mask) == (value & mask) and got["err"] == err,
                  "%s: read %02x gave %08x err %d, expected %08x err %d"
                  % (label, offset, got["data"], got["err"], value, err))
    pushes = push_answers(log)
    check(sum(a["err"] for a in pushes) == refused, "%d pushes refused, expected %d"
          % (sum(a["err"] for a in pushes), refused))
    accepted = [a for a in pushes if not a["err"]]
    if not check(len(log["rec"]) == len(expect), "%d records, expected %d" % (len(log["rec"]), len(expect))):
        return
    reset_cycle = log["reset"][0] if log["reset"] else None
    splits = {}
    for index, (kind, request, seq, epoch, step) in enumerate(expect):
        record = log["rec"][index]
        label = "record %d (%s, sequence %d)" % (index, kind, seq)
        after_reset = reset_cycle is not None and record["cycle"] > reset_cycle
        check(after_reset == (epoch == 1), "%s: on the wrong side of the reset" % label)
        if kind == "full":
            fields, _ = check_search_record(s, log, record, request, accepted[seq], label,
                                            expect_cached=decode(record)["cached"])
            check(fields["seq"] == seq, "%s: sequence %d" % (label, fields["seq"]))
        elif kind == "flushed":
            expect_short_record(record, request, seq, ABORTED, label)
        elif kind == "aborted":
            stamp = decode(record)["stamp"]
            check(accepted[seq]["sample"] + 2 <= stamp <= accepted[seq]["sample"] + 3,
                  "%s: stamp %d for a push at sample %d" % (label, stamp, accepted[seq]["sample"]))
            expect_short_record(record, request, seq, ABORTED, label, stamp)
        elif kind == "invalid":
            expect_short_record(record, request, seq, INVALID, label)
        else:
            status = decode(record)["status"]
            check(status in (INVALID, ABORTED), "%s: status %d" % (label, status))
            expect_short_record(record, request, seq, status, label)
            splits.setdefault(step, []).append(status)

    # Requests that started before the flush are invalid, the rest flushed
    started = []
    for step in range(sweep):
        statuses = splits.get(step, [])
        count = statuses.count(INVALID)
        check(statuses == [INVALID] * count + [ABORTED] * (len(statuses) - count),
              "sweep step %d: statuses %s, invalid ones must come first" % (step, statuses))
        started.append(count)
    print("sweep: requests started before the flush, by step: %s; flushes that met a pop at cycles %s"
          % (started, log["flushpop"]))
    check(started == sorted(started) and started[0] < started[-1],
          "sweep: started counts %s must grow with the delay" % started)
    check(len(log["flushpop"]) >= 1, "no flush met a pop in the sweep")


def scenario_rotate(args):
    """Coarse shifts at both ends of the bins, so the cache is read across its
    wrap, on a BOC(1,1) signal: first near -N/2, then near +N/2."""
    log2n = 12
    s = Scenario("rotate", 12, args.seed, 80000)
    chips = gold_chips()
    rate = 0.5
    chip_rate = 1023 / 2048 * rate
    bin_rate = rate / (1 << log2n)
    boc_chips_signal(s, 2, chips, chip_rate, -2045 * bin_rate, 3.0, 2.0, 640.7, 0.3)
    low = gold_request(log2n, 1, CFG=2 | (1 << 4) | (log2n << 8) | (1 << 16) | (1 << 24),
                       COARSE=(-2048 & 0xFFFF) | (3 << 16), CELLS=2 | (3 << 16),
                       FINE_STEP=(1 << 32) // (2 << log2n), PEAK=(1 << 12) | (1 << 16))
    s.push(low)
    s.add("WAITREC 1")
    s.add("WAITSAMPLE 24000")
    boc_chips_signal_second = (2040 * bin_rate, 24000)
    high = gold_request(log2n, 1, CFG=2 | (1 << 4) | (log2n << 8) | (1 << 16) | (1 << 24),
                        COARSE=2038 | (2 << 16), CELLS=1 | (3 << 16), PEAK=(1 << 12) | (1 << 16))
    s.push(high)
    s.add("WAITREC 2")
    # The second signal starts at sample 24,000 on the same input
    first = boc_chips_signal_second[1]
    n = np.arange(first, s.samples_i.shape[0])
    position = 211.2 + chip_rate * (n - first)
    chip = chips[np.floor(position).astype(np.int64) % chips.size]
    sub = np.floor(2 * position).astype(np.int64) & 1
    value = (1 - 2 * chip) * (1 - 2 * sub) * 3.0 * np.exp(1j * 2 * np.pi * boc_chips_signal_second[0] * (n - first))
    value = value + 2.0 * (s.rng.standard_normal(n.size) + 1j * s.rng.standard_normal(n.size))
    s.samples_i[first:, 2] = np.clip(np.round(value.real), -32, 31)
    s.samples_q[first:, 2] = np.clip(np.round(value.imag), -32, 31)
    log = run(s, args.work, args.seed, args.two_state)
    pushes = push_answers(log)
    if not check(len(log["rec"]) == 2, "%d records" % len(log["rec"])):
        return
    low_fields, _ = check_search_record(s, log, log["rec"][0], low, pushes[0], "near -N/2", 0)
    high_fields, _ = check_search_record(s, log, log["rec"][1], high, pushes[1], "near +N/2", 1)
    check(low_fields["coarse"] == -2045 and low_fields["fine"] == 0, "near -N/2: cell %d %d"
          % (low_fields["fine"], low_fields["coarse"]))
    check(high_fields["coarse"] == 2040, "near +N/2: coarse %d" % high_fields["coarse"])


def scenario_templates(args):
    """Template words not written since reset: host reads give 0 and every
    handoff copies them as 0, and after a reset written words read 0 again.
    Six handoffs copy the template while the host keeps rewriting its first
    word, started one cycle later each time, so that one write meets the
    copy's read of the same word in the same cycle. A last handoff copies
    under a stream of template writes and reads over the whole template.
    Writes before the record are refused, so every copy must give the words
    of its push, the refused write that met the copy included."""
    log2n = 12
    s = Scenario("templates", 12, args.seed, 120000)
    s.signal(0, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    template = 3
    base = 16 * template
    request = gold_request(log2n, 1, RATE=1 << 31, HO_CTRL=9 | (1 << 8) | (template << 12), HO_MARGIN=30000)
    request.words.update({k: v & 0xFFFFFFFF for k, v in handoff_constants(request, 1023 / 2048 * 2).items()})
    copies = [0]

    def set_address(address):
        s.write(TPL_ADDR, address)

    def write_word(value):
        s.write(TPL_DATA, value)

    def read_word():
        s.read(TPL_DATA)

    def handoff_start():
        s.add("HO 0 4")
        s.push(request)
        s.add("WAITSTAGE 4")

    def handoff_end():
        copies[0] += 1
        s.add("WAITREC %d" % copies[0])

    # Never written since the first reset
    set_address(base)
    for _ in range(16):
        read_word()
    s.read(TPL_ADDR)

    # Half the template written
    set_address(base)
    for word in range(8):
        write_word(0xA5000000 | (word << 4) | template)

    # Writes of word 0 every six cycles, from one cycle later in each handoff
    sweep = 6
    for delay in range(sweep):
        handoff_start()
        s.add("WAIT %d" % delay)
        for index in range(300):
            set_address(base)
            write_word(0xD0000000 | (delay << 16) | index)
        handoff_end()

    # Reads take a cycle longer than writes, so the host's use of the port
    # drifts across the copy's read cycles
    handoff_start()
    for index in range(48):
        set_address(base + index % 2)
        for pair in range(8):
            write_word(0xB0000000 | (index << 8) | (2 * pair + index % 2))
            read_word()
    handoff_end()
    set_address(base)
    for _ in range(16):
        read_word()

    # Reset: every word reads 0 until it is written again
    s.add("RESET 6")
    s.read(TPL_ADDR)
    set_address(base)
    for _ in range(16):
        read_word()
    set_address(base + 5)
    write_word(0xC0DE0000 | template)
    set_address(base + 4)
    for _ in range(3):
        read_word()
    s.max_cycles = 4_000_000

    log = run(s, args.work, args.seed, args.two_state)
    expected, window, refused = check_template_window(log, "templates")
    for index, access in enumerate(log["access"]):
        if index not in expected:
            check(access["err"] == 0, "access %d to %02x answered SLVERR" % (index, access["addr"]))
    print("template writes refused under a request: %d" % refused)
    check(refused > 0, "no template write was refused")
    pushes = push_answers(log)
    count = copies[0]
    if not check(len(log["rec"]) == count and len(log["ho"]) == count and len(pushes) == count
                 and len(window.pushed) == count,
                 "%d records, %d handoffs, %d pushes, expected %d of each"
                 % (len(log["rec"]), len(log["ho"]), len(pushes), count)):
        return

    # Port meets, from the bench monitor: copy number, host write or read,
    # host word, handoff word, host write data
    meets = []
    with open(os.path.join(args.work, "sim.log")) as handle:
        for line in handle:
            if line.startswith("TEMPLATE MEET"):
                fields = line.split()
                meets.append((int(fields[2]), fields[3], int(fields[4]), int(fields[5]), int(fields[6], 16)))
    same_word = [m for m in meets if m[1] == "W" and m[2] == m[3]]
    print("template port meets: %d in all, %d of a write and a copy of the same word (copies %s)"
          % (len(meets), len(same_word), sorted({m[0] for m in same_word})))
    check(len(same_word) >= 1, "no write met the copy of the same word, so the collision rule went untested")

    for index in range(count):
        label = "handoff %d" % index
        _, result = check_search_record(s, log, log["rec"][index], request, pushes[index], label,
                                        expect_cached=int(index > 0), handoff_result=0)
        if not check(result is not None, "%s: no handoff to check" % label):
            continue
        words = log["ho"][index]["words"]
        expected_words = acq_ref.handoff_words(request, window.pushed[index][base:base + 16], result)
        check(log["ho"][index]["ch"] == 9 and words == expected_words,
              "%s: channel %d, words %s, expected %s" % (label, log["ho"][index]["ch"], words, expected_words))
        if index < sweep:
            check(words[8:16] == [0] * 8, "%s: unwritten words copied as %s" % (label, words[8:16]))
        for copy, kind, host_word, copy_word, data in same_word:
            if copy == index + 1 and host_word - base in range(16):
                check(words[host_word - base] != data, "%s: word %d took the refused write of %08x that met it"
                      % (label, host_word - base, data))


E5B_A = 0x2811


E5B_A = 0x2811
E5B_B = 0x1325


def scenario_large(args):
    """One search at N = 16,384 or 32,768 on an E5b-like 10,230-chip code at
    the specification's example rates, with the handoff arithmetic checked
    on the E5b constants, then the register tour and the small requests."""
    log2n = args.log2n
    s = Scenario("large", log2n, args.seed, 200000 if log2n == 15 else 240000)
    half = 1 << (log2n - 1)
    chip_rate = 10.23 / 56.25
    code = acq_ref.Code(a_taps=E5B_A, b_taps=E5B_B, a_init=0x3FFF, b_init=0x1234, a_stages=14, b_stages=14)
    chips = np.array(acq_ref.lfsr_epoch(code, 10230, 10230), dtype=np.int64)
    points_per_sample = half / 56250.0
    bin_rate = points_per_sample / (1 << log2n)
    s.signal(0, chips, chip_rate, 3 * bin_rate, 2.0, 2.5, start_chip=4321.6, phase=1.1)
    segments = 1 if log2n == 15 else 2
    request = Request(CFG=(1 << 4) | (log2n << 8) | (segments << 16),
                      RATE=round(points_per_sample * 2 ** 31), CODE_LEN=10230, A_TAPS=E5B_A, B_TAPS=E5B_B,
                      A_INIT=0x3FFF, B_INIT=0x1234, CODE_GEN=14 | (14 << 8),
                      CODE_RATE=round(10230 / half * 2 ** 30), COARSE=2 | (1 << 16), CELLS=1 | (2 << 16),
                      PEAK=(2 << 12) | (3 << 16), HO_CTRL=33 | (1 << 8), HO_MARGIN=200000,
                      HO_SPP=round(2 ** 24 / points_per_sample), HO_OFFSET=-(1 << 23),
                      HO_PERIOD_LO=(56250 << 24) & 0xFFFFFFFF, HO_PERIOD_HI=(56250 << 24) >> 32,
                      HO_PERIOD_K=-171777921, HO_INV_PERIOD=2 ** 42 // 56250, HO_CODE_BASE=195277846,
                      HO_CODE_K=582368447)
    template = [0xE5B00000 + k for k in range(16)]
    s.template(0, template)
    s.add("HO 0 2")
    s.push(request)
    s.add("WAITREC 1")
    regions = 1 << (log2n - 12)
    tour = register_tour(s, dict(seq=0, next_seq=1, done=1, refused=0, transforms=1, cache=(1 << regions) - 1),
                         (5, template[5]))
    plan, reads = small_requests(s)
    s.max_cycles = 8_000_000
    log = run(s, args.work, args.seed, args.two_state)
    pushes = [p for p in push_answers(log) if not p["err"]]
    if not check(len(log["rec"]) >= 1 and len(log["ho"]) == 1, "%d records, %d handoffs"
                 % (len(log["rec"]), len(log["ho"]))):
        return
    check_tour(log, tour)
    plan.check(log)
    check_reads(log, reads)
    fields, result = check_search_record(s, log, log["rec"][0], request, pushes[0], "N = %d" % (1 << log2n),
                                         0, handoff_result=0)
    check(fields["coarse"] == 3, "coarse shift %d, the signal is at 3 bins" % fields["coarse"])
    if result is not None:
        expected = acq_ref.handoff_words(request, template, result)
        check(log["ho"][0]["words"] == expected, "handoff words %s, expected %s" % (log["ho"][0]["words"], expected))
        print("handoff: start sample %d, %d periods after the epoch found, code rate %08x"
              % (result["start"], result["k"], result["code_rate"]))
    check_search_time(log["rec"][0], request, fields, pushes[0])


def small_requests(s):
    """Requests of 4,096 points after the large one on a larger build, each
    waited for: one over the larger cache entry, the same from the cache, a
    cache clear during the next code transform (two segments), and an abort
    in the search.
    Input 1 gets a Gold code and input 2 the same with another start of
    register B."""
    gold_rate = 1023 / 2048
    s.signal(1, gold_chips(), gold_rate, 0.0, 3.0, 2.0, start_chip=611.4, phase=-0.3)
    other_b = GOLD_B_INIT ^ 0x0F0
    other = acq_ref.Code(a_taps=GOLD_A, b_taps=GOLD_B, a_init=0x3FF, b_init=other_b, a_stages=10, b_stages=10)
    s.signal(2, np.array(acq_ref.lfsr_epoch(other, 1023, 1023)), gold_rate, 0.0, 3.0, 2.0, start_chip=40.9,
             phase=1.3)
    small = gold_request(12, 1, CFG=1 | (1 << 4) | (12 << 8) | (1 << 16), RATE=1 << 31,
                         PEAK=(2 << 12) | (0x3FFF << 16))
    plan = Plan(s, first_seq=1, first_record=1, first_handoff=1)
    reads = []
    plan.add(small, "4,096 points over the larger entry, no lag outside the zone")
    plan.add(small, "4,096 points from the cache", cached=1)
    plan.add(gold_request(12, 2, CFG=2 | (1 << 4) | (12 << 8) | (2 << 16), RATE=1 << 31, B_INIT=other_b,
                          PEAK=(2 << 12) | (20 << 16)),
             "cache clear during the code transform, two segments", after_push=("WAIT 100", ctrl(4)))
    expect_read(s, reads, CACHE, "ACQ_CACHE after a clear during the transform", 0)
    plan.add(small, "abort in the search", aborted=True, after_push=("WAITSTAGE 2", "WAIT 300", ctrl(1)))
    # The slots went to regions 0, 1 and 2 in turn, and the clear left the last one
    expect_read(s, reads, CACHE, "ACQ_CACHE at the end", 0x04)
    expect_read(s, reads, TRANSFORM_COUNT, "ACQ_TRANSFORM_COUNT at the end", 4)
    return plan, reads


def check_search_time(record, request, fields, push):
    """Cycles from the last snapshot sample to the record, against the
    specification's bound ((F*C + 1) * SEGMENTS + 6) * N + 2,000."""
    n_points = 1 << request.log2n
    samples = -((-request.points() << 31) // request["RATE"])
    snapshot_end = push["cycle"] + 8 * (fields["stamp"] + samples - push["sample"])
    search = record["cycle"] - snapshot_end
    bound = ((request.fine_count * request.coarse_count + 1) * request.segments + 6) * n_points + 2000
    print("FIGURE acquisition search N=%d, %d cells, %d segments: %d cycles from the end of the snapshot "
          "to the record (bound %d), %d from the push"
          % (n_points, request.fine_count * request.coarse_count, request.segments, search, bound,
             record["cycle"] - push["cycle"]))
    check(search <= bound, "search took %d cycles, more than the bound %d" % (search, bound))


# Register tour and request plans of the corner cases -----------------------------------------

def access_count(s):
    return sum(1 for line in s.lines if line.startswith(("W ", "R ")))


def register_tour(s, state, template_word):
    """Every read-only register, a template read, an unmapped read, a write to
    a read-only register and a refused push for each size of the push check,
    with their answers from the specification. state holds the expected
    sequence field of ACQ_STATUS and the counters; template_word is
    (address, value) of a word the script wrote."""
    start = access_count(s)
    expect = []

    def read(offset, label, value, err=0):
        s.read(offset)
        expect.append((label, False, offset, value, err))

    def write(offset, value, label, err):
        s.write(offset, value)
        expect.append((label, True, offset, value & 0xFFFFFFFF, err))

    read(STATUS, "ACQ_STATUS while idle", state["seq"] << 16)
    read(NEXT_SEQ, "ACQ_NEXT_SEQ", state["next_seq"])
    read(DONE_COUNT, "ACQ_DONE_COUNT", state["done"])
    read(REFUSED_COUNT, "ACQ_REFUSED_COUNT", state["refused"])
    read(TRANSFORM_COUNT, "ACQ_TRANSFORM_COUNT", state["transforms"])
    read(CACHE, "ACQ_CACHE", state["cache"])
    address, value = template_word
    write(TPL_ADDR, address, "template address", 0)
    read(TPL_DATA, "template word %d" % address, value)
    read(TPL_ADDR, "template address after a data read", (address + 1) % 64)
    read(0x90, "unmapped offset", 0, 1)
    write(DONE_COUNT, 5, "write to a read-only counter", 1)
    # Too many segments at 8,192 and 16,384 points, and none at 4,096
    for cfg in ((13 << 8) | (32 << 16), (14 << 8) | (16 << 16), 12 << 8):
        write(OFFSETS["CFG"], cfg | (1 << 4), "staging ACQ_CFG", 0)
        read(OFFSETS["CFG"], "staging ACQ_CFG read back", cfg | (1 << 4))
        write(PUSH, 0, "refused push", 1)
    read(REFUSED_COUNT, "ACQ_REFUSED_COUNT after three refusals", state["refused"] + 3)
    read(NEXT_SEQ, "ACQ_NEXT_SEQ after the refusals", state["next_seq"])
    return start, expect


def check_tour(log, tour):
    start, expect = tour
    got = log["access"][start:start + len(expect)]
    if not check(len(got) == len(expect), "register tour: %d answers, expected %d" % (len(got), len(expect))):
        return
    for (label, write, offset, value, err), access in zip(expect, got):
        check(access["write"] == write and access["addr"] == offset and access["err"] == err
              and access["data"] == value,
              "%s: %s %02x gave %08x err %d, expected %08x err %d"
              % (label, "write" if write else "read", offset, access["data"], access["err"], value, err))


class Plan:
    """Requests of a script in order and what the record of each must show:
    a search record against the model, or an aborted record with its stamp.
    Every request is pushed to an idle engine and waited for."""

    def __init__(self, s, first_seq=0, first_record=0, first_handoff=0):
        self.s = s
        self.first_seq = first_seq
        self.first_record = first_record
        self.first_handoff = first_handoff
        self.items = []

    def add(self, request, label, cached=0, handoff=None, template=None, aborted=False, flat_peak=False,
            after_push=()):
        """handoff is the host's result (0 to 2) when the load request is
        raised; template the 16 words it must carry."""
        self.items.append(dict(request=request, label=label, cached=cached, handoff=handoff,
                               template=template, aborted=aborted, flat_peak=flat_peak))
        if handoff is not None:
            self.s.add("HO %d 4" % handoff)
        self.s.push(request)
        for line in after_push:
            self.s.add(line)
        self.s.add("WAITREC %d" % (self.first_record + len(self.items)))

    def check(self, log):
        accepted = [p for p in push_answers(log) if not p["err"]]
        if not check(len(log["rec"]) == self.first_record + len(self.items),
                     "%d records, expected %d" % (len(log["rec"]), self.first_record + len(self.items))):
            return
        handoffs = log["ho"]
        next_handoff = self.first_handoff
        for index, item in enumerate(self.items):
            number = self.first_record + index
            record = log["rec"][number]
            push = accepted[number]
            seq = self.first_seq + index
            label = "%s (sequence %d)" % (item["label"], seq)
            if item["aborted"]:
                stamp = decode(record)["stamp"]
                check(push["sample"] + 2 <= stamp <= push["sample"] + 3,
                      "%s: stamp %d for a push at sample %d" % (label, stamp, push["sample"]))
                expect_short_record(record, item["request"], seq, ABORTED, label, stamp)
                continue
            fields, result = check_search_record(self.s, log, record, item["request"], push, label,
                                                 item["cached"], handoff_result=item["handoff"],
                                                 flat_peak=item["flat_peak"])
            check(fields["seq"] == seq, "%s: sequence %d" % (label, fields["seq"]))
            if item["handoff"] is not None and result is not None:
                if check(next_handoff < len(handoffs), "%s: no handoff load request" % label):
                    ho = handoffs[next_handoff]
                    expected = acq_ref.handoff_words(item["request"], item["template"], result)
                    check(ho["ch"] == item["request"].ho_channel and ho["words"] == expected,
                          "%s: handoff words %s, expected %s" % (label, ho["words"], expected))
                    check(ho["cycle"] < record["cycle"], "%s: handoff after the record" % label)
                next_handoff += 1
        check(next_handoff == len(handoffs), "%d handoff load requests, expected %d"
              % (len(handoffs) - self.first_handoff, next_handoff - self.first_handoff))


def ctrl(value):
    """Script line of an ACQ_CTRL write."""
    return "W %02x %08x" % (CTRL, value)


def expect_read(s, reads, offset, label, value):
    reads.append((access_count(s), label, offset, value))
    s.read(offset)


def check_reads(log, reads):
    for index, label, offset, value in reads:
        if check(index < len(log["access"]), "%s: no answer" % label):
            got = log["access"][index]
            check(got["addr"] == offset and not got["write"] and got["err"] == 0 and got["data"] == value,
                  "%s: read %02x gave %08x err %d, expected %08x" % (label, got["addr"], got["data"], got["err"],
                                                                    value))


def scenario_corners(args):
    """Corner cases of one build of 4,096 points, one request at a time: the
    register tour, a snapshot without rounding and with blanked samples, a
    winning cell with no lag outside the zone, a handoff whose margin is
    behind the epoch found, aborts in both steps of the template copy and in
    the search, a cache clear during a code transform, register A shortened,
    and a code rate of 2.0."""
    log2n = 12
    s = Scenario("corners", 12, args.seed, 100000)
    template = [0xC0DE0000 + 7 * k for k in range(16)]
    s.template(3, template)
    tour = register_tour(s, dict(seq=0, next_seq=0, done=0, refused=0, transforms=0, cache=0),
                         (16 * 3 + 5, template[5]))
    reads = []

    # Signals: input 1 the Gold code, input 2 the Gold code with another
    # start of register B, input 3 register A shortened, input 0 a 14-stage
    # code at two chips per point
    gold_rate = 1023 / 2048
    s.signal(1, gold_chips(), gold_rate, 0.0, 3.0, 2.0, start_chip=211.7, phase=0.4)
    other_b = GOLD_B_INIT ^ 0x0F0
    other = acq_ref.Code(a_taps=GOLD_A, b_taps=GOLD_B, a_init=0x3FF, b_init=other_b, a_stages=10, b_stages=10)
    s.signal(2, np.array(acq_ref.lfsr_epoch(other, 1023, 1023)), gold_rate, 0.0, 3.0, 2.0, start_chip=77.2,
             phase=2.0)
    short_a = acq_ref.Code(a_taps=GOLD_A, b_taps=GOLD_B, a_init=0x3FF, b_init=GOLD_B_INIT, a_stages=10,
                           b_stages=10, a_short=700)
    s.signal(3, np.array(acq_ref.lfsr_epoch(short_a, 1023, 1023)), gold_rate, 0.0, 3.0, 2.0, start_chip=500.4,
             phase=-1.0)
    e5b = acq_ref.Code(a_taps=E5B_A, b_taps=E5B_B, a_init=0x3FFF, b_init=0x1234, a_stages=14, b_stages=14)
    clamped_rate = 4 * 0x7FFFFFFF / 2 ** 32
    s.signal(0, np.array(acq_ref.lfsr_epoch(e5b, 4096, 4096)), clamped_rate, 0.0, 3.0, 2.0, start_chip=101.3,
             phase=0.2)

    def gold(input_index, **extra):
        words = dict(CFG=input_index | (1 << 4) | (log2n << 8) | (1 << 16), RATE=1 << 31,
                     PEAK=(2 << 12) | (20 << 16))
        words.update(extra)
        return gold_request(log2n, 1, **words)

    wide_zone = (2 << 12) | (0x3FFF << 16)
    plan = Plan(s)
    s.blank[3000:3300, 1] = 1
    s.blank[3400:3600:3, 1] = 1
    plan.add(gold(1, CFG=1 | (log2n << 8) | (1 << 16), PEAK=wide_zone),
             "no rounding, blanked samples, no lag outside the zone")
    handoff = gold(1, HO_CTRL=7 | (1 << 8) | (3 << 12), HO_MARGIN=0)
    handoff.words.update({k: v & 0xFFFFFFFF for k, v in handoff_constants(handoff, gold_rate).items()})
    plan.add(handoff, "handoff with the margin behind the epoch", cached=1, handoff=0, template=template)
    plan.add(handoff, "abort in the template read", aborted=True, after_push=("WAITHOSTATE 3", ctrl(1)))
    plan.add(handoff, "abort in the template word", aborted=True, after_push=("WAITHOSTATE 4", ctrl(1)))
    plan.add(gold(2, B_INIT=other_b), "cache clear during the code transform",
             after_push=("WAIT 100", ctrl(4)))
    expect_read(s, reads, CACHE, "ACQ_CACHE after a clear during the transform", 0)
    plan.add(gold(1), "abort in the search", aborted=True, after_push=("WAITSTAGE 2", "WAIT 300", ctrl(1)))
    plan.add(gold(3, CODE_GEN=GOLD_GEN | (700 << 16)), "register A shortened to 700 chips")
    plan.add(Request(CFG=(1 << 4) | (log2n << 8) | (1 << 16), RATE=1 << 31, CODE_LEN=4096, A_TAPS=E5B_A,
                     B_TAPS=E5B_B, A_INIT=0x3FFF, B_INIT=0x1234, CODE_GEN=14 | (14 << 8), CODE_RATE=1 << 31,
                     CELLS=1 | (1 << 16), PEAK=(2 << 12) | (20 << 16)), "code rate of 2.0 chips per point")
    expect_read(s, reads, TRANSFORM_COUNT, "ACQ_TRANSFORM_COUNT at the end", 5)
    expect_read(s, reads, CACHE, "ACQ_CACHE at the end", 0x0001)
    s.max_cycles = 3_000_000

    log = run(s, args.work, args.seed, args.two_state)
    check_tour(log, tour)
    plan.check(log)
    check_reads(log, reads)


def scenario_two_chips(args):
    """CODE_LEN of 1, which acts as 2: the Gold code's first two chips at 512
    points a chip, against a signal of the same two chips. Its flat peak may
    fall on any lag within 0.5 dB of the model's."""
    log2n = 12
    s = Scenario("two_chips", 12, args.seed, 20000)
    two_chips = np.array(acq_ref.lfsr_epoch(acq_ref.Code(a_taps=GOLD_A, b_taps=GOLD_B, a_init=0x3FF,
                                                         b_init=GOLD_B_INIT, a_stages=10, b_stages=10), 2, 2))
    if two_chips[0] == two_chips[1]:
        raise SystemExit("run_acq.py: the two-chip code needs two different chips")
    s.signal(3, two_chips, 1 / 512, 0.0, 3.0, 2.0, start_chip=0.3, phase=0.9)
    plan = Plan(s)
    plan.add(gold_request(log2n, 1, CFG=3 | (1 << 4) | (log2n << 8) | (1 << 16), RATE=1 << 31, CODE_LEN=1,
                          CODE_RATE=1 << 21, PEAK=(2 << 12) | (0x3FFF << 16)), "code length 1", flat_peak=True)
    log = run(s, args.work, args.seed, args.two_state)
    plan.check(log)


def scenario_strong(args):
    """Signals strong enough that the 4-bit points clip, over 4 and 8
    segments by default, so that the peak needs a value shift of 1 and 2 in
    the record."""
    log2n = 12
    s = Scenario("strong", 12, args.seed, 70000)
    s.signal(2, gold_chips(), 1023 / 2048, 0.0, 31.0, 0.5, start_chip=17.25, phase=0.785)
    plan = Plan(s)
    for segments in args.segments:
        plan.add(gold_request(log2n, segments, CFG=2 | (log2n << 8) | (segments << 16), RATE=1 << 31,
                              PEAK=(2 << 12) | (20 << 16)), "%d segments of a strong signal" % segments,
                 cached=int(segments != args.segments[0]))
    s.max_cycles = 4_000_000
    log = run(s, args.work, args.seed, args.two_state)
    plan.check(log)
    shifts = [decode(record)["shift"] for record in log["rec"]]
    print("value shifts of the records: %s" % shifts)


def scenario_abort_sweep(args):
    """An abort swept over every cycle from the one before a pop to past the
    first snapshot sample. A queued valid request is popped seven cycles
    after an invalid one, so the abort can be aimed at the cycle of the
    invalid one's pop. Each step queues the pair behind a request that is
    aborted in its snapshot, and a request that the swept abort misses is
    aborted later in its snapshot. Every record is judged by the abort table
    of the specification against the pops in the log."""
    log2n = 12
    s = Scenario("abort_sweep", 12, args.seed, 40000)
    s.signal(0, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    request = gold_request(log2n, 1, RATE=1 << 31)
    invalid = Request(**dict(request.words, COARSE=(1 << (log2n - 1)) & 0xFFFF))
    valid_coarse = request["COARSE"]

    # A whole search first, which leaves the code in the cache, so the
    # aborted requests after it drain at once
    s.push(request)
    s.add("WAITREC 1")
    plan = [("search", request)]
    waits = list(range(0, 37))
    for wait in waits:
        s.push(request)
        s.write("COARSE", invalid["COARSE"])
        s.write(PUSH, 0)
        s.write("COARSE", valid_coarse)
        s.write(PUSH, 0)
        s.add(ctrl(1))
        s.add("WAITPOP")
        s.add("WAIT %d" % wait)
        s.add(ctrl(1))
        s.add("WAIT 400")
        s.add(ctrl(1))
        plan += [("ahead of wait %d" % wait, request), ("invalid, wait %d" % wait, invalid),
                 ("swept, wait %d" % wait, request)]
        s.add("WAITREC %d" % len(plan))

    log = run(s, args.work, args.seed, args.two_state)
    pushes = push_answers(log)
    check(all(p["err"] == 0 for p in pushes), "a push was refused")
    aborts = [a["cycle"] for a in log["access"] if a["write"] and a["addr"] == CTRL]
    pops = log["pop"]
    if not check(len(log["rec"]) == len(plan) and len(pops) == len(plan) and len(pushes) == len(plan),
                 "%d records, %d pops and %d pushes for %d requests"
                 % (len(log["rec"]), len(pops), len(pushes), len(plan))):
        return
    check(not log["ho"], "handoff load request without HO_EN")

    fields, _ = check_search_record(s, log, log["rec"][0], request, pushes[0], "search", expect_cached=0)
    check(fields["seq"] == 0, "search: sequence %d" % fields["seq"])

    swept = {}
    for index in range(1, len(plan)):
        label, item = plan[index]
        record = log["rec"][index]
        pop = pops[index]
        is_invalid = item is invalid
        later = [cycle - pop["cycle"] for cycle in aborts if pop["cycle"] <= cycle <= record["cycle"]]
        if is_invalid and not later:
            expect_short_record(record, item, index, INVALID, label)
            continue
        if not check(later, "%s: no abort from its pop to its record" % label):
            continue
        delay = later[0]
        status, stamped = acq_ref.abort_record(delay, is_invalid)
        stamp = acq_ref.start_stamp(pop["sample"], pop["phase"]) if stamped else None
        expect_short_record(record, item, index, status, "%s (abort %d cycles after the pop)" % (label, delay),
                            stamp)
        if label.startswith("swept"):
            swept[delay] = label
        if index % 3 == 1:
            # Pushed to an idle engine: the stamp bound of the specification
            push = pushes[index]
            check(stamp is not None and push["sample"] + 1 <= stamp <= push["sample"] + 3,
                  "%s: stamp %s for a push answered at sample %d" % (label, stamp, push["sample"]))
        # The abort one cycle before the pop must leave the request alone
        before = [cycle for cycle in aborts if cycle == pop["cycle"] - 1]
        if before:
            swept[-1] = label
            check(delay > 1, "%s: an abort before the pop acted on it" % label)

    # Every cycle from the one before the pop to the first snapshot sample,
    # which is latched two cycles after the tick of the stamp's sample
    first_samples = []
    for index in range(3, len(plan), 3):
        pop = pops[index]
        stamp = acq_ref.start_stamp(pop["sample"], pop["phase"])
        to_tick = (8 - pop["phase"]) % 8 + 8 * (stamp - pop["sample"] - (1 if pop["phase"] else 0))
        first_samples.append(to_tick + 2)
    reach = max(first_samples)
    missing = [delay for delay in range(-1, reach + 1) if delay not in swept]
    check(not missing, "the swept abort never landed %s cycles after a pop (first sample %d cycles after)"
          % (missing, reach))
    print("abort sweep: every delay from -1 to %d cycles after the pop, first snapshot sample at most %d after it"
          % (max(d for d in range(-1, reach + 40) if all(e in swept for e in range(-1, d + 1))), reach))


STAGE_SEARCH, STAGE_RERUN, STAGE_HANDOFF = 2, 3, 4
ABORTED_OUTCOME, FOUND_OUTCOME = "aborted", "found"

# Cycles from the return of WAITGO to the abort that the next ACQ_CTRL write makes
WAITGO_TO_ABORT = 3

HANDOFF_TEMPLATE = [0x5A000000 + 3 * k for k in range(16)]


def run_folder(args, run_name):
    """Folder of one of several runs of a scenario, beside the others so that
    they share the simulator's build."""
    return "%s_%s" % (os.path.normpath(args.work), run_name)


def handoff_request(ho_en):
    """4,096 points, one segment and one cell on the Gold code of input 0,
    handed to channel 9 with template 2 when ho_en is set."""
    request = gold_request(12, 1, RATE=1 << 31, HO_CTRL=9 | (ho_en << 8) | (2 << 12), HO_MARGIN=30000)
    request.words.update({k: v & 0xFFFFFFFF for k, v in handoff_constants(request, 1023 / 2048 * 2).items()})
    return request


def outcome_runs(outcomes):
    """Outcomes by delay as runs, for messages: "-3..+7 aborted, +8..+20 found"."""
    runs = []
    for delay in sorted(outcomes):
        if runs and runs[-1][2] == outcomes[delay]:
            runs[-1][1] = delay
        else:
            runs.append([delay, delay, outcomes[delay]])
    return ", ".join(("%+d" % first if first == last else "%+d..%+d" % (first, last)) + " " + outcome
                     for first, last, outcome in runs)


def outcome_switch(outcomes, label):
    """The outcomes must be aborted up to one delay and found from the next
    swept delay on. Returns the last aborted and the first found delay, None
    where there is none."""
    delays = sorted(outcomes)
    switches = [d for d, e in zip(delays[1:], delays) if outcomes[d] != outcomes[e]]
    check(delays and (not switches or (len(switches) == 1 and outcomes[delays[0]] == ABORTED_OUTCOME)),
          "%s: outcomes %s switch more than once" % (label, outcome_runs(outcomes)))
    aborted = [d for d in delays if outcomes[d] == ABORTED_OUTCOME]
    found = [d for d in delays if outcomes[d] == FOUND_OUTCOME]
    return (max(aborted) if aborted else None), (min(found) if found else None)


def sweep_handoff_stage(args, work, ho_en, offsets, label):
    """A found request without an abort, then one request for each offset,
    with an abort answered that many cycles from the start of its handoff
    stage (a negative offset falls in the rerun). Each record is judged on its
    own: with HO_EN set the abort must abort exactly when it comes before the
    load request, and with HO_EN clear the record is either aborted with its
    stamp or the search's, in full. Returns the outcome by delay, and the
    cycles from the handoff stage start to the load request and to the record
    of the request without an abort."""
    log2n = 12
    n_points = 1 << log2n
    s = Scenario(label, 12, args.seed, 9000 * (len(offsets) + 1))
    s.signal(0, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    request = handoff_request(ho_en)
    s.template(2, HANDOFF_TEMPLATE)
    s.add("HO 0 3")
    s.add("LOGSTAGES")
    s.push(request)
    s.add("WAITREC 1")
    for index, offset in enumerate(offsets):
        s.push(request)
        s.add("WAITGO %d" % (WAITGO_TO_ABORT - offset))
        s.add(ctrl(1))
        s.add("WAITREC %d" % (index + 2))

    log = run(s, work, args.seed, args.two_state)
    pushes = push_answers(log)
    records = log["rec"]
    pops = log["pop"]
    aborts = [a["cycle"] for a in log["access"] if a["write"] and a["addr"] == CTRL]
    requests = len(offsets) + 1
    check(all(p["err"] == 0 for p in pushes), "%s: a push was refused" % label)
    if not check(len(records) == requests and len(pops) == requests and len(pushes) == requests
                 and len(aborts) == len(offsets),
                 "%s: %d records, %d pops, %d pushes and %d aborts for %d requests"
                 % (label, len(records), len(pops), len(pushes), len(aborts), requests)):
        return None

    def during(cycles, index):
        return [c for c in cycles if pops[index]["cycle"] <= c <= records[index]["cycle"]]

    def entries(stage, index):
        return during([e["cycle"] for e in log["stage"] if e["stage"] == stage], index)

    ho_cycles = [h["cycle"] for h in log["ho"]]
    loads = [during(ho_cycles, index) for index in range(requests)]
    check(sum(len(cycles) for cycles in loads) == len(ho_cycles),
          "%s: a load request outside every request" % label)

    # The request without an abort
    fields, result = check_search_record(s, log, records[0], request, pushes[0], "%s, no abort" % label,
                                         expect_cached=0, handoff_result=0 if ho_en else None)
    check(fields["seq"] == 0, "%s, no abort: sequence %d" % (label, fields["seq"]))
    rerun, go = entries(STAGE_RERUN, 0), entries(STAGE_HANDOFF, 0)
    if not check(rerun and go, "%s, no abort: rerun at %s, handoff stage at %s" % (label, rerun, go)):
        return None
    sweep = {"outcomes": {}, "record": records[0]["cycle"] - go[0], "load": None}
    if ho_en:
        if check(len(loads[0]) == 1, "%s, no abort: %d load requests" % (label, len(loads[0]))) and result:
            ho = log["ho"][ho_cycles.index(loads[0][0])]
            check(ho["ch"] == 9 and ho["words"] == acq_ref.handoff_words(request, HANDOFF_TEMPLATE, result),
                  "%s, no abort: handoff to channel %d with words %s" % (label, ho["ch"], ho["words"]))
            sweep["load"] = loads[0][0] - go[0]
    else:
        check(not log["ho"], "%s: %d load requests without HO_EN" % (label, len(log["ho"])))

    # Rerun-to-handoff time of every request that reached the handoff stage
    times = set()
    for index in range(requests):
        rerun, go = entries(STAGE_RERUN, index), entries(STAGE_HANDOFF, index)
        if rerun and go:
            times.add(go[0] - rerun[0])
    if not check(len(times) == 1, "%s: rerun-to-handoff times %s, the sweep needs one" % (label, sorted(times))):
        return None
    rerun_to_go = times.pop()

    for index in range(1, requests):
        record = records[index]
        abort = aborts[index - 1]
        rerun, go = entries(STAGE_RERUN, index), entries(STAGE_HANDOFF, index)
        if not check(rerun, "%s: request %d has no rerun" % (label, index)):
            continue
        start = go[0] if go else rerun[0] + rerun_to_go
        delay = abort - start
        text = "%s: abort %+d cycles from the handoff stage start (sequence %d, abort at cycle %d, start %s)" % (
            label, delay, index, abort, "seen" if go else "predicted")
        load = loads[index]
        status = decode(record)["status"]
        if ho_en:
            # Decided by the load request, seen or, when none came, predicted
            decision = load[0] if load else start + sweep["load"] if sweep["load"] is not None else None
            if decision is None:
                continue
            aborted = acq_ref.abort_before_outcome(abort, decision, ho_en)
            if load:
                check(load[0] - start == sweep["load"], "%s: load request %d cycles from the stage start, %d "
                      "without an abort" % (text, load[0] - start, sweep["load"]))
        else:
            # The test's result is not seen at the ports, so the record says which side the abort fell
            aborted = status == ABORTED
            check(not load, "%s: a load request without HO_EN" % text)
        if aborted:
            stamp = acq_ref.start_stamp(pops[index]["sample"], pops[index]["phase"])
            expect_short_record(record, request, index, ABORTED, text, stamp)
            if load:
                check(False, "%s: status %d and a load request for channel %d at cycle %d"
                      % (text, status, log["ho"][ho_cycles.index(load[0])]["ch"], load[0]))
            check(abort <= record["cycle"] <= abort + 3 * n_points + 200,
                  "%s: record %d cycles after the abort" % (text, record["cycle"] - abort))
        else:
            fields, result = check_search_record(s, log, record, request, pushes[index], text, expect_cached=1,
                                                 handoff_result=0 if ho_en else None)
            check(fields["seq"] == index, "%s: sequence %d" % (text, fields["seq"]))
            if ho_en and result and check(load, "%s: found without a load request" % text):
                ho = log["ho"][ho_cycles.index(load[0])]
                check(ho["ch"] == 9 and ho["words"] == acq_ref.handoff_words(request, HANDOFF_TEMPLATE, result),
                      "%s: handoff to channel %d with words %s" % (text, ho["ch"], ho["words"]))
        sweep["outcomes"][delay] = {ABORTED: ABORTED_OUTCOME, FOUND: FOUND_OUTCOME}.get(status, "status %d" % status)
    missing = [offset for offset in offsets if offset not in sweep["outcomes"]]
    check(not missing, "%s: no abort landed %s cycles from the handoff stage start (landed at %s)"
          % (label, missing, sorted(sweep["outcomes"])))
    print("%s: rerun-to-handoff %d cycles, load request at %s and record at %+d cycles from the handoff stage "
          "start%s" % (label, rerun_to_go, "none" if sweep["load"] is None else "%+d" % sweep["load"],
                       sweep["record"], "; " + outcome_runs(sweep["outcomes"]) if offsets else ""))
    return sweep


def abort_handoff_go(args, ho_en):
    """An abort on every cycle from three before to three after the start of
    the handoff stage. With HO_EN set the load request comes long after, so
    every one of them aborts. With HO_EN clear the test's result is not seen
    at the ports: the aborts in the rerun must abort, and the others must give
    aborted up to one delay and found after it."""
    label = "abort_handoff_go" if ho_en else "abort_handoff_go_test"
    sweep = sweep_handoff_stage(args, args.work, ho_en, list(range(-3, 4)), label)
    if sweep is None:
        return
    outcome_switch(sweep["outcomes"], label)
    in_rerun = [delay for delay, outcome in sweep["outcomes"].items() if delay < 0 and outcome != ABORTED_OUTCOME]
    check(not in_rerun, "%s: aborts in the rerun at %s were ignored" % (label, in_rerun))


def scenario_abort_handoff_go(args):
    abort_handoff_go(args, 1)


def scenario_abort_handoff_go_test(args):
    abort_handoff_go(args, 0)


def abort_outcome(args, ho_en):
    """The cycle from which an abort no longer aborts a found request. A first
    run gives the load request and the record of the request without an
    abort, counted from its handoff stage start. A second sweeps three cycles
    before that start and from the start to three after the record on a
    coarse step, every cycle within two of the record and, with HO_EN set,
    every cycle within three of the load request. Where the switch still
    lies between two swept delays, a third run takes every delay between
    them. The outcomes must switch once, from aborted to found, after the
    rerun and no later than the cycle after the record, and with HO_EN set
    exactly at the load request."""
    label = "abort_outcome" if ho_en else "abort_outcome_test"
    reference = sweep_handoff_stage(args, run_folder(args, "reference"), ho_en, [], label + " reference")
    if reference is None:
        return
    record, load = reference["record"], reference["load"]
    if ho_en and not check(load is not None, "%s: no load request without an abort" % label):
        return

    # Coarse pass, with the record and the load request swept densely
    step = max(1, -(-(record + 3) // 12))
    window = {-3} | set(range(0, record + 4, step)) | set(range(record - 2, record + 3))
    if ho_en:
        window |= set(range(load - 3, load + 3))
    coarse = sweep_handoff_stage(args, run_folder(args, "coarse"), ho_en, sorted(window), label + " coarse")
    if coarse is None:
        return
    check(coarse["record"] == record and coarse["load"] == load,
          "%s: the request without an abort took %+d and %s cycles, %+d and %s in the first run"
          % (label, coarse["record"], coarse["load"], record, load))
    outcomes = dict(coarse["outcomes"])
    last_aborted, first_found = outcome_switch(outcomes, label + " coarse")

    # Every delay between the two sides of the switch
    if last_aborted is not None and first_found is not None and first_found - last_aborted > 1:
        dense = sweep_handoff_stage(args, run_folder(args, "dense"), ho_en,
                                    list(range(last_aborted + 1, first_found)), label + " dense")
        if dense is None:
            return
        for delay, outcome in dense["outcomes"].items():
            check(outcomes.get(delay, outcome) == outcome, "%s: abort at %+d gave %s and %s"
                  % (label, delay, outcomes.get(delay), outcome))
            outcomes[delay] = outcome

    last_aborted, first_found = outcome_switch(outcomes, label)
    if not check(last_aborted is not None and first_found is not None and first_found == last_aborted + 1,
                 "%s: no switch between two adjacent delays in %s" % (label, outcome_runs(outcomes))):
        return
    check(last_aborted >= -1, "%s: an abort in the rerun at %+d was ignored" % (label, last_aborted + 1))
    check(first_found <= record + 1, "%s: an abort at %+d, after the record at %+d, aborted"
          % (label, last_aborted, record))
    if ho_en:
        check(first_found == load, "%s: aborts are ignored from %+d on, the load request is raised at %+d"
              % (label, first_found, load))
    print("%s: aborted up to %+d cycles from the handoff stage start and ignored from %+d (load request %s, "
          "record %+d), %d delays swept" % (label, last_aborted, first_found,
                                            "none" if load is None else "%+d" % load, record, len(outcomes)))


def scenario_abort_outcome(args):
    abort_outcome(args, 1)


def scenario_abort_outcome_test(args):
    abort_outcome(args, 0)


# First sample of every aligned push, the room a push leaves to the next, and
# the wait before the ACQ_CTRL write of 0 that measures the access time
ALIGN_FIRST = 64
ALIGN_MARGIN = 16
CALIBRATION_WAIT = 20


def aligned_requests(args, work, request, waits, label):
    """Pushes the request to an idle engine once for every entry of waits, each
    on the same phase of the sample grid, and aborts it that many cycles after
    the push answer. None writes ACQ_CTRL with 0 instead, CALIBRATION_WAIT
    cycles after the push, which must do nothing. Returns the scenario, the
    log and the sample that each push waited for."""
    n_points = 1 << request.log2n
    slots = [ALIGN_MARGIN + -(-(max(wait or 0, CALIBRATION_WAIT) + 3 * n_points + 200) // 8)
             + (9000 if wait is None else 0) for wait in waits]
    s = Scenario(label, 12, args.seed, ALIGN_FIRST + sum(slots) + 9000)
    s.signal(0, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    s.template(2, HANDOFF_TEMPLATE)
    s.add("HO 0 3")
    s.add("LOGSTAGES")
    for name in Request.NAMES:
        s.write(name, request[name])
    samples = [ALIGN_FIRST + sum(slots[:index]) for index in range(len(waits))]
    for index, (wait, sample) in enumerate(zip(waits, samples)):
        s.add("WAITSAMPLE %d" % sample)
        s.write(PUSH, 0)
        s.add("WAIT %d" % (CALIBRATION_WAIT if wait is None else wait))
        s.add(ctrl(0 if wait is None else 1))
        s.add("WAITREC %d" % (index + 1))
    return s, run(s, work, args.seed, args.two_state), samples


def scenario_abort_stages(args):
    """An abort on every cycle from two before to two after the snapshot-to-
    search and the search-to-rerun stage changes, on a request that is found
    and handed off without one. Every push meets an idle engine on one phase
    of the sample grid, so the request reaches each stage the same number of
    cycles after its push answer, which a first run without an abort gives.
    By the abort table every record is aborted with its stamp, and no channel
    is loaded."""
    request = handoff_request(1)
    n_points = 1 << request.log2n
    s, log, _ = aligned_requests(args, run_folder(args, "reference"), request, [None],
                                 "abort_stages reference")
    pushes = push_answers(log)
    controls = [a for a in log["access"] if a["write"] and a["addr"] == CTRL]
    if not check(len(log["rec"]) == 1 and len(pushes) == 1 and len(log["pop"]) == 1 and len(controls) == 1,
                 "abort_stages reference: %d records, %d pushes" % (len(log["rec"]), len(pushes))):
        return
    fields, result = check_search_record(s, log, log["rec"][0], request, pushes[0],
                                         "abort_stages reference", expect_cached=0, handoff_result=0)
    if check(len(log["ho"]) == 1 and result, "abort_stages reference: %d load requests" % len(log["ho"])):
        check(log["ho"][0]["words"] == acq_ref.handoff_words(request, HANDOFF_TEMPLATE, result),
              "abort_stages reference: handoff words %s" % log["ho"][0]["words"])
    push = pushes[0]
    access_gap = controls[0]["cycle"] - push["cycle"] - CALIBRATION_WAIT
    entry = {e["stage"]: e["cycle"] - push["cycle"] for e in log["stage"]}
    if not check(STAGE_SEARCH in entry and STAGE_RERUN in entry, "abort_stages reference: stages %s" % entry):
        return
    print("abort_stages reference: search at %d and rerun at %d cycles from the push answer, ACQ_CTRL answered "
          "%d cycles after a wait" % (entry[STAGE_SEARCH], entry[STAGE_RERUN], access_gap))
    phase = (log["pop"][0]["phase"], push["sample"] - ALIGN_FIRST)

    plan = [(stage, delay) for stage in (STAGE_SEARCH, STAGE_RERUN) for delay in range(-2, 3)]
    waits = [entry[stage] + delay - access_gap for stage, delay in plan]
    s, log, samples = aligned_requests(args, run_folder(args, "sweep"), request, waits, "abort_stages")
    pushes = push_answers(log)
    aborts = [a["cycle"] for a in log["access"] if a["write"] and a["addr"] == CTRL]
    records, pops = log["rec"], log["pop"]
    if not check(len(records) == len(plan) and len(pushes) == len(plan) and len(pops) == len(plan)
                 and len(aborts) == len(plan), "abort_stages: %d records, %d pushes, %d pops and %d aborts for "
                 "%d requests" % (len(records), len(pushes), len(pops), len(aborts), len(plan))):
        return
    check(not log["ho"], "abort_stages: %d load requests" % len(log["ho"]))
    landed = {STAGE_SEARCH: set(), STAGE_RERUN: set()}
    for index, ((stage, _), sample) in enumerate(zip(plan, samples)):
        push, pop, record, abort = pushes[index], pops[index], records[index], aborts[index]
        if not check((pop["phase"], push["sample"] - sample) == phase,
                     "abort_stages: push %d answered at sample %d phase %d, not aligned" % (index, push["sample"],
                                                                                         pop["phase"])):
            continue
        change = push["cycle"] + entry[stage]
        seen = [e["cycle"] for e in log["stage"]
                if e["stage"] == stage and pop["cycle"] <= e["cycle"] <= record["cycle"]]
        delay = abort - change
        name = "snapshot to search" if stage == STAGE_SEARCH else "search to rerun"
        text = "abort_stages: abort %+d cycles from the %s change (sequence %d, abort at cycle %d)" % (
            delay, name, index, abort)
        check(not seen or seen[0] == change, "%s: stage %d entered at cycle %d, expected %d"
              % (text, stage, seen[0] if seen else 0, change))
        stamp = acq_ref.start_stamp(pop["sample"], pop["phase"])
        expect_short_record(record, request, index, ABORTED, text, stamp)
        check(abort <= record["cycle"] <= abort + 3 * n_points + 200,
              "%s: record %d cycles after the abort" % (text, record["cycle"] - abort))
        landed[stage].add(delay)
    for stage, delays in landed.items():
        missing = [d for d in range(-2, 3) if d not in delays]
        check(not missing, "abort_stages: no abort landed %s cycles from the change to stage %d (landed at %s)"
              % (missing, stage, sorted(delays)))
    print("abort_stages: aborts at %s cycles from the snapshot-to-search and %s from the search-to-rerun change"
          % (sorted(landed[STAGE_SEARCH]), sorted(landed[STAGE_RERUN])))


def check_template_window(log, label):
    """Every template access against the guard of the specification, replayed
    over the log's pushes, pops, flushes and records. Other accesses must
    answer OKAY unless the caller judges them."""
    expected, window = acq_ref.template_replay(log["access"], log["pop"], log["rec"], log["reset"])
    refused = 0
    for index, (err, value) in expected.items():
        access = log["access"][index]
        refused += err
        check(access["err"] == err and (value is None or access["data"] == value),
              "%s: access %d (%s %02x at cycle %d) gave %08x err %d, expected %s err %d"
              % (label, index, "write" if access["write"] else "read", access["addr"], access["cycle"],
                 access["data"], access["err"], "-" if value is None else "%08x" % value, err))
    return expected, window, refused


def scenario_template_guard(args):
    """Writes to a template named with HO_EN by a queued request or by the
    request in progress are refused and change nothing, while writes to the
    other templates, and to a template named without HO_EN, go ahead. The
    handoff copies the words of its push. After the record, and at once
    after a flush for the requests it removed, the template takes writes
    again."""
    log2n = 12
    s = Scenario("template_guard", 12, args.seed, 60000)
    s.signal(0, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=17.25)
    ho_ctrl = {t: 9 | (1 << 8) | (t << 12) for t in range(4)}
    request = gold_request(log2n, 1, RATE=1 << 31, HO_CTRL=ho_ctrl[2], HO_MARGIN=30000)
    request.words.update({k: v & 0xFFFFFFFF for k, v in handoff_constants(request, 1023 / 2048 * 2).items()})
    out_of_bins = (1 << (log2n - 1)) & 0xFFFF

    def tpl_write(address, value):
        s.write(TPL_ADDR, address)
        s.write(TPL_DATA, value)

    def tpl_touch(tag):
        """One write to every template, then a read of the next word."""
        for template in range(4):
            tpl_write(16 * template + 5, 0xE0000000 | (tag << 8) | template)
            s.read(TPL_ADDR)
            s.read(TPL_DATA)

    for template in range(4):
        s.template(template, [0x10000000 | (template << 8) | word for word in range(16)])

    # A runs and hands off with template 2, B waits with template 3 and HO_EN,
    # C waits with template 0 and no handoff, and both are invalid
    s.add("HO 0 4")
    s.push(request)
    s.write("HO_CTRL", ho_ctrl[3])
    s.write("COARSE", out_of_bins)
    s.write(PUSH, 0)
    s.write("HO_CTRL", 9 | (0 << 12))
    s.write(PUSH, 0)
    tpl_touch(1)
    s.add("WAITSTAGE 2")
    tpl_touch(2)

    # Across the template copy, the named template and another one in turn
    # A refused write leaves the address alone, so three in a row land on one
    # word, and the copy of 16 words cannot slip between the host's accesses
    s.add("WAITSTAGE 4")
    for index in range(150):
        s.write(TPL_ADDR, 32 + index % 16)
        for repeat in range(3):
            s.write(TPL_DATA, 0xD0000000 | (index << 8) | (repeat << 4) | 2)
        tpl_write(16 + index % 16, 0xD0000000 | (index << 8) | 1)
    s.add("WAITREC 3")
    tpl_touch(3)

    # D runs with template 1, E waits with template 2 until a flush removes
    # it, then D is aborted
    s.write("COARSE", request["COARSE"])
    s.write("HO_CTRL", ho_ctrl[1])
    s.write(PUSH, 0)
    s.write("HO_CTRL", ho_ctrl[2])
    s.write(PUSH, 0)
    tpl_touch(4)
    s.add(ctrl(2))
    tpl_touch(5)
    s.add(ctrl(1))
    s.add("WAITREC 5")
    tpl_touch(6)
    s.write(TPL_ADDR, 0)
    for _ in range(64):
        s.read(TPL_DATA)

    log = run(s, args.work, args.seed, args.two_state)
    expected, window, refused = check_template_window(log, "template guard")
    judged = set(expected)
    for index, access in enumerate(log["access"]):
        if index not in judged:
            check(access["err"] == 0, "access %d to %02x answered SLVERR" % (index, access["addr"]))
    pushes = push_answers(log)
    if not check(len(log["rec"]) == 5 and len(pushes) == 5 and len(log["ho"]) == 1,
                 "%d records, %d pushes, %d handoffs, expected 5, 5 and 1"
                 % (len(log["rec"]), len(pushes), len(log["ho"]))):
        return

    # The writes of each touch, by template, as the specification's guard
    # gives them for the requests of that moment (1 for SLVERR)
    touches = {1: [0, 0, 1, 1], 2: [0, 0, 1, 1], 3: [0, 0, 0, 0], 4: [0, 1, 1, 0], 5: [0, 1, 0, 0],
               6: [0, 0, 0, 0]}
    seen = {}
    for access in log["access"]:
        if access["write"] and access["addr"] == TPL_DATA and access["data"] >> 28 == 0xE:
            seen.setdefault((access["data"] >> 8) & 0xFF, [None] * 4)[access["data"] & 3] = access["err"]
    for tag, answers in touches.items():
        check(seen.get(tag) == answers, "touch %d: template writes answered %s, expected %s"
              % (tag, seen.get(tag), answers))
    print("template writes refused: %d" % refused)

    # The copy met refused writes of its own template on the port
    meets = []
    with open(os.path.join(args.work, "sim.log")) as handle:
        for line in handle:
            if line.startswith("TEMPLATE MEET"):
                fields = line.split()
                meets.append((fields[3], int(fields[4])))
    named = [m for m in meets if m[0] == "W" and m[1] // 16 == 2]
    print("template port meets: %d, %d of them writes to the template being copied" % (len(meets), len(named)))
    check(named, "no write to the template being copied met the copy")

    fields, result = check_search_record(s, log, log["rec"][0], request, pushes[0], "request A",
                                         expect_cached=0, handoff_result=0)
    if check(result is not None, "request A: no handoff"):
        template_words = window.pushed[0][32:48]
        want = acq_ref.handoff_words(request, template_words, result)
        check(log["ho"][0]["ch"] == 9 and log["ho"][0]["words"] == want,
              "request A: handoff words %s, expected %s" % (log["ho"][0]["words"], want))
    b_request = Request(**dict(request.words, HO_CTRL=ho_ctrl[3], COARSE=out_of_bins))
    c_request = Request(**dict(request.words, HO_CTRL=9, COARSE=out_of_bins))
    expect_short_record(log["rec"][1], b_request, 1, INVALID, "request B")
    expect_short_record(log["rec"][2], c_request, 2, INVALID, "request C")
    d_request = Request(**dict(request.words, HO_CTRL=ho_ctrl[1]))
    d_fields = expect_short_record(log["rec"][3], d_request, 3, ABORTED, "request D", decode(log["rec"][3])["stamp"])
    check(pushes[3]["sample"] + 1 <= d_fields["stamp"] <= pushes[3]["sample"] + 3,
          "request D: stamp %d for a push at sample %d" % (d_fields["stamp"], pushes[3]["sample"]))
    expect_short_record(log["rec"][4], request, 4, ABORTED, "request E (flushed)")


def scenario_strong_sizes(args):
    """A strong Gold-code signal at every size from 4,096 to 32,768 points on
    a full-size build, one input per size, each searched over one segment.
    Peaks and second peaks must lie within 0.5 dB of the model's NumPy
    surfaces, and the worst difference is printed as a figure."""
    s = Scenario("strong_sizes", 15, args.seed, 150000)
    sizes = [12, 13, 14, 15]
    plan = Plan(s)
    requests = []
    for index, log2n in enumerate(sizes):
        half = 1 << (log2n - 1)
        s.signal(index, gold_chips(), 1023 / half, 0.0, 6.0, 1.5, start_chip=100.4 + 37 * index,
                 phase=0.3 + index)
        request = gold_request(log2n, 1, CFG=index | (log2n << 8) | (1 << 16), RATE=1 << 31,
                               CODE_RATE=round(1023 / half * (1 << 30)), PEAK=(2 << 12) | (3 << 16))
        requests.append(request)
        plan.add(request, "strong signal at N = %d" % (1 << log2n))
    s.max_cycles = 6_000_000
    log = run(s, args.work, args.seed, args.two_state)
    plan.check(log)
    if len(log["rec"]) != len(sizes):
        return
    accepted = [p for p in push_answers(log) if not p["err"]]
    worst = 0.0
    for record, request, push in zip(log["rec"], requests, accepted):
        fields = decode(record)
        release = [r["line"] for r in log["release"] if r["cycle"] <= push["cycle"]][-1]
        inp = request.input
        points_i, points_q = acq_ref.resample(s.samples_i[release:, inp], s.samples_q[release:, inp],
                                              s.blank[release:, inp], fields["stamp"], request)
        surface_map = acq_ref.surfaces(points_i, points_q, request, acq_ref.replica(request, s.mc_image))
        model = acq_ref.peaks(surface_map, request)
        peak_db = db(fields["peak"] << fields["shift"], model["peak"])
        second_db = db(fields["second"] << fields["shift"], model["second"])
        worst = max(worst, abs(peak_db), abs(second_db))
        print("N = %d: peak %+.3f dB, second peak %+.3f dB from the model" % (1 << request.log2n, peak_db,
                                                                             second_db))
    print("FIGURE acquisition strong signal at N = 4,096 to 32,768: peak and second peak within %.3f dB "
          "of numpy.fft (limit %.1f dB)" % (worst, TOLERANCE_DB))


def scenario_inputs(args):
    """Input selects of the build: pushes naming an absent input (6 and 7, and
    4 and 5 in the four-input build) are refused with SLVERR, counted, and
    take no sequence number and leave no record, while the staging CFG keeps
    the value. Then a search on the highest input, the same request again
    from the cache, and two requests on the two highest inputs flushed
    behind it, whose records carry their inputs (bit 2 included)."""
    log2n = 12
    s = Scenario("inputs", 12, args.seed, 200000)
    top = Scenario.inputs - 1
    s.signal(top, gold_chips(), 1023 / 2048, 0.0, 3.0, 2.0, start_chip=211.6, phase=0.4)
    good = gold_request(log2n, 1, CFG=top | (1 << 4) | (log2n << 8) | (1 << 16), RATE=1 << 31)
    reads = []

    def variant(input_index, segments):
        words = dict(good.words)
        words["CFG"] = (good["CFG"] & ~0x003F0007) | input_index | (segments << 16)
        return Request(**words)

    # Refused pushes, each fully staged
    absent = list(range(Scenario.inputs, 8))
    for input_index in absent:
        s.push(variant(input_index, 1))
        expect_read(s, reads, OFFSETS["CFG"], "staging CFG with input %d" % input_index,
                    variant(input_index, 1)["CFG"])
    expect_read(s, reads, REFUSED_COUNT, "refused count after the absent inputs", len(absent))
    expect_read(s, reads, NEXT_SEQ, "next sequence after the absent inputs", 0)
    expect_read(s, reads, STATUS, "status after the absent inputs", 0)

    # A search on the highest input, then the same request from the cache
    s.push(good)
    s.add("WAITREC 1")
    s.push(good)
    s.add("WAITSTAGE 1")

    # Two requests flushed behind it
    flushed = [variant(top - 1, 2), variant(top, 3)]
    for request in flushed:
        s.push(request)
    s.write(CTRL, 2)
    s.add("WAITREC 4")
    expect_read(s, reads, DONE_COUNT, "done count at the end", 4)
    expect_read(s, reads, NEXT_SEQ, "next sequence at the end", 4)
    expect_read(s, reads, REFUSED_COUNT, "refused count at the end", len(absent))

    log = run(s, args.work, args.seed, args.two_state)
    check_reads(log, reads)
    pushes = push_answers(log)
    check(len(pushes) == len(absent) + 4, "%d push answers" % len(pushes))
    for index, input_index in enumerate(absent):
        check(pushes[index]["err"] == 1, "push on absent input %d answered OKAY" % input_index)
    accepted = pushes[len(absent):]
    for index, push in enumerate(accepted):
        check(push["err"] == 0, "push %d on a present input refused" % index)
    if not check(len(log["rec"]) == 4, "%d records, expected 4" % len(log["rec"])):
        return
    for index in range(2):
        fields, _ = check_search_record(s, log, log["rec"][index], good, accepted[index],
                                        "search on input %d, request %d" % (top, index), expect_cached=index)
        check(fields["seq"] == index, "request %d: sequence %d" % (index, fields["seq"]))
    for index, request in enumerate(flushed):
        expect_short_record(log["rec"][2 + index], request, 2 + index, ABORTED,
                            "request on input %d (flushed)" % request.input)


def scenario_mcode_wrap(args):
    """An E6-size memory code of 5,115 chips (80 words) placed at word 4,056,
    so that it runs across the end of the 4,096-word code RAM into words 0 to
    39, searched at N = 8,192 over one segment and then again from the cache."""
    log2n = 13
    s = Scenario("mcode_wrap", 13, args.seed, 60000)
    base = 4056
    code_len = 5115
    half = 1 << (log2n - 1)
    chips = memory_chips(s.mc_image, base, code_len)
    s.signal(0, chips, code_len / half, 0.0, 3.0, 2.0, start_chip=1234.5, phase=0.9)
    request = memory_request(log2n, base, code_len)
    plan = Plan(s)
    plan.add(request, "memory code across the end of the RAM")
    plan.add(request, "the same from the cache", cached=1)
    log = run(s, args.work, args.seed, args.two_state)
    plan.check(log)


SCENARIOS = {"search": scenario_search, "cache": scenario_cache, "regs": scenario_regs,
             "rotate": scenario_rotate, "large": scenario_large, "flush": scenario_flush,
             "templates": scenario_templates, "corners": scenario_corners, "strong": scenario_strong,
             "two_chips": scenario_two_chips, "abort_sweep": scenario_abort_sweep,
             "template_guard": scenario_template_guard, "strong_sizes": scenario_strong_sizes,
             "inputs": scenario_inputs, "mcode_wrap": scenario_mcode_wrap,
             "abort_handoff_go": scenario_abort_handoff_go,
             "abort_handoff_go_test": scenario_abort_handoff_go_test, "abort_outcome": scenario_abort_outcome,
             "abort_outcome_test": scenario_abort_outcome_test, "abort_stages": scenario_abort_stages}


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("scenario", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--log2n", type=int, default=15)
    parser.add_argument("--two-state", type=int, default=None)
    parser.add_argument("--segments", type=int, nargs="+", default=[4, 8])
    parser.add_argument("--work", default=None)
    parser.add_argument("--inputs", type=int, choices=(4, 6), default=MAX_INPUTS)
    args = parser.parse_args()
    Scenario.inputs = args.inputs
    build = os.environ.get("BUILD", "build")
    if not os.path.isabs(build):
        build = os.path.join(ROOT, build)
    if args.work is None:
        args.work = os.path.join(build, "acq_unit", "%s_%d_s%d" % (args.scenario, args.log2n, args.seed)
                                 + ("_i%d" % args.inputs if args.inputs != MAX_INPUTS else ""))
    started = time.time()
    SCENARIOS[args.scenario](args)
    print("acq %s: %d failures, %.1f s" % (args.scenario, len(failures), time.time() - started))
    if failures:
        print("TEST FAILED")
        sys.exit(1)
    print("TEST PASSED")


if __name__ == "__main__":
    main()
