#!/usr/bin/env python3
"""On-air bit streams for the transmitter test: blocks from py3gpp, then marker, header and scrambler."""
import argparse
import os
import sys

import numpy as np

from gen_enc_vectors import KPRIME, encode, to_words

sys.path.insert(0, os.path.join(os.path.dirname(os.path.abspath(__file__)), "..", "phy"))
from mgphy import onair  # noqa: E402

MARKER = 0xFF8C_9CDA_3708_A7AD
HDR_MASK = 0x9E37_79B9
IDLE = (0, 3, 0)


def header_word(rate, btype, size):
    u = [(rate >> 0) & 1, (rate >> 1) & 1, btype & 1, (btype >> 1) & 1, size & 1, (size >> 1) & 1]
    word = 0
    for j in range(32):
        c = u[0] ^ (u[1] & j) ^ (u[2] & (j >> 1)) ^ (u[3] & (j >> 2)) ^ (u[4] & (j >> 3)) ^ (u[5] & (j >> 4))
        word |= ((c & 1) ^ ((HDR_MASK >> j) & 1)) << j
    return word


def scrambler(n):
    state = [1] * 15
    out = np.zeros(n, int)
    for i in range(n):
        f = state[14] ^ state[13]
        out[i] = f
        state = [f] + state[:14]
    return out


def scramble(bits):
    return np.asarray(bits, int) ^ scrambler(len(bits))


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--blocks", type=int, default=60)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "tx_blocks.txt")
    with open(path, "w") as handle:
        handle.write(f"{MARKER:016x}\n")
        handle.write(f"{header_word(*IDLE):08x}\n")
        # idle codeblock as the physical-layer model sends it
        idle = onair.idle_block().bits("bpsk")
        assert np.array_equal(idle[:64], [(MARKER >> k) & 1 for k in range(64)])
        for word in to_words(idle[96:].astype(int)):
            handle.write(f"{word:016x}\n")
        for word in to_words(scrambler(4096)):
            handle.write(f"{word:016x}\n")
        handle.write(f"{args.blocks}\n")
        for _ in range(args.blocks):
            rate = int(rng.integers(0, 4))
            size = int(rng.integers(0, 3))
            btype = int(rng.integers(0, 3))
            info = rng.integers(0, 2, KPRIME[size])
            coded = [scramble(encode(info, rate, qm)) for qm in (1, 2)]
            info_words = to_words(info)
            ewords = len(coded[0]) // 64
            handle.write(f"{rate} {size} {btype} {len(info_words)} {ewords} {header_word(rate, btype, size):08x}\n")
            for word in info_words + to_words(coded[0]) + to_words(coded[1]):
                handle.write(f"{word:016x}\n")
    print(f"gen_tx_vectors: {args.blocks} blocks written to {path}")


if __name__ == "__main__":
    main()
