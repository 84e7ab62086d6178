#!/usr/bin/env python3
"""FFT bench runner: writes a stimulus, runs tb_fft and checks the log.

Usage: run_fft.py {fwd,inv} {frames,reset} [--log2n N] [--log2n-max M] [--seed S] [--two-state S]

frames: six frames of 2^N points back to back, the second with gaps (one of
  them long), the fifth overloaded so that it saturates and the sixth a copy
  of the second, then a flush until idle. The inverse run adds a spectrum
  product as the engine makes it before the overloaded frame.
reset:  a frame, then a reset halfway through the next one, then frames of
  8,192 points (the last overloaded) and 4,096 points with size changes
  while idle, one of them below the range. Needs LOG2N_MAX >= 13.
probe:  breaks the port rules (a size change while busy, a flush inside a
  frame) in two runs, each of which must end in the checker's assertion.

Every output frame is checked against NumPy's FFT (SQNR floor of
doc/units/acq.rst) and bit for bit against fft_ref.py, together with index
order, framing, the repeated frame, output cadence and latency. Honours BUILD,
RTL_DIR and SIM.
"""

import argparse
import os
import subprocess
import sys
import time

import numpy as np

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.normpath(os.path.join(HERE, "..", "..", ".."))
sys.path.insert(0, HERE)

import fft_ref  # noqa: E402

IN_W = {"fwd": 10, "inv": 20}
OUT_W = {"fwd": 16, "inv": 29}

# Pipeline latency in cycles beyond the N - 1 steps: input register, one per
# stage and one more per odd stage, eight per twiddle multiplier and the
# output register
def latency_cycles(log2n_max):
    return 1 + log2n_max + log2n_max // 2 + 8 * ((log2n_max - 1) // 2) + 1


# SQNR floors in dB by input kind and log2 N, as stated in doc/units/acq.rst
FLOORS = {
    "full": {12: 52.0, 13: 49.0, 14: 46.0, 15: 43.0},
    "mixed": {12: 37.0, 13: 34.0, 14: 31.0, 15: 28.0},
    "code": {12: 46.0, 13: 43.0, 14: 40.0, 15: 37.0},
    "tone": {12: 60.0, 13: 60.0, 14: 60.0, 15: 60.0},
    "inv_full": {12: 52.0, 13: 49.0, 14: 46.0, 15: 43.0},
    "inv_corr": {12: 40.0, 13: 37.0, 14: 34.0, 15: 31.0},
    "inv_impulse": {12: 70.0, 13: 70.0, 14: 70.0, 15: 70.0},
    "inv_product": {12: 45.0, 13: 38.0, 14: 31.0, 15: 23.0},
}

FAILURES = []


def check(condition, message):
    if not condition:
        FAILURES.append(message)
        print("FAIL: " + message)
    return condition


# ---------------------------------------------------------------------------
# Inputs

def disc(rng, size, radius):
    """Uniform over the disc of the given radius: full scale for the pipeline."""
    re = np.zeros(size, np.int64)
    im = np.zeros(size, np.int64)
    todo = np.ones(size, bool)
    while todo.any():
        count = int(todo.sum())
        re[todo] = rng.integers(-radius, radius + 1, count)
        im[todo] = rng.integers(-radius, radius + 1, count)
        todo = np.hypot(re, im) > radius
    return re, im


def mixed(rng, size):
    """4-bit Gaussian noise samples (sigma 3) mixed with a 32-entry LO of amplitude 15."""
    i = np.clip(np.round(rng.normal(0, 3, size)), -8, 7).astype(np.int64)
    q = np.clip(np.round(rng.normal(0, 3, size)), -8, 7).astype(np.int64)
    phase = (rng.integers(0, 32) + np.arange(size) * rng.integers(1, 32)) % 32
    lo_c = np.round(15 * np.cos(2 * np.pi * phase / 32)).astype(np.int64)
    lo_s = np.round(15 * np.sin(2 * np.pi * phase / 32)).astype(np.int64)
    return i * lo_c + q * lo_s, q * lo_c - i * lo_s


def code(rng, size):
    """Code replica of +-256 over the first half, zero over the second."""
    chips = rng.choice([-256, 256], size // 2)
    return np.concatenate([chips, np.zeros(size - size // 2, np.int64)]), np.zeros(size, np.int64)


def tone(rng, size):
    """Complex tone of amplitude 500 on a bin, the largest output a forward
    frame can have."""
    line = int(rng.integers(0, size))
    value = 500 * np.exp(1j * (2 * np.pi * line * np.arange(size) / size + rng.uniform(0, 2 * np.pi)))
    return np.round(value.real).astype(np.int64), np.round(value.imag).astype(np.int64)


def impulse(rng, size):
    """Spectrum of amplitude 2000 whose transform is one impulse, the largest
    output an inverse frame can have."""
    lag = int(rng.integers(0, size))
    value = 2000 * np.exp(1j * (-2 * np.pi * lag * np.arange(size) / size + rng.uniform(0, 2 * np.pi)))
    return np.round(value.real).astype(np.int64), np.round(value.imag).astype(np.int64)


def overload(rng, size, in_w, line_spectrum):
    """Tone (forward) or impulse spectrum (inverse) of magnitude 1.41 times
    full scale with each rail clipped to full scale, which saturates."""
    limit = (1 << (in_w - 1)) - 1
    step = int(rng.integers(0, size)) * (1 if not line_spectrum else -1)
    value = 1.41 * limit * np.exp(1j * (2 * np.pi * step * np.arange(size) / size + np.pi / 4))
    return (np.clip(np.round(value.real), -limit, limit).astype(np.int64),
            np.clip(np.round(value.imag), -limit, limit).astype(np.int64))


def correlation(rng, size, in_w):
    """Spectrum of a correlation: a delayed code in noise times the conjugate
    code spectrum, rounded to in_w bits with an rms of 1/8 of full scale."""
    chips = np.concatenate([rng.choice([-1.0, 1.0], size // 2), np.zeros(size - size // 2)])
    lag = int(rng.integers(0, size // 2))
    signal = 0.3 * np.roll(chips, lag) + rng.normal(0, 1, size) + 1j * rng.normal(0, 1, size)
    spectrum = np.fft.fft(signal) * np.conj(np.fft.fft(chips))
    scale = (1 << (in_w - 1)) / 8 / np.sqrt(np.mean(spectrum.real ** 2))
    limit = 1 << (in_w - 1)
    re = np.clip(np.round(spectrum.real * scale), -limit, limit - 1).astype(np.int64)
    im = np.clip(np.round(spectrum.imag * scale), -limit, limit - 1).astype(np.int64)
    return re, im


def product(rng, size, log2n):
    """The inverse input as the engine makes it: the forward spectra of a
    mixed 4-bit snapshot holding a weak code and of the code replica, their
    exact product with the conjugated code, rounded by 8 bits and saturated
    to 20 bits, in natural order."""
    chips = rng.choice([-1, 1], size // 2)
    lag = int(rng.integers(0, size // 2))
    signal = 0.5 * np.roll(np.concatenate([chips, chips]), lag) + rng.normal(0, 3, size) + 1j * rng.normal(0, 3, size)
    i = np.clip(np.round(signal.real), -8, 7).astype(np.int64)
    q = np.clip(np.round(signal.imag), -8, 7).astype(np.int64)
    phase = (rng.integers(0, 32) + np.arange(size) * rng.integers(1, 32)) % 32
    lo_c = np.round(15 * np.cos(2 * np.pi * phase / 32)).astype(np.int64)
    lo_s = np.round(15 * np.sin(2 * np.pi * phase / 32)).astype(np.int64)
    order = fft_ref.bit_reverse(np.arange(size), log2n)
    w_re, w_im = fft_ref.forward(i * lo_c + q * lo_s, q * lo_c - i * lo_s, log2n, 10, 16)
    replica = np.concatenate([chips * 256, np.zeros(size // 2, np.int64)])
    c_re, c_im = fft_ref.forward(replica, np.zeros(size, np.int64), log2n, 10, 16)
    c_im = np.minimum(-c_im, (1 << 15) - 1)
    limit = 1 << 19
    p_re = np.clip((w_re * c_re - w_im * c_im + 128) >> 8, -limit, limit - 1)
    p_im = np.clip((w_re * c_im + w_im * c_re + 128) >> 8, -limit, limit - 1)
    re = np.zeros(size, np.int64)
    im = np.zeros(size, np.int64)
    re[order] = p_re
    im[order] = p_im
    return re, im


class Frame:
    """One input frame: natural-order content, pipeline-order input, expected
    outputs in pipeline order and the scaled NumPy transform by natural index."""

    def __init__(self, direction, kind, log2n, rng, name):
        self.name = name
        self.kind = kind
        self.log2n = log2n
        size = 1 << log2n
        in_w = IN_W[direction]
        out_w = OUT_W[direction]
        grow = out_w - in_w
        order = fft_ref.bit_reverse(np.arange(size), log2n)
        if direction == "fwd":
            re, im = {"full": lambda: disc(rng, size, (1 << (in_w - 1)) - 1),
                      "mixed": lambda: mixed(rng, size),
                      "code": lambda: code(rng, size),
                      "tone": lambda: tone(rng, size),
                      "overload": lambda: overload(rng, size, in_w, False)}[kind]()
            self.in_re, self.in_im = re, im
            self.exp_re, self.exp_im = fft_ref.forward(re, im, log2n, in_w, out_w)
            self.exp_index = order
            self.numpy = np.fft.fft(re + 1j * im) * 2.0 ** -(log2n - grow)
            self.floor = FLOORS[kind][log2n] if kind in FLOORS else None
        else:
            re, im = {"full": lambda: disc(rng, size, (1 << (in_w - 1)) - 1),
                      "corr": lambda: correlation(rng, size, in_w),
                      "product": lambda: product(rng, size, log2n),
                      "impulse": lambda: impulse(rng, size),
                      "overload": lambda: overload(rng, size, in_w, True)}[kind]()
            self.in_re, self.in_im = re[order], im[order]
            self.exp_re, self.exp_im = fft_ref.inverse(self.in_re, self.in_im, log2n, in_w, out_w)
            self.exp_index = np.arange(size)
            self.numpy = size * np.fft.ifft(re + 1j * im) * 2.0 ** -(log2n - grow)
            self.floor = FLOORS["inv_" + kind][log2n] if "inv_" + kind in FLOORS else None

    def copy(self, name):
        twin = Frame.__new__(Frame)
        twin.__dict__.update(self.__dict__)
        twin.name = name
        return twin


# ---------------------------------------------------------------------------
# Stimulus

class Stimulus:
    """Stimulus lines in order, and the frames, resets and drains they hold."""

    def __init__(self):
        self.lines = []
        self.frames = []

    def size(self, log2n):
        self.lines.append("L %d" % log2n)

    def frame(self, frame, gaps=None, points=None):
        """Points of a frame, all or the first few; gaps maps a point number
        to idle cycles before it."""
        gaps = gaps or {}
        frame.partial_points = points
        count = frame.in_re.size if points is None else points
        for number in range(count):
            self.lines.extend(["I"] * gaps.get(number, 0))
            self.lines.append("P %d %d" % (frame.in_re[number], frame.in_im[number]))
        self.frames.append(frame)

    def reset(self):
        self.lines.append("R")
        self.frames.append("reset")

    def drain(self):
        self.lines.append("D")
        self.frames.append("drain")

    def write(self, path):
        with open(path, "w") as stim:
            stim.write("\n".join(self.lines + ["E"]) + "\n")


def random_gaps(rng, size, count, longest):
    points = rng.choice(np.arange(1, size), count, replace=False)
    return {int(p): int(rng.integers(1, longest + 1)) for p in points}


def idle_size_below_range(stim, log2n):
    """A size below 4,096 points while idle, which the pipeline clamps, then
    the given size again for the frames that follow."""
    stim.size(11)
    stim.lines.extend(["I"] * 4)
    stim.size(log2n)


def scenario_frames(direction, log2n, rng):
    kinds = {"fwd": ("full", "mixed", "code", "tone"), "inv": ("full", "corr", "full", "impulse")}[direction]
    size = 1 << log2n
    second = Frame(direction, kinds[1], log2n, rng, "B")
    stim = Stimulus()
    stim.size(log2n)
    stim.frame(Frame(direction, kinds[0], log2n, rng, "A"), random_gaps(rng, size, 12, 4))
    gaps = random_gaps(rng, size, 12, 4)
    gaps[size // 2 + 3] = 300
    stim.frame(second, gaps)
    stim.frame(Frame(direction, kinds[2], log2n, rng, "C"))
    stim.frame(Frame(direction, kinds[3], log2n, rng, "D"))
    if direction == "inv":
        stim.frame(Frame(direction, "product", log2n, rng, "P"))
    stim.frame(Frame(direction, "overload", log2n, rng, "E"))
    stim.frame(second.copy("B again"))
    stim.drain()
    idle_size_below_range(stim, log2n)
    return stim


def scenario_reset(direction, log2n_max, rng):
    kinds = {"fwd": ("full", "mixed", "code"), "inv": ("full", "corr", "full")}[direction]
    stim = Stimulus()
    stim.size(12)
    stim.frame(Frame(direction, kinds[0], 12, rng, "A"), random_gaps(rng, 4096, 8, 3))
    stim.frame(Frame(direction, kinds[1], 12, rng, "B cut"), points=2000)
    # The new size is on the port when reset ends, and a frame starts at once
    stim.size(13)
    stim.reset()
    stim.frame(Frame(direction, kinds[1], 13, rng, "C"))
    stim.frame(Frame(direction, kinds[2], 13, rng, "D"), random_gaps(rng, 8192, 8, 3))
    stim.frame(Frame(direction, "overload", 13, rng, "D overload"))
    stim.drain()
    idle_size_below_range(stim, 12)
    stim.frame(Frame(direction, kinds[0], 12, rng, "E"))
    stim.drain()
    if log2n_max < 13:
        raise SystemExit("run_fft.py: the reset case needs LOG2N_MAX of 13 or more")
    return stim


# ---------------------------------------------------------------------------
# Simulation

def rtl_dir():
    rtl = os.environ.get("RTL_DIR", "rtl")
    return rtl if os.path.isabs(rtl) else os.path.join(ROOT, rtl)


def build_dir(name):
    base = os.environ.get("BUILD", "build")
    if not os.path.isabs(base):
        base = os.path.join(ROOT, base)
    # A run with SIM set gets a folder of its own, so that it can run beside the default one
    if os.environ.get("SIM"):
        name += "_" + os.environ["SIM"]
    path = os.path.join(base, "fft_bench", name)
    os.makedirs(path, exist_ok=True)
    return path


def sim_command(direction, log2n_max, work, seed, two_state, max_cycles):
    rtl = rtl_dir()
    stim = os.path.join(work, "stim.txt")
    log = os.path.join(work, "out.txt")
    sources = ["+incdir+" + os.path.join(rtl, "include"),
               "-F", os.path.join(rtl, "jnd_lib.f"),
               "-F", os.path.join(rtl, "jnd_macros.f"),
               "-F", os.path.join(rtl, "jnd_acq.f"),
               os.path.join(rtl, "checkers", "jnd_ram_sp_chk.sv"),
               os.path.join(rtl, "checkers", "jnd_ram_1r1w_chk.sv"),
               os.path.join(rtl, "checkers", "jnd_lib_binds.sv"),
               os.path.join(rtl, "checkers", "jnd_acq_fft_chk.sv"),
               os.path.join(HERE, "fft_binds.sv"),
               os.path.join(HERE, "tb_fft.sv")]
    defines = ["+define+FFT_FORWARD=%d" % (1 if direction == "fwd" else 0),
               "+define+FFT_LOG2N_MAX=%d" % log2n_max,
               "+define+FFT_IN_W=%d" % IN_W[direction],
               "+define+FFT_OUT_W=%d" % OUT_W[direction]]
    plusargs = ["+FFT_STIM=" + stim,
                "+FFT_LOG=" + log,
                "+FFT_MAX_CYCLES=%d" % max_cycles]
    command = [os.path.join(ROOT, "tools", "sim.sh"), "--top", "tb_fft", "--seed", str(seed),
               "--build", build_dir("sim")]
    env = dict(os.environ)
    if two_state is not None:
        command += ["--two-state", str(two_state)]
        env["TWO_STATE_MODULE"] = "jnd_acq_fft_dif" if direction == "fwd" else "jnd_acq_fft_dit"
    return command + ["--"] + sources + defines + plusargs, env


def run_sim(direction, log2n_max, work, seed, two_state, max_cycles):
    command, env = sim_command(direction, log2n_max, work, seed, two_state, max_cycles)
    started = time.time()
    result = subprocess.run(command, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                            stderr=subprocess.STDOUT, text=True)
    with open(os.path.join(work, "sim.log"), "w") as sim_log:
        sim_log.write(result.stdout)
    print("simulation: exit %d after %.1f s" % (result.returncode, time.time() - started))
    if result.returncode != 0 or "stimulus done" not in result.stdout:
        print(result.stdout[-4000:])
        check(False, "simulator exit %d, or no end of stimulus" % result.returncode)
        return None
    return os.path.join(work, "out.txt")


def parse_log(path):
    events = []
    with open(path) as log:
        for line in log:
            fields = line.split()
            if not fields:
                continue
            tag = fields[0]
            try:
                if tag == "O" and len(fields) == 7:
                    events.append(("O",) + tuple(int(v) for v in fields[1:]))
                elif tag == "S" and len(fields) == 3 and fields[2] in ("P", "F"):
                    events.append(("S", int(fields[1]), fields[2]))
                elif tag in ("X", "B", "E") and len(fields) == 2:
                    events.append((tag, int(fields[1])))
                elif tag == "D" and len(fields) == 3:
                    events.append(("D", int(fields[1]), int(fields[2])))
                else:
                    raise ValueError("unknown line")
            except ValueError:
                check(False, "unparsed log line (unknown value?): %s" % line.strip())
    return events


# ---------------------------------------------------------------------------
# Checks

def split_epochs(events):
    """Steps, output points and other events of each reset epoch."""
    epochs = [{"steps": [], "outputs": [], "marks": []}]
    for event in events:
        if event[0] == "X":
            epochs.append({"steps": [], "outputs": [], "marks": []})
        elif event[0] == "S":
            epochs[-1]["steps"].append(event[1:])
        elif event[0] == "O":
            epochs[-1]["outputs"].append(event[1:])
        else:
            epochs[-1]["marks"].append(event)
    return epochs


def sqnr(got, ref):
    error = np.sum(np.abs(got - ref) ** 2)
    return float("inf") if error == 0 else 10 * np.log10(np.sum(np.abs(ref) ** 2) / error)


def check_frame(frame, points, complete, expected_cycles):
    """Checks one output frame; points are (cycle, index, re, im, first, last)."""
    size = frame.exp_re.size
    label = "frame %s (%s, N=%d)" % (frame.name, frame.kind, size)
    count = len(points)
    if complete:
        if not check(count == size, "%s: %d output points, expected %d" % (label, count, size)):
            return None
    elif not check(count < size, "%s: cut by reset but complete" % label):
        return None
    if count == 0:
        print("%s: no output before the reset" % label)
        return None
    points = np.array(points, dtype=np.int64)
    cycles, index, re, im, first, last = (points[:, c] for c in range(6))
    check(np.array_equal(index, frame.exp_index[:count]), "%s: index order differs" % label)
    check(first[0] == 1 and not first[1:].any(), "%s: first flag misplaced" % label)
    expected_last = np.zeros(count, np.int64)
    if complete:
        expected_last[-1] = 1
    check(np.array_equal(last, expected_last), "%s: last flag misplaced" % label)
    timing = expected_cycles is not None and np.array_equal(cycles, expected_cycles[:count])
    if not timing:
        where = "no steps" if expected_cycles is None else "first at output %d" % np.nonzero(
            cycles != expected_cycles[:count])[0][0]
        check(False, "%s: output cycles are not the step cycles plus the latency (%s)" % (label, where))
    exact = np.array_equal(re, frame.exp_re[:count]) and np.array_equal(im, frame.exp_im[:count])
    if not exact:
        wrong = np.nonzero((re != frame.exp_re[:count]) | (im != frame.exp_im[:count]))[0]
        check(False, "%s: %d points differ from the fixed-point reference, first at output %d"
              % (label, wrong.size, wrong[0]))
    if not complete:
        print("%s: %d points before the reset, exact %s, timing %s" % (label, count, exact, timing))
        return None
    got = np.zeros(size, complex)
    got[index] = re + 1j * im
    measured = sqnr(got, frame.numpy)
    if frame.floor is not None:
        check(measured >= frame.floor, "%s: SQNR %.2f dB below the floor %.1f dB" % (label, measured, frame.floor))
    print("%s: SQNR %.2f dB (floor %s), exact %s, timing %s, largest rail %d"
          % (label, measured, "none" if frame.floor is None else "%.1f" % frame.floor, exact, timing,
             max(np.abs(re).max(), np.abs(im).max())))
    return {"re": re, "im": im, "sqnr": measured}


def check_run(stim, events, latency):
    """Matches the log against the stimulus, epoch by epoch."""
    epochs = split_epochs(events)
    groups = [[]]
    drains = 0
    for item in stim.frames:
        if item == "reset":
            groups.append([])
        elif item == "drain":
            drains += 1
        else:
            groups[-1].append(item)
    results = {}
    if not check(len(groups) == len(epochs), "%d reset epochs in the log, expected %d"
                 % (len(epochs), len(groups))):
        return results
    for number, (frames, epoch) in enumerate(zip(groups, epochs)):
        cut = number + 1 < len(groups)
        step_cycles = np.array([step[0] for step in epoch["steps"]], dtype=np.int64)
        points = [i for i, step in enumerate(epoch["steps"]) if step[1] == "P"]
        expected_points = sum(f.exp_re.size if f.partial_points is None else f.partial_points for f in frames)
        check(len(points) == expected_points, "epoch %d: %d points entered, expected %d"
              % (number, len(points), expected_points))
        outputs = epoch["outputs"]
        at = 0
        point = 0
        for frame in frames:
            size = frame.exp_re.size
            expected_cycles = None
            whole = frame.partial_points is None
            if whole and point < len(points):
                first_step = points[point]
                expected_cycles = step_cycles[first_step + size - 1:first_step + 2 * size - 1] + latency
            point += size if whole else frame.partial_points
            chunk = outputs[at:at + size]
            complete = whole and not (cut and len(chunk) < size)
            if not whole:
                check(not chunk, "frame %s: output of a frame cut by reset" % frame.name)
                continue
            result = check_frame(frame, chunk, complete, expected_cycles)
            if result is not None:
                results[frame.name] = result
            at += len(chunk)
        check(at == len(outputs), "epoch %d: %d output points beyond the frames" % (number, len(outputs) - at))
    marks = [m for epoch in epochs for m in epoch["marks"]]
    check(sum(1 for m in marks if m[0] == "D") == drains, "flush until idle did not end %d times" % drains)
    check(sum(1 for m in marks if m[0] == "B") >= drains, "busy fell fewer times than there were drains")
    return results


def run_probe(direction, log2n_max, seed):
    """Each broken stimulus must fail the simulation through the named assertion."""
    rng = np.random.default_rng(seed)
    cases = {"size_change": ("L 13", "a_size_stable"), "flush_in_frame": ("F", "a_flush_between_frames")}
    for name, (line, assertion) in cases.items():
        stim = Stimulus()
        stim.size(12)
        stim.frame(Frame(direction, "full", 12, rng, "A"))
        stim.drain()
        stim.lines.insert(1 + 2000, line)
        work = build_dir("%s_probe_%s" % (direction, name))
        stim.write(os.path.join(work, "stim.txt"))
        command, env = sim_command(direction, log2n_max, work, seed, None, 100000)
        result = subprocess.run(command, cwd=ROOT, env=env, stdout=subprocess.PIPE,
                                stderr=subprocess.STDOUT, text=True)
        with open(os.path.join(work, "sim.log"), "w") as sim_log:
            sim_log.write(result.stdout)
        caught = result.returncode != 0 and assertion in result.stdout
        check(caught, "probe %s: exit %d, assertion %s %s" % (name, result.returncode, assertion,
                                                              "reported" if assertion in result.stdout else "missing"))
        print("probe %s: exit %d, %s %s" % (name, result.returncode, assertion, "fired" if caught else "did not fire"))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("direction", choices=("fwd", "inv"))
    parser.add_argument("case", choices=("frames", "reset", "probe"))
    parser.add_argument("--log2n", type=int, default=12)
    parser.add_argument("--log2n-max", type=int, default=15)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--two-state", type=int, default=None)
    args = parser.parse_args()

    rng = np.random.default_rng(args.seed * 1000 + args.log2n)
    name = "%s_%s_%d_m%d_s%d" % (args.direction, args.case, args.log2n, args.log2n_max, args.seed)
    if args.two_state is not None:
        name += "_x%d" % args.two_state
    work = build_dir(name)

    if args.case == "probe":
        run_probe(args.direction, args.log2n_max, args.seed)
        print("TEST FAILED: %d failures" % len(FAILURES) if FAILURES else "TEST PASSED")
        return 1 if FAILURES else 0
    if args.case == "frames":
        stim = scenario_frames(args.direction, args.log2n, rng)
    else:
        stim = scenario_reset(args.direction, args.log2n_max, rng)
    stim.write(os.path.join(work, "stim.txt"))
    max_cycles = len(stim.lines) + 4 * (1 << args.log2n_max) + 10000
    log = run_sim(args.direction, args.log2n_max, work, args.seed, args.two_state, max_cycles)
    if log is not None:
        results = check_run(stim, parse_log(log), latency_cycles(args.log2n_max))
        if args.case == "frames" and "B" in results and "B again" in results:
            check(np.array_equal(results["B"]["re"], results["B again"]["re"])
                  and np.array_equal(results["B"]["im"], results["B again"]["im"]),
                  "frame B differs after frames A and C")

    if FAILURES:
        print("TEST FAILED: %d failures" % len(FAILURES))
        return 1
    print("TEST PASSED")
    return 0


if __name__ == "__main__":
    sys.exit(main())
