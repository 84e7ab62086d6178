"""File front end of the engine model for unit benches: python3 -m jndmodel.engine_run DIR [END].

Reads from DIR:
  samples.txt   one line per correlator sample n from 0: i0 q0 b0 i1 q1 b1 i2 q2 b2 i3 q3 b3
                (conditioned values, b = 1 for a blanked sample)
  commands.txt  m channel op w0 .. w23 (hex words; op 1 START, 2 STOP, 3 COMMIT, 4 RESTART)
  updates.txt   optional: dump_sample arrival_sample_or_- update_vector_hex
  captures.txt  optional: epoch samples, one per line
  memory.txt    optional: M word hex / S word hex (memory-code and secondary-code RAM contents)
Writes to DIR:
  expected_dumps.txt     channel sample DR_hex, in sample then channel order
  expected_captures.txt  channel sample MC_hex
  expected_commands.txt  m channel op OKAY|SLVERR
  expected_counts.txt    late, stale and saturation counts per channel
END (default: the number of sample lines) is the first sample not run.
"""

import os
import sys

import numpy as np

from .codes import CodeCache, CodeMemory
from .cond import CondSamples
from .engine import ChannelSim, Command, UpdateEvent
from .records import Update


def _lines(path):
    if not os.path.exists(path):
        return []
    with open(path) as handle:
        return [line.split() for line in handle if line.strip() and not line.startswith("#")]


def load_samples(path):
    table = np.loadtxt(path, dtype=np.int64, ndmin=2)
    i = table[:, 0::3].T.copy()
    q = table[:, 1::3].T.copy()
    blank = table[:, 2::3].T.astype(bool)
    return CondSamples(i, q, blank)


def run(directory, end=None):
    samples = load_samples(os.path.join(directory, "samples.txt"))
    end = samples.count if end is None else end
    memory = CodeMemory()
    for kind, word, value in _lines(os.path.join(directory, "memory.txt")):
        target = memory.mcode if kind == "M" else memory.scode
        target[int(word, 0)] = int(value, 16)
    commands = {}
    for parts in _lines(os.path.join(directory, "commands.txt")):
        m, channel, op = int(parts[0]), int(parts[1]), int(parts[2])
        words = [int(w, 16) for w in parts[3:]]
        commands.setdefault(channel, []).append(Command(m, op, words))
    updates = {}
    for dump_sample, arrival, vector in _lines(os.path.join(directory, "updates.txt")):
        update = Update.unpack(int(vector, 16))
        event = UpdateEvent(int(dump_sample), update, None if arrival == "-" else int(arrival))
        updates.setdefault(update.channel, []).append(event)
    captures = [int(p[0]) for p in _lines(os.path.join(directory, "captures.txt"))]
    cache = CodeCache()
    dumps, caps, answers, counts = [], [], [], []
    for channel in sorted(set(commands) | set(updates)):
        sim = ChannelSim(channel, samples, memory, cache)
        result = sim.run(end, commands.get(channel, []), updates.get(channel, []), captures)
        dumps += [(d.sample, channel, d.hex()) for d in result.dumps]
        caps += [(c.sample, channel, format(c.pack(), "x")) for c in result.captures]
        refused = set(id(c) for c in result.refused)
        answers += [(c.sample, channel, c.op, "SLVERR" if id(c) in refused else "OKAY")
                    for c in commands.get(channel, [])]
        counts.append((channel, result.late, result.stale, result.saturation_events))
    with open(os.path.join(directory, "expected_dumps.txt"), "w") as handle:
        for sample, channel, vector in sorted(dumps):
            handle.write(f"{channel} {sample} {vector}\n")
    with open(os.path.join(directory, "expected_captures.txt"), "w") as handle:
        for sample, channel, vector in sorted(caps):
            handle.write(f"{channel} {sample} {vector}\n")
    with open(os.path.join(directory, "expected_commands.txt"), "w") as handle:
        for m, channel, op, answer in answers:
            handle.write(f"{m} {channel} {op} {answer}\n")
    with open(os.path.join(directory, "expected_counts.txt"), "w") as handle:
        for channel, late, stale, saturation in counts:
            handle.write(f"{channel} late {late} stale {stale} saturation {saturation}\n")
    return len(dumps)


def main(argv=None):
    argv = sys.argv[1:] if argv is None else argv
    if not argv:
        print(__doc__)
        return 2
    count = run(argv[0], int(argv[1]) if len(argv) > 1 else None)
    print(f"engine_run: {count} dumps written")
    return 0


if __name__ == "__main__":
    sys.exit(main())
