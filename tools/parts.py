#!/usr/bin/env python3
"""Netlist helpers for a unit laid out by parts."""

import argparse
import re
import sys

NAME = r"(\\\S+|[A-Za-z_][\w$]*)"
MODULE = re.compile(r"^\s*module\s+" + NAME, re.M)
ENDMODULE = re.compile(r"^\s*endmodule\b.*$", re.M)
INSTANCE = re.compile(r"^\s*" + NAME + r"\s+(#\s*\(.*?\)\s*)?" + NAME + r"\s*\(", re.M | re.S)
BOX_NOTE = re.compile(r"^// (\S+): (\S+) #\((.*)\)\s*$")
ASSIGNMENT = re.compile(r"\.(\w+)\((\d*)'(s?)([bodh])([0-9a-fA-F_]+)\)")
BASES = {"b": 2, "o": 8, "d": 10, "h": 16}
PORT = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):\d+\]\s+)?(\S+);", re.M)
CONNECTION = re.compile(r"\.(\w+)\((.*?)\)(?=\s*,\s*\.|\s*$)", re.S)
CONSTANT = re.compile(r"^\d*'[bodh]", re.I)
CELL_OUTPUTS = {"Y", "QN", "Q", "H", "L", "CON", "SN"}


def fail(message):
    sys.exit(f"parts.py: {message}")


def split_modules(text):
    modules = {}
    order = []
    position = 0
    while True:
        start = MODULE.search(text, position)
        if not start:
            return modules, order
        end = ENDMODULE.search(text, start.end())
        if not end:
            fail(f"module {start.group(1)} has no endmodule")
        name = start.group(1)
        if name in modules:
            fail(f"module {name} is defined twice")
        modules[name] = text[start.start():end.end()]
        order.append(name)
        position = end.end()


def read_text(path):
    with open(path) as handle:
        return handle.read()


def value_of(width, signed, base, digits):
    value = int(digits.replace("_", ""), BASES[base.lower()])
    bits = int(width) if width else 32
    if signed and value >> (bits - 1):
        value -= 1 << bits
    return value


def part_of(name, parts):
    for part in parts:
        if name == part or name.startswith(part + "__"):
            return part
    return None


def variants(args):
    """Print each boxed part of the top's netlist as its name there, its module and its parameters."""
    notes = {}
    for line in read_text(args.boxes).splitlines():
        note = BOX_NOTE.match(line)
        if note:
            notes[note.group(1)] = (note.group(2), [
                f"{name}={value_of(width, signed, base, digits)}"
                for name, width, signed, base, digits in ASSIGNMENT.findall(note.group(3))])

    found = {}
    for match in INSTANCE.finditer(read_text(args.netlist)):
        name = match.group(1)
        part = part_of(name, args.parts)
        if part is None:
            continue
        if match.group(2):
            fail(f"the instance {match.group(3)} of {name} has parameters")
        if name == part:
            found[name] = (part, [])
        elif name in notes and notes[name][0] == part:
            found[name] = notes[name]
        else:
            fail(f"{args.boxes} does not say which parameters {name} has")
    missing = [part for part in args.parts if all(module != part for module, _ in found.values())]
    if missing:
        fail(f"{args.netlist} has no instance of {' '.join(missing)}")
    for name in sorted(found):
        module, assignments = found[name]
        print(name, module, *assignments)


def cut(args):
    """Write the top and the modules below it, less the boxed ones, and print its cell count."""
    modules, order = split_modules(read_text(args.netlist))
    if args.top not in modules:
        fail(f"{args.netlist} has no module {args.top}")
    missing = [name for name in args.box if name not in modules]
    if missing:
        fail(f"{args.netlist} has no module {' '.join(missing)}")

    kept = set()
    pending = [args.top]
    while pending:
        name = pending.pop()
        if name in kept or name in args.box:
            continue
        kept.add(name)
        for match in INSTANCE.finditer(modules[name]):
            if match.group(1) in modules:
                pending.append(match.group(1))

    # The top may take the name of its RTL module, which its stages carry
    cells = 0
    with open(args.output, "w") as handle:
        for name in order:
            if name not in kept:
                continue
            body = modules[name]
            if name == args.top and args.rename and args.rename != name:
                if args.rename in modules:
                    fail(f"{args.netlist} has a module {args.rename} already")
                body = MODULE.sub(f"module {args.rename}", body, count=1)
            handle.write(body + "\n\n")
            cells += sum(1 for match in INSTANCE.finditer(modules[name]) if match.group(1) not in modules)
    print(cells)


def orphans(args):
    """Print the modules of parts that have an input bit on a net with no source in the routed top."""
    modules, order = split_modules(read_text(args.netlist))
    top = modules[args.top]
    module_of = dict(line.split()[:2] for line in read_text(args.parts_file).splitlines() if line.strip())
    directions = {}
    for name in module_of:
        if name not in modules:
            fail(f"{args.netlist} has no module {name}")
        for match in PORT.finditer(modules[name]):
            directions[(name, match.group(3))] = (match.group(1), int(match.group(2) or 0))

    # Sources: inputs of the top, part outputs and the output pins of cells
    sources = set()
    for match in PORT.finditer(top):
        if match.group(1) == "input":
            width = int(match.group(2) or 0)
            sources.update([match.group(3)] if not match.group(2) else
                           [f"{match.group(3)}[{index}]" for index in range(width + 1)])
    loads = []
    for match in INSTANCE.finditer(top):
        body = top[match.end():top.index(");", match.end())]
        for pin, connection in CONNECTION.findall(body):
            bits = [bit.strip() for bit in connection.strip().strip("{}").split(",") if bit.strip()]
            name = match.group(1)
            if name in module_of:
                if directions[(name, pin)][0] == "output":
                    sources.update(bits)
                else:
                    loads.extend((module_of[name], bit) for bit in bits)
            elif pin in CELL_OUTPUTS:
                sources.update(bits)
    found = sorted({module for module, bit in loads if bit not in sources and not CONSTANT.match(bit)})
    print(" ".join(found))


def join(args):
    """Join the top's netlist and those of the parts, each part under its name in the top."""
    top_text = read_text(args.top_netlist)
    modules, order = split_modules(top_text)
    with open(args.output, "w") as handle:
        handle.write(top_text.rstrip() + "\n\n")
        for item in args.parts:
            name, path = item.split("=", 1)
            if name in modules:
                fail(f"{args.top_netlist} defines the part {name}")
            part_modules, part_order = split_modules(read_text(path))
            if len(part_order) != 1:
                fail(f"{path} should hold one module, not {len(part_order)}")
            handle.write(MODULE.sub(f"module {name}", part_modules[part_order[0]], count=1) + "\n\n")


def main():
    parser = argparse.ArgumentParser()
    commands = parser.add_subparsers(dest="command", required=True)

    command = commands.add_parser("variants")
    command.add_argument("netlist")
    command.add_argument("boxes")
    command.add_argument("parts", nargs="+")
    command.set_defaults(run=variants)

    command = commands.add_parser("cut")
    command.add_argument("netlist")
    command.add_argument("output")
    command.add_argument("--top", required=True)
    command.add_argument("--box", action="append", default=[])
    command.add_argument("--rename")
    command.set_defaults(run=cut)

    command = commands.add_parser("orphans")
    command.add_argument("netlist")
    command.add_argument("parts_file")
    command.add_argument("--top", required=True)
    command.set_defaults(run=orphans)

    command = commands.add_parser("join")
    command.add_argument("output")
    command.add_argument("top_netlist")
    command.add_argument("parts", nargs="+", metavar="NAME=NETLIST")
    command.set_defaults(run=join)

    args = parser.parse_args()
    args.run(args)


if __name__ == "__main__":
    main()
