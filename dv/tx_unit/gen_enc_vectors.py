#!/usr/bin/env python3
"""Encoder test vectors: random blocks and their rate-matched words from py3gpp."""
import argparse
import os

import numpy as np
from py3gpp.nrLDPCEncode import nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

KPRIME = {0: 512, 1: 768, 2: 1024}
RATE_FRACTION = {1: (1, 2), 2: (2, 3), 3: (4, 5)}
MODULATION = {1: "BPSK", 2: "QPSK"}


def code_setup(rate):
    """Base graph and lifting size as the on-air format fixes them for 1024-bit blocks."""
    if rate == 3:
        return 1, 48, 22
    return 2, 104, 10


def encode(info, rate, qm):
    kprime = len(info)
    if rate == 0:
        return np.asarray(info, int)
    bgn, zc, kb = code_setup(rate)
    num, den = RATE_FRACTION[rate]
    e = kprime * den // num
    segment = np.full((kb * zc, 1), -1, int)
    segment[:kprime, 0] = info
    coded = nrLDPCEncode(segment, bgn)
    return np.asarray(nrRateMatchLDPC(coded.astype(int), e, 0, MODULATION[qm], 1), int)


def to_words(bits):
    bits = np.asarray(bits, np.uint64).reshape(-1, 64)
    weights = np.left_shift(np.uint64(1), np.arange(64, dtype=np.uint64))
    return [int(np.bitwise_or.reduce(row * weights)) for row in bits]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--repeat", type=int, default=2)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)

    blocks = []
    for rep in range(args.repeat):
        for rate in range(4):
            for size in range(3):
                for qm in (1, 2):
                    kprime = KPRIME[size]
                    if rep == 0 and rate == 1 and size == 2:
                        info = np.full(kprime, qm - 1)
                    else:
                        info = rng.integers(0, 2, kprime)
                    blocks.append((rate, size, qm, info, encode(info, rate, qm)))
    order = rng.permutation(len(blocks))
    blocks = [blocks[i] for i in order]

    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "enc_blocks.txt")
    with open(path, "w") as handle:
        handle.write(f"{len(blocks)}\n")
        for rate, size, qm, info, coded in blocks:
            info_words = to_words(info)
            coded_words = to_words(coded)
            handle.write(f"{rate} {size} {qm} {len(info_words)} {len(coded_words)}\n")
            for word in info_words + coded_words:
                handle.write(f"{word:016x}\n")
    print(f"gen_enc_vectors: {len(blocks)} blocks written to {path}")


if __name__ == "__main__":
    main()
