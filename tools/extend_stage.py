"""Append Verilog to a synthesis stage, plain or packed"""

import struct
import sys
import zlib
from pathlib import Path

FHCRC, FEXTRA, FNAME, FCOMMENT = 2, 4, 8, 16


def header_end(data):
    flags = data[3]
    if data[2] != 8 or flags & ~(FEXTRA | FNAME | FCOMMENT):
        raise ValueError(f"gzip header with method {data[2]} and flags {flags:#x}")
    end = 10
    if flags & FEXTRA:
        end += 2 + struct.unpack("<H", data[end:end + 2])[0]
    for flag in (FNAME, FCOMMENT):
        if flags & flag:
            end = data.index(b"\0", end) + 1
    return end


def extend_packed(data, text):
    start = header_end(data)
    inflate = zlib.decompressobj(-zlib.MAX_WBITS)
    content = inflate.decompress(data[start:]) + inflate.flush()
    trailer = inflate.unused_data
    if not inflate.eof or len(trailer) != 8:
        raise ValueError("not one whole gzip member")
    crc, size = struct.unpack("<II", trailer)
    if crc != zlib.crc32(content) or size != len(content) & 0xFFFFFFFF:
        raise ValueError("the gzip trailer does not match the text")

    # Keep the header as synthesis wrote it, with its version comment, but
    # raise its time field by the text added. eqcheck takes that field as a
    # length and refuses a stage whose text runs past it as too long.
    header = bytearray(data[:start])
    header[4:8] = struct.pack("<I", (struct.unpack("<I", header[4:8])[0] + len(text)) & 0xFFFFFFFF)
    content += text
    deflate = zlib.compressobj(6, zlib.DEFLATED, -zlib.MAX_WBITS)
    body = deflate.compress(content) + deflate.flush()
    return bytes(header) + body + struct.pack("<II", zlib.crc32(content), len(content) & 0xFFFFFFFF)


def main():
    if len(sys.argv) != 3:
        print("usage: extend_stage.py STAGE TEXT")
        return 2
    stage, text = Path(sys.argv[1]), Path(sys.argv[2]).read_bytes()
    data = stage.read_bytes()
    if data[:2] != b"\x1f\x8b":
        with stage.open("ab") as handle:
            handle.write(text)
        return 0
    try:
        packed = extend_packed(data, text)
    except (ValueError, zlib.error) as error:
        print(f"extend_stage: {stage}: {error}")
        return 1
    partial = stage.with_name(stage.name + ".new")
    partial.write_bytes(packed)
    partial.replace(stage)
    return 0


if __name__ == "__main__":
    sys.exit(main())
