"""A stand-in for the testbench's output files, built from the model, to exercise the comparison."""

import os

from jndmodel.top import replay

ACCESS_SAMPLES = 3


def write_host_log(case_dir, read_data=None):
    """Play host.txt with a fixed access time and write host_log.txt as the testbench would.

    read_data maps an address to the value its reads return (0 otherwise).
    """
    read_data = read_data or {}
    sample = 2
    lines = []
    with open(os.path.join(case_dir, "host.txt")) as handle:
        for line in handle:
            parts = line.split()
            if not parts or parts[0].startswith("#") or parts[0] == "END":
                continue
            if parts[0] == "WAIT":
                sample = max(sample, int(parts[1]))
                continue
            if parts[0] == "WAITIRQ":
                continue
            sample += ACCESS_SAMPLES
            cmd = parts[0]
            data = parts[2] if cmd in ("W", "WE") else f"{read_data.get(int(parts[1], 16), 0):08x}"
            resp = "SLVERR" if cmd in ("WE", "RE") else "OKAY"
            lines.append(f"{cmd} {parts[1]} {data} {resp} {8 * sample + 3} {sample}")
    with open(os.path.join(case_dir, "host_log.txt"), "w") as handle:
        handle.write("\n".join(lines) + "\n")


def bursts_for(base, size, start, records):
    """Split consecutive records of a ring into bursts of up to 16 beats that cross no 4 KB line or ring end."""
    out = []
    offset = start
    for words in records:
        index = 0
        while index < len(words):
            addr = base + offset
            room_4k = (0x1000 - (addr & 0xFFF)) // 8
            room_ring = (size - offset) // 8
            beats = min(16, room_4k, room_ring, len(words) - index)
            out.append((addr, words[index:index + beats]))
            index += beats
            offset = (offset + 8 * beats) % size
    return out


def write_axi_log(case_dir):
    expected = replay(case_dir)
    lines = []
    for segment in expected.segments:
        queue = segment.queues[0]
        if queue.start is not None:
            records = [record_set.words() for record_set in segment.record_sets]
            for addr, data in bursts_for(queue.base, queue.size, queue.start, records):
                lines.append(f"{addr:08x} 0 " + " ".join(f"{w:016x}" for w in data))
        queue = segment.queues[1]
        if queue.start is not None:
            timed = [((s["sample"], s["channel"]), [s["words"]]) for s in segment.symbols]
            if segment.monitor is not None:
                # a monitor record's entries follow its end sample, one two-word entry each
                for record in segment.monitor.records:
                    words = record.words()
                    timed.append(((record.n_end + 1, -1), [words[i:i + 2] for i in range(0, len(words), 2)]))
            symbols = [entry for _, entries in sorted(timed, key=lambda t: t[0]) for entry in entries]
            for addr, data in bursts_for(queue.base, queue.size, queue.start, symbols):
                lines.append(f"{addr:08x} 0 " + " ".join(f"{w:016x}" for w in data))
    with open(os.path.join(case_dir, "axi_writes.txt"), "w") as handle:
        handle.write("\n".join(lines) + ("\n" if lines else ""))
    return expected
