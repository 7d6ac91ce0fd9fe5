#!/usr/bin/env python3
# CRC-32 reference vectors from zlib

import argparse
import os
import random
import zlib


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=64)
    args = parser.parse_args()
    rng = random.Random(args.seed)
    os.makedirs(args.out, exist_ok=True)

    # Edge lengths first, then random ones up to a maximum frame on air
    lengths = [0, 1, 3, 4, 7, 8, 9, 60, 64, 2052]
    while len(lengths) < args.count:
        lengths.append(rng.randint(0, 2052))

    path = os.path.join(args.out, "crc_vectors.txt")
    with open(path, "w") as handle:
        handle.write(f"{len(lengths)}\n")
        for length in lengths:
            data = bytes(rng.getrandbits(8) for _ in range(length))
            handle.write(f"{length} {zlib.crc32(data):08x}\n")
            for start in range(0, length, 32):
                handle.write(data[start:start + 32].hex() + "\n")
    print(f"gen_crc_vectors: {len(lengths)} vectors in {path}")


if __name__ == "__main__":
    main()
