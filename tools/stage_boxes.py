#!/usr/bin/env python3
"""Appends the black-box declarations to gatesyn's stage netlists."""

# gatesyn writes each stage as one gzip member with its own header comment,
# and eqcheck refuses a stage with bytes behind that member, so the boxes go
# inside the member and the header is kept as it was.

import re
import struct
import sys
import zlib
from pathlib import Path

BOX = re.compile(rb"(?:\(\*\s*blackbox\s*\*\)\s*)?module\s+([^\s(;]+).*?endmodule[^\n]*\n?", re.S)

FHCRC, FEXTRA, FNAME, FCOMMENT = 2, 4, 8, 16


def header_end(data):
    if data[:3] != b"\x1f\x8b\x08":
        return None
    flags = data[3]
    position = 10
    if flags & FEXTRA:
        position += 2 + struct.unpack("<H", data[position:position + 2])[0]
    for flag in (FNAME, FCOMMENT):
        if flags & flag:
            position = data.index(b"\0", position) + 1
    if flags & FHCRC:
        position += 2
    return position


def missing_boxes(text, boxes):
    """The boxes, less those the stage declares itself, as the top of a unit by parts does."""
    declared = set(re.findall(rb"^\s*module\s+([^\s(;]+)", text, re.M))
    found = [(match.group(1), match.group(0)) for match in BOX.finditer(boxes)]
    if not any(name in declared for name, _ in found):
        return boxes
    return b"".join(body for name, body in found if name not in declared)


def add_boxes(stage, boxes):
    data = stage.read_bytes()
    end = header_end(data)
    if end is None:
        stage.write_bytes(data + missing_boxes(data, boxes))
        return
    inflater = zlib.decompressobj(-zlib.MAX_WBITS)
    text = inflater.decompress(data[end:]) + inflater.flush()
    if len(inflater.unused_data) != 8:
        sys.exit(f"stage_boxes.py: {stage} is not a single gzip member")
    text += b"\n" + missing_boxes(text, boxes)
    header = bytearray(data[:end])
    if header[3] & FHCRC:
        header[3] &= ~FHCRC
        del header[-2:]
    deflater = zlib.compressobj(6, zlib.DEFLATED, -zlib.MAX_WBITS)
    body = deflater.compress(text) + deflater.flush()
    trailer = struct.pack("<II", zlib.crc32(text), len(text) & 0xFFFFFFFF)
    stage.write_bytes(bytes(header) + body + trailer)


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: stage_boxes.py BOXES STAGE.v...")
    boxes = Path(sys.argv[1]).read_bytes()
    for name in sys.argv[2:]:
        add_boxes(Path(name), boxes)


if __name__ == "__main__":
    main()
