#!/usr/bin/env python3
# LDPC test vector generator

import argparse
import itertools
import os
import re
import sys

import numpy as np

import ldpc_model as model

MAX_ITER_CHOICES = [0, 1, 2, 3, 5, 30, 30, 30, 30, 31]


def parse_channel(text):
    """Es/N0 in dB, 'random' for uniform 6-bit LLRs, or 'clean' for saturated noiseless LLRs."""
    if text == "clean":
        return None
    if text == "random":
        return -np.inf
    return float(text)


def parse_kinds(text, channel):
    if text == "all":
        return [kind + (channel,) for kind in itertools.product(model.RATES, model.SIZES, model.MODULATIONS)]
    kinds = []
    for item in re.split(r"[,\s]+", text.strip()):
        kind, _, own = item.partition("@")
        rate, size, qm = (int(field) for field in kind.split(":"))
        kinds.append((rate, size, qm, parse_channel(own) if own else channel))
    return kinds


def words(bits):
    """Pack bits LSB first into 64-bit hex words."""
    bits = np.asarray(bits, np.uint64).reshape(-1, 64)
    values = (bits << np.arange(64, dtype=np.uint64)).sum(axis=1, dtype=np.uint64)
    return [f"{int(v):016x}" for v in values]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--kinds", default="all", help="'all' or a list of rate:size:qm[@esn0]")
    parser.add_argument("--count", type=int, default=1, help="blocks of each kind")
    parser.add_argument("--shuffle", action="store_true")
    parser.add_argument("--esn0", default="clean", help="Es/N0 in dB, 'random' or 'clean'")
    parser.add_argument("--scale", type=float, default=model.LLR_SCALE)
    parser.add_argument("--max-iter", default="30", help="iteration limit, or 'random' per block")
    parser.add_argument("--posterior-bits", type=int, default=8)
    parser.add_argument("--magnitude-bits", type=int, default=6)
    args = parser.parse_args()

    # Check the code parameters against py3gpp
    for line in model.check_facts():
        print("gen_vectors: " + line)

    rng = np.random.default_rng(args.seed)
    kinds = parse_kinds(args.kinds, parse_channel(args.esn0)) * args.count
    if args.shuffle:
        rng.shuffle(kinds)
    limits = [int(rng.choice(MAX_ITER_CHOICES)) if args.max_iter == "random" else int(args.max_iter) for _ in kinds]

    # Encode, transmit and decode one group of equal kinds and limits at a time
    results = [None] * len(kinds)
    for group in sorted(set(zip(kinds, limits)), key=str):
        (rate, size, qm, channel), limit = group
        slots = [i for i, key in enumerate(zip(kinds, limits)) if key == group]
        block = model.Block(rate, size, qm)
        decoder = model.Decoder(fixed=True, iterations=limit, posterior_bits=args.posterior_bits,
                                magnitude_bits=args.magnitude_bits)
        info = rng.integers(0, 2, (len(slots), block.kprime))
        sent = model.encode(info, rate, qm)
        llr = model.channel_llr(sent, qm, channel, rng, args.scale)
        bits, iterations, uncorrectable = decoder.decode(llr, block)
        for row, slot in enumerate(slots):
            results[slot] = (block, limit, info[row], sent[row], llr[row], bits[row], iterations[row],
                             uncorrectable[row])
        failed = int(np.count_nonzero((bits != info).any(axis=1) | uncorrectable))
        print(f"gen_vectors: rate {rate} K' {block.kprime} Qm {qm} E {block.e} channel {channel} max_iter {limit}: "
              f"{len(slots)} blocks, {failed} failed, {int(uncorrectable.sum())} uncorrectable, "
              f"mean iterations {iterations.mean():.2f}")

    # Write one line per block and one word per line
    os.makedirs(args.out, exist_ok=True)
    files = {name: open(os.path.join(args.out, name), "w") for name in
             ("blocks.txt", "llr.hex", "info.hex", "coded.hex", "decoded.hex")}
    for block, limit, info, sent, llr, bits, iterations, uncorrectable in results:
        circulants = 0 if block.rate == 0 else int((block.code.shift[: block.layers] >= 0).sum())
        files["blocks.txt"].write(f"{block.rate} {block.size} {block.qm} {block.e} {iterations} "
                                  f"{int(uncorrectable)} {circulants} {limit}\n")
        files["llr.hex"].writelines(f"{int(v) & 0x3f:02x}\n" for v in llr)
        files["info.hex"].writelines(w + "\n" for w in words(info))
        files["coded.hex"].writelines(w + "\n" for w in words(sent))
        files["decoded.hex"].writelines(w + "\n" for w in words(bits))
    for handle in files.values():
        handle.close()
    print(f"gen_vectors: wrote {len(results)} blocks to {args.out}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
