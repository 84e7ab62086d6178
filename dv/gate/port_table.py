#!/usr/bin/env python3
"""Checks a netlist's output ports against outputs.txt and writes the reset bench's checks: port_table.py NETLIST TABLE OUT."""

import re
import sys
from pathlib import Path

CLASSES = {"quiet": 0, "control": 0, "constant": 1, "payload": 1}
PORT = re.compile(r"^\s*(input|output|inout)\s+(?:wire\s+)?(?:\[(\d+):(\d+)\]\s*)?(\w+)\s*;")


def netlist_ports(path, top="jnd_top"):
    """Directions and widths from the declarations that follow the top's module line."""
    ports = {}
    inside = False
    with open(path) as handle:
        for number, line in enumerate(handle):
            if not inside:
                inside = re.match(rf"^\s*module\s+{top}\b", line) is not None
            else:
                match = PORT.match(line)
                if match:
                    direction, msb, lsb, name = match.groups()
                    width = abs(int(msb) - int(lsb)) + 1 if msb is not None else 1
                    ports[name] = (direction, width)
                elif re.match(r"^\s*(wire|reg|assign|endmodule)\b", line) or (ports and re.match(r"^\s*\w+\s+\\?\S+\s*\(", line)):
                    break
            if number > 100000:
                break
    if not ports:
        sys.exit(f"port_table.py: no ports of {top} found in {path}")
    return ports


def read_table(path):
    rows = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        words = line.split("#", 1)[0].split()
        if not words:
            continue
        if len(words) < 3 or words[2] not in CLASSES or len(words) != 3 + CLASSES[words[2]]:
            sys.exit(f"port_table.py: {path}:{number}: cannot read '{line}'")
        rows.append(dict(port=words[0], width=int(words[1]), kind=words[2], rule=words[3] if len(words) > 3 else None))
    return rows


def main():
    if len(sys.argv) != 4:
        sys.exit("usage: port_table.py NETLIST TABLE OUT")
    ports = netlist_ports(sys.argv[1])
    rows = read_table(sys.argv[2])
    outputs = {name: width for name, (direction, width) in ports.items() if direction == "output"}
    problems = []
    listed = {row["port"] for row in rows}
    for name in sorted(set(outputs) - listed):
        problems.append(f"output {name} of the netlist has no row in the table")
    for row in rows:
        if row["port"] not in outputs:
            problems.append(f"table row {row['port']} is not an output of the netlist")
        elif outputs[row["port"]] != row["width"]:
            problems.append(f"{row['port']} is {outputs[row['port']]} bits wide in the netlist, {row['width']} in the table")
        if row["kind"] == "payload" and row["rule"] not in listed:
            problems.append(f"{row['port']} is qualified by {row['rule']}, which has no row")
    if problems:
        for problem in problems:
            print(f"port_table.py: {problem}")
        sys.exit(1)

    macros = {"quiet": "GATE_QUIET", "control": "GATE_CONTROL", "constant": "GATE_CONSTANT", "payload": "GATE_PAYLOAD"}
    lines = [f"// Written by dv/gate/port_table.py from {Path(sys.argv[2]).name}"]
    for row in rows:
        arguments = row["port"] if row["rule"] is None else f"{row['port']}, {row['rule']}"
        lines.append(f"`{macros[row['kind']]}({arguments})")
    Path(sys.argv[3]).write_text("\n".join(lines) + "\n")
    counts = {kind: sum(row["kind"] == kind for row in rows) for kind in CLASSES}
    print(f"port_table.py: {len(outputs)} outputs of {len(ports)} ports, "
          + ", ".join(f"{count} {kind}" for kind, count in counts.items()))


if __name__ == "__main__":
    main()
