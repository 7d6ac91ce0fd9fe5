#!/usr/bin/env python3
"""Frames and the blocks they must become on air, for the framing loopback test."""
import argparse
import os
import random
import zlib

MAC_WORDS = 20
PEER_ADDR = 0x5A3C


def words_of(data):
    data = data + bytes(-len(data) % 8)
    return [int.from_bytes(data[i:i + 8], "little") for i in range(0, len(data), 8)]


def header_word(session, ftype, seq, length, addr):
    return session | (ftype << 4) | (seq << 8) | (length << 16) | (addr << 32)


def size_class(remaining):
    if remaining > 96:
        return 2, 16
    if remaining > 64:
        return 1, 12
    return 0, 8


def frame_blocks(hdr, payload, rate):
    body = hdr.to_bytes(8, "little") + payload
    air = body + zlib.crc32(body).to_bytes(4, "little")
    blocks = []
    first = True
    while air:
        size, nwords = size_class(len(air)) if len(air) <= 128 else (2, 16)
        chunk, air = air[:nwords * 8], air[nwords * 8:]
        btype = 0 if first else 1
        blocks.append(((size << 4) | (btype << 2) | rate, words_of(chunk + bytes(nwords * 8 - len(chunk)))))
        first = False
    return blocks


def control_blocks(words, rate):
    blocks = []
    for start in range(0, len(words), 15):
        chunk = words[start:start + 15]
        chunk = chunk + [0] * (15 - len(chunk))
        raw = b"".join(w.to_bytes(4, "little") for w in chunk)
        crc = zlib.crc32(raw)
        all_words = chunk + [crc]
        beats = [all_words[2 * b] | (all_words[2 * b + 1] << 32) for b in range(8)]
        blocks.append(((0 << 4) | (2 << 2) | rate, beats))
    return blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--frames", type=int, default=24)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    lengths = [0, 1, 4, 5, 8, 116, 117, 2036, 2040, 2039, 120, 52]
    while len(lengths) < args.frames:
        lengths.append(rng.randint(0, 2040))
    rate = 1
    mac = [rng.getrandbits(32) | 0x2000_0000 for _ in range(MAC_WORDS)]

    frames, expected = [], control_blocks(mac, rate)
    for index, length in enumerate(lengths):
        payload = bytes(rng.getrandbits(8) for _ in range(length))
        session, ftype, seq = rng.randrange(16), rng.randrange(2), index & 0xFF
        hdr = header_word(session, ftype, seq, length, PEER_ADDR)
        frames.append((session, ftype, seq, length, words_of(payload)))
        expected += frame_blocks(hdr, payload, rate)

    with open(os.path.join(args.out, "mac_words.txt"), "w") as handle:
        handle.write(f"{len(mac)}\n")
        handle.writelines(f"{w:08x}\n" for w in mac)
    with open(os.path.join(args.out, "frames.txt"), "w") as handle:
        handle.write(f"{len(frames)}\n")
        for session, ftype, seq, length, words in frames:
            handle.write(f"{session} {ftype} {seq} {length} {len(words)}\n")
            handle.writelines(f"{w:016x}\n" for w in words)
    with open(os.path.join(args.out, "blocks.txt"), "w") as handle:
        handle.write(f"{len(expected)}\n")
        for hdr, beats in expected:
            handle.write(f"{hdr} {len(beats)}\n")
            handle.writelines(f"{w:016x}\n" for w in beats)
    print(f"gen_cs_vectors: {len(frames)} frames, {len(expected)} blocks in {args.out}")


if __name__ == "__main__":
    main()
