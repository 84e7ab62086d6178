"""Compare the records that a testbench run left in memory with the model's replay.

Usage: python3 -m jndmodel.check CASE_DIR [--margin SAMPLES] [--max-report N]

Every record found in a ring (in write order, rebuilt from axi_writes.txt) is compared field
by field with the model. Each mismatch is printed as a short case. The exit status is 1 on any
mismatch or when no record was compared, 2 when an input file is missing or unreadable.
"""

import argparse
import os
import sys

from . import defs, regs
from .acqrun import RECORD_BYTES
from .codeless import entry_diffs
from .meas import RECORD_PUSH_SAMPLES, SET_BYTES, SYMBOL_BYTES, SYMBOL_PUSH_SAMPLES, read_bursts
from .top import replay

# An epoch must be in memory within 9,000 cycles, so epochs this far before the end must be there.
END_MARGIN = 9000 // defs.CLK_PER_SAMPLE + 8

CHANNEL_FIELDS = [
    (0, 0, 32, "code fraction"), (0, 32, 25, "prompt chip"), (0, 57, 7, "pilot position"),
    (1, 0, 48, "carrier phase"), (1, 48, 8, "generation"), (1, 56, 6, "channel"), (1, 62, 2, "state"),
    (2, 0, 32, "carrier cycles"), (2, 32, 32, "code rate"), (3, 0, 48, "carrier rate"), (3, 48, 16, "status"),
]
HEADER_FIELDS = [
    (0, 0, 8, "type"), (0, defs.MEAS_HDR_PHASE_HI_LSB, 6, "strobe phases of inputs 4 and 5"),
    (0, defs.MEAS_HDR_PHASE_LO_LSB, 12, "strobe phases of inputs 0 to 3"), (0, 28, 1, "time mark flag"), (0, 32, 32, "sequence"),
    (1, 0, 64, "epoch sample"), (2, 0, 64, "epoch cycle"), (3, 0, 64, "TMARK"),
]


def field_diffs(expected, seen, fields):
    out = []
    for word, lsb, width, name in fields:
        mask = (1 << width) - 1
        e = (expected[word] >> lsb) & mask
        s = (seen[word] >> lsb) & mask
        if e != s:
            out.append(f"{name} expected {e:#x} seen {s:#x}")
    return out


def compare_set(expected_set, words, report):
    expected = expected_set.words()
    sample = expected_set.sample
    problems = 0
    diffs = field_diffs(expected[:4], words[:4], HEADER_FIELDS)
    if diffs:
        report(f"epoch {sample} header: " + "; ".join(diffs))
        problems += 1
    for ch in range(defs.NUM_CHANNELS):
        lo = 4 + 4 * ch
        diffs = field_diffs(expected[lo:lo + 4], words[lo:lo + 4], CHANNEL_FIELDS)
        if diffs:
            capture = expected_set.captures[ch]
            report(f"epoch {sample} channel {ch} (model state {capture.state}, gen {capture.gen}): " + "; ".join(diffs))
            problems += 1
    return problems


def monitor_records(entries, report, prefix):
    """Whole monitor records (26 entries in index order, one sequence number) from the entries in
    ring order; an entry out of place is reported, and the trailing record may be cut short."""
    records = []
    current = []
    for offset, words in entries:
        index = (words[0] >> defs.MON_INDEX_LSB) & 0xFF
        seq = words[1] >> defs.MON_SEQ_LSB
        if index == 0:
            if current:
                report(f"{prefix}: monitor record {current[0][1][1] >> defs.MON_SEQ_LSB} at ring offset "
                       f"{current[0][0]:#x} has {len(current)} entries, then a new record starts")
            current = [(offset, words)]
        elif not current or index != len(current) or seq != current[0][1][1] >> defs.MON_SEQ_LSB:
            report(f"{prefix}: monitor entry {index} of sequence {seq} at ring offset {offset:#x} is out of place")
            current = []
            continue
        else:
            current.append((offset, words))
        if len(current) == defs.MON_ENTRIES:
            records.append((current[0][0], [w for _, pair in current for w in pair]))
            current = []
    return records, current


def compare_monitor(number, segment, entries, margin, report, missing=None):
    """Monitor records in the symbol ring against the model, record by record; returns how many matched.

    Records that the model's symbol FIFO drops or still holds at the end may be absent. With a
    `missing` list the other records absent from memory are collected there, for the drop counts
    to account for, instead of being reported.
    """
    prefix = f"segment {number}"
    monitor = segment.monitor
    if monitor is None:
        if entries:
            report(f"{prefix}: {len(entries)} monitor entries in a build without the monitor")
        return 0
    records, partial = monitor_records(entries, report, prefix)
    expected = {r.n_end: r for r in monitor.records}
    fifo = segment.symbol_fifo
    dropped = set(fifo.dropped_records) if fifo is not None else set()
    held = set(fifo.records_waiting) if fifo is not None else set()
    found = set()
    compared = 0
    for offset, words in records:
        n_end = words[0] & ((1 << 48) - 1)
        record = expected.get(n_end)
        if record is None:
            report(f"{prefix}: monitor record at ring offset {offset:#x} ends on sample {n_end}, which the model "
                   f"does not have (model ends {[r.n_end for r in monitor.records[:6]]}...)")
            continue
        if n_end in found:
            report(f"{prefix}: monitor record ending on {n_end} written twice")
        if n_end in dropped:
            report(f"{prefix}: monitor record ending on {n_end} is in memory, but the model drops it at a full FIFO")
        found.add(n_end)
        compared += 1
        diffs = entry_diffs(record.words(), words)
        if diffs:
            report(f"{prefix}: monitor record {record.seq} ending on {n_end} (flags {record.flags:#x}): "
                   + "; ".join(diffs[:8]) + (f"; {len(diffs) - 8} more" if len(diffs) > 8 else ""))
    limit = segment.end_sample - margin
    if partial:
        n_end = partial[0][1][0] & ((1 << 48) - 1)
        if n_end <= limit:
            report(f"{prefix}: monitor record ending on {n_end} stops after {len(partial)} entries")
    for record in monitor.records:
        if record.n_end in found | dropped | held:
            continue
        if missing is not None:
            missing.append(record.n_end)
        elif record.n_end <= limit:
            report(f"{prefix}: monitor record {record.seq} ending on {record.n_end} not in memory")
    return compared


def account_drops(number, accesses, missing_symbols, missing_records, report):
    """The last DROP_COUNT and MON_DROP_COUNT reads against the symbols and monitor records that are
    not in memory. A symbol or record close enough to the reads to be counted or not is allowed
    either way. Returns a note."""
    prefix = f"segment {number}"

    def last_read(addr, name):
        reads = [a for a in accesses if a.cmd in ("R", "RV") and a.resp == "OKAY" and a.addr == addr]
        if not reads:
            report(f"{prefix}: no {name} read, so the drops cannot be accounted for")
            return None
        return reads[-1]

    queue_read = last_read(regs.queue(defs.Q_SYM, regs.Q_DROP_COUNT), "symbol queue DROP_COUNT")
    monitor_read = last_read(regs.CODELESS_WINDOW + regs.MON_DROP_COUNT, "MON_DROP_COUNT")
    if queue_read is None or monitor_read is None:
        return ""
    at = min(queue_read.sample, monitor_read.sample)

    def split(stamps, push):
        sure = sum(1 for s in stamps if s + push < at)
        open_ = sum(1 for s in stamps if at - push <= s <= at + 1)
        return sure, open_

    records_sure, records_open = split(missing_records, RECORD_PUSH_SAMPLES)
    symbols_sure, symbols_open = split([key[0] for key in missing_symbols], SYMBOL_PUSH_SAMPLES + 1)
    later = sum(1 for s in missing_records if s > at + 1) + sum(1 for key in missing_symbols if key[0] > at + 1)
    if later:
        report(f"{prefix}: {later} symbols or monitor records missing from memory after the last drop count reads")
    records = monitor_read.data
    if not records_sure <= records <= records_sure + records_open:
        report(f"{prefix}: MON_DROP_COUNT {records} at sample {monitor_read.sample}, but {records_sure} monitor "
               f"records are missing from memory" + (f" and {records_open} may be" if records_open else ""))
    symbols = queue_read.data - records
    if not symbols_sure <= symbols <= symbols_sure + symbols_open:
        report(f"{prefix}: DROP_COUNT {queue_read.data} at sample {queue_read.sample} leaves {symbols} symbol drops "
               f"after {records} monitor records, but {symbols_sure} symbols are missing from memory"
               + (f" and {symbols_open} may be" if symbols_open else ""))
    return (f"{len(missing_symbols)} symbols and {len(missing_records)} monitor records missing from memory, "
            f"DROP_COUNT {queue_read.data}, MON_DROP_COUNT {records}")


def check(case_dir, margin=END_MARGIN, out=print, max_report=200):
    required = ["params.txt", "host_log.txt", "axi_writes.txt"] + [f"fe{k}.txt" for k in range(defs.LOW_INPUTS)]
    for name in required:
        if not os.path.exists(os.path.join(case_dir, name)):
            out(f"check: {name} missing in {case_dir}")
            return 2
    times = os.path.join(case_dir, "axi_times.txt")
    bursts = read_bursts(os.path.join(case_dir, "axi_writes.txt"), times if os.path.exists(times) else None)
    expected = replay(case_dir, bursts=bursts)
    reported = [0]

    def report(text):
        reported[0] += 1
        if reported[0] <= max_report:
            out("MISMATCH " + text)

    compared = 0
    for number, segment in enumerate(expected.segments):
        for note in segment.notes:
            out(f"note: segment {number}: {note}")
        for problem in segment.problems:
            report(f"segment {number}: {problem}")
        streams = {}
        sizes = {0: SET_BYTES, 1: SYMBOL_BYTES, defs.Q_ACQ: RECORD_BYTES}
        for q, queue in enumerate(segment.queues):
            if q in sizes and queue.starts:
                streams[q] = queue.rings(sizes[q])
        for burst in bursts:
            if burst.segment != number:
                continue
            if burst.unknown:
                report(f"segment {number}: burst at {burst.addr:08x} (axi_writes line {burst.line}) has unknown bits "
                       f"in beats {burst.unknown}; they are compared as 0")
            owner = [q for q, stream in streams.items() if stream.contains(burst.addr)]
            if not owner:
                report(f"segment {number}: burst at {burst.addr:08x} (axi_writes line {burst.line}) lies in no enabled ring")
                continue
            if streams[owner[0]].push(burst) is None:
                report(f"segment {number}: burst at {burst.addr:08x} (axi_writes line {burst.line}) lies in no ring "
                       f"of queue {owner[0]} in force when it was issued")
        for q, stream in streams.items():
            for problem in stream.problems:
                report(f"segment {number} queue {q}: {problem}")
            for text in stream.ambiguous:
                report(f"segment {number} queue {q}: {text}; the case must keep such writes apart")

        # measurement record sets
        by_sample = {s.sample: s for s in segment.record_sets}
        found = set()
        if 0 in streams:
            for offset, words in streams[0].records:
                sample = words[1]
                if sample not in by_sample:
                    report(f"segment {number}: record set at ring offset {offset:#x} has epoch sample {sample}, "
                           f"which the model does not have (model epochs {segment.epoch_samples[:6]}...)")
                    continue
                if sample in found:
                    report(f"segment {number}: epoch {sample} written twice")
                compared += 1
                found.add(sample)
                compare_set(by_sample[sample], words, report)
            drops = [a.data for a in expected.host_segments[number].accesses
                     if a.cmd in ("R", "RV") and a.resp == "OKAY" and a.addr == regs.REG_EPOCH_DROP_COUNT]
            allowed = drops[-1] if drops else 0
            enabled_at = segment.queues[0].enabled_at
            missing = [s for s in segment.record_sets if s.sample not in found and s.sample <= segment.end_sample - margin
                       and s.sample > enabled_at + 2]
            last_found = max(found) if found else -1
            queue = segment.queues[0]
            used = (streams[0].committed - queue.read_idx) % streams[0].size if streams[0].size else 0
            full = used + SET_BYTES >= streams[0].size
            if missing and full and all(s.sample > last_found for s in missing):
                out(f"note: segment {number}: the ring holds {used} unread bytes at the last READ_IDX, so epochs "
                    f"{[s.sample for s in missing]} cannot be written")
            elif len(missing) > allowed:
                for record_set in missing:
                    report(f"segment {number}: epoch {record_set.sample} (sequence {record_set.seq}) not in memory")
            elif missing:
                out(f"note: segment {number}: epochs {[s.sample for s in missing]} not in memory, "
                    f"within EPOCH_DROP_COUNT {allowed}")

        # symbols, with the monitor's entries among them
        expected_symbols = {(s["sample"], s["channel"]): s["words"] for s in segment.symbols}
        seen_symbols = set()
        entries = []
        if 1 in streams:
            for offset, words in streams[1].records:
                key = (words[0] & ((1 << 48) - 1), (words[0] >> 48) & 0x3F)
                if (words[0] >> 56) == defs.REC_TYPE_MONITOR:
                    entries.append((offset, words))
                    continue
                if (words[0] >> 56) != defs.REC_TYPE_SYMBOL:
                    report(f"segment {number}: record at symbol ring offset {offset:#x} has type {words[0] >> 56:#x}")
                    continue
                if key not in expected_symbols:
                    report(f"segment {number}: symbol of channel {key[1]} at sample {key[0]} not expected by the model")
                    continue
                compared += 1
                seen_symbols.add(key)
                if expected_symbols[key] != words:
                    report(f"segment {number}: symbol channel {key[1]} sample {key[0]}: expected "
                           + " ".join(f"{w:016x}" for w in expected_symbols[key]) + " seen "
                           + " ".join(f"{w:016x}" for w in words))
            dropped = segment.symbol_fifo.keys() if segment.symbol_fifo is not None else set()
            waiting = ({(s["sample"], s["channel"]) for s in segment.symbol_fifo.waiting}
                       if segment.symbol_fifo is not None else set())
            for key in sorted(seen_symbols & dropped):
                report(f"segment {number}: symbol of channel {key[1]} at sample {key[0]} is in memory, but the "
                       "model drops it at a full FIFO")
            # With a slow memory the model cannot tell which symbols find the FIFO full, so the
            # drop counts must account for the symbols and records missing from memory instead
            memory_drops = int(expected.params.get("memory_drops", ["0"])[0])
            missing_symbols = []
            # (the case must then leave the FIFO time to drain before the end, so no margin applies)
            for key in expected_symbols:
                if key in seen_symbols or key in dropped | waiting:
                    continue
                if memory_drops:
                    missing_symbols.append(key)
                elif key[0] <= segment.end_sample - margin:
                    report(f"segment {number}: symbol of channel {key[1]} at sample {key[0]} not in memory")
            if dropped or waiting:
                out(f"note: segment {number}: {len(dropped)} symbols dropped at a full FIFO and {len(waiting)} "
                    "still waiting in it at the end, by the model")
            missing_records = [] if memory_drops else None
            compared += compare_monitor(number, segment, entries, margin, report, missing_records)
            if memory_drops:
                accesses = expected.host_segments[number].accesses
                out(f"note: segment {number}: "
                    + account_drops(number, accesses, missing_symbols, missing_records, report))

        compared += segment.acq_compared
        for seq, values in segment.acq_figures:
            out(f"acquisition request {seq} of segment {number}: PEAK {values.get('peak', 0):+.3f} dB, "
                f"SECOND {values.get('second', 0):+.3f} dB from the model")

    out(f"check: {compared} records compared, {reported[0]} mismatches")
    if reported[0]:
        return 1
    if compared == 0:
        out("check: no record was compared")
        return 1
    return 0


def main(argv=None):
    parser = argparse.ArgumentParser(description=__doc__.splitlines()[0])
    parser.add_argument("case_dir")
    parser.add_argument("--margin", type=int, default=END_MARGIN)
    parser.add_argument("--max-report", type=int, default=200)
    args = parser.parse_args(argv)
    try:
        return check(args.case_dir, args.margin, max_report=args.max_report)
    except (OSError, ValueError) as error:
        print(f"check: {error}")
        return 2


if __name__ == "__main__":
    sys.exit(main())
