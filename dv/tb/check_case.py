#!/usr/bin/env python3
"""Checks a simulated top-level case against its checks.json: check_case.py DIR.

Expected values come from the stimulus and the interface specification, never from the design.
"""

import importlib.util
import json
import os
import subprocess
import sys
from pathlib import Path

REPO = Path(__file__).resolve().parents[2]

MEAS_SET_WORDS = 260
MEAS_SET_BYTES = 8 * MEAS_SET_WORDS
MAX_INPUTS = 6
STROBE_REGS = {0x0208 + 0x40 * k: k for k in range(MAX_INPUTS)}
ACCESS_COMMANDS = ("W", "WE", "WV", "R", "RE", "RV")


class Failure(Exception):
    pass


def read_lines(path):
    if not path.exists():
        raise Failure(f"{path.name} is missing")
    return [line.split() for line in path.read_text().splitlines() if line.strip()]


def params_of(directory):
    params = {}
    for tokens in read_lines(directory / "params.txt"):
        params[tokens[0]] = tokens[1:]
    return params


def host_log(directory):
    """Host log lines with the absolute offset of the reset period they fall in."""
    entries = []
    offset = 0
    segment = 0
    for tokens in read_lines(directory / "host_log.txt"):
        if tokens[0] == "RELEASE":
            offset = int(tokens[2], 16)
            segment += 1
            continue
        entries.append(dict(command=tokens[0], addr=int(tokens[1], 16), data=int(tokens[2], 16), resp=tokens[3],
                            cycle=int(tokens[4]), sample=int(tokens[5]), offset=offset, segment=segment))
    return entries


def bursts(directory):
    """Completed bursts in response order, each with its timing and reset segment."""
    writes = read_lines(directory / "axi_writes.txt") if (directory / "axi_writes.txt").exists() else []
    times = read_lines(directory / "axi_times.txt")
    result = []
    segment = -1
    index = 0
    for tokens in times:
        if tokens[0] == "#":
            if tokens[1:2] == ["reset"] and "drops" not in tokens:
                segment += 1
            continue
        if index >= len(writes):
            raise Failure("axi_times.txt has more bursts than axi_writes.txt")
        write = writes[index]
        index += 1
        if int(write[0], 16) != int(tokens[0], 16):
            raise Failure(f"burst {index} address differs between the two AXI logs")
        result.append(dict(addr=int(write[0], 16), resp=int(write[1]), data=[int(w, 16) for w in write[2:]],
                           len=int(tokens[1]), aw_cycle=int(tokens[3]), last_cycle=int(tokens[4]),
                           b_cycle=int(tokens[5]), segment=max(segment, 0)))
    if index != len(writes):
        raise Failure("axi_writes.txt has more bursts than axi_times.txt")
    return result


def memory_of(burst_list, segment):
    memory = {}
    written_at = {}
    for burst in burst_list:
        if burst["segment"] != segment or burst["resp"] != 0:
            continue
        for beat, word in enumerate(burst["data"]):
            address = burst["addr"] + 8 * beat
            memory[address] = word
            written_at[address] = burst["b_cycle"]
    return memory, written_at


def ring_words(memory, base, size, offset, count):
    words = []
    for k in range(count):
        address = base + (offset + 8 * k) % size
        if address not in memory:
            raise Failure(f"ring word at {address:#x} (record offset {offset}, word {k}) never written")
        words.append(memory[address])
    return words


def field(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def num_inputs_of(params):
    return int(params.get("num_inputs", [MAX_INPUTS])[0])


def phases_in_segment(params, offset):
    """Strobe phases of the six inputs after a release at `offset`, 0 for an input the build does not have."""
    present = num_inputs_of(params)
    return [(int(params[f"phase{k}"][0]) - offset) % 8 if k < present else 0 for k in range(MAX_INPUTS)]


def header_phase(header, k):
    """Strobe phase of input k in header word 0: inputs 0 to 3 in [27:16], 4 in [10:8] and 5 in [13:11]."""
    return field(header, 16 + 3 * k if k < 4 else 8 + 3 * (k - 4), 3)


def segment_offsets(log):
    offsets = {0: 0}
    for entry in log:
        offsets[entry["segment"]] = entry["offset"]
    return offsets


# Checks
def check_host_log(directory, check):
    expected = 0
    for line in (directory / "host.txt").read_text().splitlines():
        tokens = line.split()
        if tokens and tokens[0] in ACCESS_COMMANDS:
            expected += 1
        elif tokens and tokens[0] == "WR":
            expected += 2
        elif tokens and tokens[0] == "STREAM":
            expected += int(tokens[1])
        elif tokens and tokens[0] == "RL":
            expected += 1
    log = [e for e in host_log(directory) if e["command"] in ACCESS_COMMANDS]
    lost = [e for e in log if e["resp"] == "LOST"]
    if len(log) != expected:
        raise Failure(f"host log has {len(log)} accesses, host.txt {expected}")
    if any(e["resp"] == "TIMEOUT" for e in log):
        raise Failure("an access timed out")
    if lost and not check.get("allow_lost"):
        raise Failure(f"{len(lost)} accesses lost")
    if check.get("allow_lost") and check.get("need_lost") and not lost:
        raise Failure("the reset was meant to hit an access in flight, but none was lost")
    return f"{len(log)} accesses, {len(lost)} lost to a reset"


def check_strobe_regs(directory, check):
    params = params_of(directory)
    checked = 0
    for entry in host_log(directory):
        if entry["command"] == "RV" and entry["addr"] in STROBE_REGS and entry["resp"] == "OKAY":
            k = STROBE_REGS[entry["addr"]]
            phase = (int(params[f"phase{k}"][0]) - entry["offset"]) % 8
            expected = 0x100 | phase
            if entry["data"] & 0x107 != expected:
                raise Failure(f"STROBE of input {k} in reset period {entry['segment']} read {entry['data']:#x}, "
                              f"expected {expected:#x} (front-end phase {params[f'phase{k}'][0]}, "
                              f"release offset {entry['offset']})")
            checked += 1
    if checked < check.get("min_reads", 1):
        raise Failure(f"only {checked} STROBE reads to check")
    if check.get("require_shift") and all(e["offset"] % 8 == 0 for e in host_log(directory)):
        raise Failure("no reset moved the strobe phases, so the case checks nothing new")
    return f"{checked} STROBE reads"


def check_meas_sets(directory, check):
    params = params_of(directory)
    offsets = segment_offsets(host_log(directory))
    burst_list = bursts(directory)
    summary = []
    for group in check["groups"]:
        segment = group.get("segment", 0)
        memory, _ = memory_of(burst_list, segment)
        phases = phases_in_segment(params, offsets.get(segment, 0))
        for index in range(group["count"]):
            offset = (group.get("first_offset", 0) + index * MEAS_SET_BYTES) % check["ring_size"]
            words = ring_words(memory, check["ring_base"], check["ring_size"], offset, MEAS_SET_WORDS)
            sample = group["start"] + index * group["period"]
            sequence = group.get("first_sequence", 0) + index
            header = words[0]
            if field(header, 0, 8) != 0x4D:
                raise Failure(f"set {index} of segment {segment}: type {field(header, 0, 8):#x}")
            seen = [header_phase(header, k) for k in range(MAX_INPUTS)]
            if seen != phases:
                raise Failure(f"set {index} of segment {segment}: strobe phases {seen}, expected {phases}")
            if field(header, 32, 32) != sequence:
                raise Failure(f"set {index} of segment {segment}: sequence {field(header, 32, 32)}, expected {sequence}")
            if words[1] != sample or words[2] != 8 * sample:
                raise Failure(f"set {index} of segment {segment}: sample {words[1]} cycle {words[2]}, "
                              f"expected {sample} and {8 * sample}")
            if "tmark" in group:
                expected_flag, expected_tmark = group["tmark"][index]
                if field(header, 28, 1) != expected_flag or words[3] != expected_tmark:
                    raise Failure(f"set {index}: time mark flag {field(header, 28, 1)} value {words[3]}, "
                                  f"expected {expected_flag} and {expected_tmark}")
            for channel in group.get("idle_channels", []):
                record = words[4 + 4 * channel: 8 + 4 * channel]
                expected = [0, channel << 56, 0, 0]
                if record != expected:
                    raise Failure(f"set {index}: idle channel {channel} record "
                                  f"{[hex(w) for w in record]}, expected {[hex(w) for w in expected]}")
            for channel in group.get("active_channels", []):
                record = words[4 + 4 * channel: 8 + 4 * channel]
                if field(record[1], 56, 6) != channel or field(record[1], 62, 2) != 2:
                    raise Failure(f"set {index}: channel {channel} record word 1 {record[1]:#x} "
                                  "is not an active record of that channel")
        summary.append(f"{group['count']} sets in reset period {segment}")
    return ", ".join(summary)


def check_epoch_latency(directory, check):
    burst_list = bursts(directory)
    memory, written_at = memory_of(burst_list, check.get("segment", 0))
    base = check["ring_base"] + check.get("offset", 0)
    addresses = [base + 8 * k for k in range(MEAS_SET_WORDS)]
    missing = [a for a in addresses if a not in written_at]
    if missing:
        raise Failure(f"{len(missing)} words of the record set never written with OKAY")
    last = max(written_at[a] for a in addresses)
    figure = last - 8 * check["epoch_sample"]
    print(f"FIGURE epoch_to_memory_cycles {figure} (limit {check['limit']})")
    if figure > check["limit"]:
        raise Failure(f"measurement epoch in memory {figure} cycles after the epoch sample, limit {check['limit']}")
    return f"record set in memory {figure} cycles after the epoch sample"


def check_pps(directory, check):
    changes = [(int(t[0]), int(t[1])) for t in read_lines(directory / "pps_log.txt")]
    rises = [c for (c, v), (_, before) in zip(changes[1:], changes) if v == 1 and before == 0]
    falls = [c for (c, v), (_, before) in zip(changes[1:], changes) if v == 0 and before == 1]
    if changes and changes[0][1] == 1:
        raise Failure(f"pps high at cycle {changes[0][0]} right after reset")
    expected = [check["next"] + 1 + k * check["period"] for k in range(check["count"])]
    if rises[:len(expected)] != expected:
        raise Failure(f"pps rose at {rises[:len(expected) + 1]}, expected {expected}")
    for rise, fall in zip(rises, falls):
        if fall - rise != check["width"]:
            raise Failure(f"pps high for {fall - rise} cycles from {rise}, expected {check['width']}")
    if len(falls) < len(expected):
        raise Failure(f"pps fell {len(falls)} times, expected {len(expected)}")
    return f"{len(rises)} PPS pulses"


def check_irq(directory, check):
    changes = [(int(t[0]), int(t[1], 16)) for t in read_lines(directory / "irq_log.txt")]
    line = check["line"]
    highs = [c for c, v in changes if (v >> line) & 1]
    if check.get("high", True) and not highs:
        raise Failure(f"irq[{line}] never asserted")
    if not check.get("high", True) and highs:
        raise Failure(f"irq[{line}] asserted at cycle {highs[0]}")
    if "final" in check and (not changes or ((changes[-1][1] >> line) & 1) != check["final"]):
        raise Failure(f"irq[{line}] does not end at {check['final']}")
    return f"irq[{line}] {'asserted' if highs else 'quiet'}"


def check_rates_changed(directory, check):
    burst_list = bursts(directory)
    memory, _ = memory_of(burst_list, check.get("segment", 0))
    words = ring_words(memory, check["ring_base"], check["ring_size"], check.get("offset", 0), MEAS_SET_WORDS)
    unchanged = []
    for channel in check["channels"]:
        record = words[4 + 4 * channel: 8 + 4 * channel]
        code_rate = field(record[2], 32, 32)
        carr_rate = field(record[3], 0, 48)
        if code_rate == check["code_rate"] and carr_rate == check["carr_rate"] & ((1 << 48) - 1):
            unchanged.append(channel)
    if not check.get("expect_changed", True):
        changed = [ch for ch in check["channels"] if ch not in unchanged]
        if changed:
            raise Failure(f"channels {changed} show new rates before the apply sample")
        return f"{len(unchanged)} channels still at their start rates"
    if unchanged:
        raise Failure(f"channels {unchanged} still show their start rates on the apply sample")
    if "report_figure" in check:
        print(f"FIGURE dump_to_nco_cycles at most {check['report_figure']} (updates in force on dump sample + 84)")
    return f"{len(check['channels'])} channels show updated rates"


def check_time_reads(directory, check):
    """CYCLE_LO and SAMPLE_LO are read between the address handshake and the response."""
    checked = 0
    for entry in host_log(directory):
        if entry["command"] != "RV" or entry["resp"] != "OKAY":
            continue
        if entry["addr"] == 0x0108:
            low, high = entry["cycle"] - 300, entry["cycle"]
        elif entry["addr"] == 0x0100:
            low, high = (entry["cycle"] - 300) // 8, entry["cycle"] // 8
        else:
            continue
        if not low <= entry["data"] <= high:
            raise Failure(f"read of {entry['addr']:#06x} gave {entry['data']}, expected {low} to {high}")
        checked += 1
    if checked == 0:
        raise Failure("no cycle or sample count read")
    return f"{checked} counter reads"


def check_reads_by_segment(directory, check):
    checked = 0
    for entry in host_log(directory):
        if entry["command"] == "RV" and entry["addr"] == check["addr"] and entry["resp"] == "OKAY":
            expected = check["values"].get(str(entry["segment"]))
            if expected is not None and entry["data"] != expected:
                raise Failure(f"read of {check['addr']:#06x} at cycle {entry['cycle']} of reset period "
                              f"{entry['segment']} gave {entry['data']:#x}, expected {expected:#x}")
            checked += expected is not None
    segments = {e["segment"] for e in host_log(directory) if e["command"] == "RV" and e["addr"] == check["addr"]}
    if not all(int(s) in segments for s in check["values"]):
        raise Failure(f"reads of {check['addr']:#06x} missing in some reset period ({sorted(segments)})")
    return f"{checked} reads"


def check_reset_hit_master(directory, check):
    text = (directory / "axi_times.txt").read_text() if (directory / "axi_times.txt").exists() else ""
    drops = [line for line in text.splitlines() if line.startswith("# reset drops")]
    if not drops:
        raise Failure("the reset found no write in flight on the master port")
    return drops[0][2:]


def check_tracking(directory, check):
    """Tracked channels report phase lock or better and PLL lock in the given record set."""
    burst_list = bursts(directory)
    memory, _ = memory_of(burst_list, check.get("segment", 0))
    words = ring_words(memory, check["ring_base"], check["ring_size"], check.get("offset", 0), MEAS_SET_WORDS)
    lost = []
    for channel in check["channels"]:
        status = field(words[4 + 4 * channel + 3], 48, 16)
        if field(status, 0, 2) < 1 or not field(status, 2, 1):
            lost.append((channel, hex(status)))
    if lost:
        raise Failure(f"channels not in phase lock (channel, status): {lost}")
    return f"{len(check['channels'])} channels in phase lock"


def check_symbols(directory, check):
    """Symbol records in the ring, in write order: type, channel, increasing dump samples."""
    burst_list = [b for b in bursts(directory) if check["ring_base"] <= b["addr"] < check["ring_base"] + check["ring_size"]]
    words = []
    for burst in burst_list:
        if burst["resp"] == 0 and burst["segment"] == check.get("segment", 0):
            words.extend(burst["data"])
    if len(words) % 2:
        raise Failure(f"{len(words)} words in the symbol ring, not whole records")
    last = {}
    count = 0
    for index in range(0, len(words), 2):
        word = words[index]
        if check.get("monitor_entries") and field(word, 56, 8) == 0x43:
            continue
        if field(word, 56, 8) != 0x53:
            raise Failure(f"symbol record {index // 2} has type {field(word, 56, 8):#x}")
        channel = field(word, 48, 6)
        sample = field(word, 0, 48)
        if channel not in check["channels"]:
            raise Failure(f"symbol record {index // 2} from channel {channel}")
        if sample <= last.get(channel, -1):
            raise Failure(f"symbol of channel {channel} at sample {sample} after one at {last[channel]}")
        last[channel] = sample
        count += 1
    if count < check.get("min_count", 1):
        raise Failure(f"{count} symbols, expected at least {check.get('min_count', 1)}")
    return f"{count} symbols from channels {sorted(last)}"


def check_agc_seq(directory, check):
    reads = [e for e in host_log(directory) if e["command"] == "RV" and 0x0224 <= e["addr"] <= 0x02E4
             and (e["addr"] - 0x0224) % 0x40 == 0]
    if not reads:
        raise Failure("no AGC_SEQ read")
    for entry in reads:
        if entry["data"] < check["minimum"]:
            raise Failure(f"AGC_SEQ at {entry['addr']:#06x} reads {entry['data']}, expected at least {check['minimum']}")
    return f"{len(reads)} AGC_SEQ reads"


def check_read_at_least(directory, check):
    reads = [e for e in host_log(directory) if e["command"] == "RV" and e["addr"] == check["addr"]]
    if not reads:
        raise Failure(f"no read of {check['addr']:#06x}")
    for entry in reads:
        if entry["resp"] != "OKAY" or entry["data"] < check["minimum"]:
            raise Failure(f"{check['addr']:#06x} read {entry['data']} {entry['resp']}, expected at least {check['minimum']}")
    return f"{check['addr']:#06x} reads {reads[-1]['data']}"


def check_ring_bursts(directory, check):
    """Every burst lies inside the ring and does not run past its end."""
    base, size = check["ring_base"], check["ring_size"]
    count = 0
    for burst in bursts(directory):
        end = burst["addr"] + 8 * (burst["len"] + 1)
        if not base <= burst["addr"] < base + size:
            continue
        if end > base + size:
            raise Failure(f"burst at {burst['addr']:#x} of {burst['len'] + 1} beats runs past the ring end {base + size:#x}")
        count += 1
    if count == 0:
        raise Failure("no burst in the ring")
    return f"{count} bursts inside the ring"


def signed(value, width):
    value &= (1 << width) - 1
    return value - (1 << width) if value >> (width - 1) else value


def monitor_records(directory, ring_base, ring_size, segment=0):
    """Monitor records in the symbol ring, decoded from whole runs of entries 0 to 25 in write order."""
    sys.path.insert(0, str(REPO / "dv" / "tb"))
    from tbcase import load_localparams
    d = load_localparams("jnd_defs.vh")
    words = []
    for burst in bursts(directory):
        if burst["resp"] == 0 and burst["segment"] == segment and ring_base <= burst["addr"] < ring_base + ring_size:
            words.extend(burst["data"])
    records = []
    current = []
    for index in range(0, len(words) - 1, 2):
        word0, word1 = words[index], words[index + 1]
        if word0 >> d.MON_TYPE_LSB != d.REC_TYPE_MONITOR:
            continue
        entry = field(word0, d.MON_INDEX_LSB, 8)
        if entry == 0:
            current = []
        if entry != len(current):
            current = []
            continue
        current.append((word0, word1))
        if len(current) < d.MON_ENTRIES:
            continue
        header = current[0][1]
        sums = current[d.MON_ENTRY_DELAY0:d.MON_ENTRY_DELAY0 + d.MON_DELAYS]
        pll, sll, power, shape = (current[d.MON_ENTRY_PLL], current[d.MON_ENTRY_SLL], current[d.MON_ENTRY_POWER],
                                  current[d.MON_ENTRY_SHAPE])
        records.append(dict(
            seq=header >> d.MON_SEQ_LSB, n_end=field(current[0][0], 0, 48),
            channel=field(header, d.MON_HDR_CHANNEL_LSB, 6), gen=field(header, d.MON_HDR_GEN_LSB, 8),
            int_len=field(header, d.MON_HDR_LEN_LSB, 5), first=field(header, d.MON_HDR_FIRST, 1),
            pll_close=field(header, d.MON_HDR_PLL_CLOSE, 1), sll_close=field(header, d.MON_HDR_SLL_CLOSE, 1),
            flags=field(header, d.MON_HDR_FLAGS_LSB, d.MON_FLAGS_W), shift=field(header, d.MON_HDR_SHIFT_LSB, 5),
            chips=field(header, d.MON_HDR_CHIPS_LSB, 24),
            sr=[signed(w0, 48) for w0, _ in sums], si=[signed(w1, 48) for _, w1 in sums],
            sat=[field(w1, d.MON_DELAY_SAT, 1) for _, w1 in sums],
            pll_rate=signed(pll[0], 48), pll_phase=signed(pll[1], 48), tau=field(sll[0], 0, 32),
            e_p16=signed(field(sll[1], d.MON_SLL_EP_LSB, 16), 16), e_s16=signed(field(sll[1], d.MON_SLL_ES_LSB, 16), 16),
            m_p=field(power[0], 0, 48), m_off=field(power[1], 0, 48), asym=signed(shape[0], 48),
            phi_end=field(shape[1], 0, 48)))
        current = []
    return records


def check_model(directory, check):
    environment = dict(os.environ)
    model_path = str(REPO / "dv" / "model")
    environment["PYTHONPATH"] = model_path + os.pathsep + environment.get("PYTHONPATH", "")
    result = subprocess.run([sys.executable, "-m", "jndmodel.check", str(directory)], env=environment,
                            capture_output=True, text=True)
    sys.stdout.write(result.stdout)
    sys.stderr.write(result.stderr)
    if result.returncode != 0:
        raise Failure(f"model comparison failed (exit {result.returncode})")
    return "model comparison passed"


def check_dumps(directory, check):
    """Every dump the loop received, bit for bit against the model, and none missing."""
    sys.path.insert(0, str(REPO / "dv" / "tb"))
    import check_dumps as dump_checker
    channels = set(check["channels"]) if "channels" in check else None
    compared, mismatches, expected = dump_checker.compare(directory, channels=channels,
                                                          report=lambda text: print("MISMATCH " + text))
    if mismatches:
        raise Failure(f"{mismatches} dumps differ from the model ({compared} compared)")
    if compared < check.get("min_dumps", 1):
        raise Failure(f"only {compared} dumps compared, expected at least {check.get('min_dumps', 1)}")
    blanked = sum(record.blank_count for segment in expected.segments for channel, result in segment.channels.items()
                  if channels is None or channel in channels for record in result.dumps)
    if blanked < check.get("min_blanked", 0):
        raise Failure(f"the dumps carry {blanked} blanked samples, expected at least {check['min_blanked']}")
    return f"{compared} dumps equal to the model, {blanked} blanked samples counted"


def check_case_function(directory, check):
    """A check kept in the case definition itself, called as function(directory, check, this module)."""
    cases = REPO / "dv" / "tests" / "cases"
    definition = cases / f"{check['module']}.py"
    sys.dont_write_bytecode = True
    for path in (str(cases), str(REPO / "dv" / "tb")):
        if path not in sys.path:
            sys.path.insert(0, path)
    if not definition.exists():
        raise Failure(f"no case definition {definition.name}")
    spec = importlib.util.spec_from_file_location(f"case_{check['module']}", definition)
    module = importlib.util.module_from_spec(spec)
    spec.loader.exec_module(module)
    function = getattr(module, check["function"], None)
    if function is None:
        raise Failure(f"{definition.name} has no check {check['function']}")
    return function(directory, check, sys.modules[__name__])


CHECKS = {
    "host_log": check_host_log,
    "strobe_regs": check_strobe_regs,
    "meas_sets": check_meas_sets,
    "epoch_latency": check_epoch_latency,
    "pps": check_pps,
    "irq": check_irq,
    "rates_changed": check_rates_changed,
    "time_reads": check_time_reads,
    "ring_bursts": check_ring_bursts,
    "read_at_least": check_read_at_least,
    "agc_seq": check_agc_seq,
    "symbols": check_symbols,
    "tracking": check_tracking,
    "reads_by_segment": check_reads_by_segment,
    "reset_hit_master": check_reset_hit_master,
    "model": check_model,
    "dumps": check_dumps,
    "case": check_case_function,
}


def main():
    directory = Path(sys.argv[1])
    checks = json.loads((directory / "checks.json").read_text())
    if not checks:
        print("FAIL no checks listed")
        return 1
    failed = 0
    for check in checks:
        kind = check["kind"]
        try:
            if kind not in CHECKS:
                raise Failure("unknown check")
            print(f"PASS {kind}: {CHECKS[kind](directory, check)}")
        except Failure as failure:
            print(f"FAIL {kind}: {failure}")
            failed += 1
        except (OSError, ValueError, KeyError, IndexError) as error:
            print(f"FAIL {kind}: could not run ({type(error).__name__}: {error})")
            failed += 1
    print(f"{len(checks) - failed} checks passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
