#!/usr/bin/env python3
"""Make decoder test blocks and their expected outputs.

Blocks are encoded and rate matched by py3gpp. Expected outputs come from a
fixed-point layered min-sum model written from the decoder specification.
"""
import argparse
import os

import numpy as np
from py3gpp.nrLDPCEncode import _load_basegraph, nrLDPCEncode
from py3gpp.nrRateMatchLDPC import nrRateMatchLDPC

SIZES = (512, 768, 1024)
MODULATIONS = {0: "BPSK", 1: "QPSK", 2: "DBPSK", 3: "DQPSK"}
P_MAX = 127
MAG_MAX = 63


class Code:
    """Base graph, lifting and block layout of one (rate, size) class."""

    def __init__(self, rate, size):
        self.rate, self.size = rate, size
        self.kprime = SIZES[size]
        self.bgn = 1 if rate == 3 else 2
        self.zc = 48 if self.bgn == 1 else 104
        self.kb = 22 if self.bgn == 1 else 10
        self.k = self.kb * self.zc
        self.e = {1: 2 * self.kprime, 2: 3 * self.kprime // 2, 3: 5 * self.kprime // 4}[rate]
        ils = 1 if self.bgn == 1 else 6
        base = _load_basegraph(ils, self.bgn).astype(int)
        self.shift = np.where(base >= 0, base % self.zc, -1)
        self.rows = 8 if self.bgn == 1 else 12

    def positions(self, qm):
        """Lifted position of every LLR in air order, as py3gpp rate matches it."""
        z = self.zc
        index = np.arange(2 * z, (self.shift.shape[1]) * z)
        index[(index >= self.kprime) & (index < self.k)] = -1
        d = index.reshape(-1, 1)
        return nrRateMatchLDPC(d, self.e, 0, "QPSK" if qm == 2 else "BPSK", 1).astype(int)

    def layers(self, positions):
        last_col = positions.max() // self.zc
        return max(4, last_col - self.kb + 1)


def encode(bits, rate, size, qm):
    code = Code(rate, size)
    segment = np.full((code.k, 1), -1, int)
    segment[: code.kprime, 0] = bits
    coded = nrLDPCEncode(segment, code.bgn)
    return nrRateMatchLDPC(coded, code.e, 0, "QPSK" if qm == 2 else "BPSK", 1).astype(int)


def normalize(value):
    return (3 * value) >> 2


def saturate(value):
    return np.clip(value, -P_MAX, P_MAX)


def decode(llrs, rate, size, qm, max_iter):
    """Fixed-point layered normalized min-sum, as the specification states it."""
    code = Code(rate, size)
    z = code.zc
    positions = code.positions(qm)
    layers = code.layers(positions)
    columns = code.kb + layers
    post = np.zeros(columns * z, int)
    post[positions] = llrs
    filler = np.zeros(columns * z, bool)
    filler[code.kprime : code.k] = True
    rows = []
    for m in range(layers):
        edges = []
        for n in range(columns):
            s = code.shift[m, n]
            if s < 0 or filler[n * z : (n + 1) * z].all():
                continue
            edges.append((n, n * z + (np.arange(z) + s) % z))
        rows.append(edges)
    messages = {}
    iterations, passed = max_iter, False
    for iteration in range(1, max_iter + 1):
        ok = True
        for m, edges in enumerate(rows):
            qs, p_signs = [], []
            for n, index in edges:
                p = post[index].copy()
                p[filler[index]] = P_MAX
                r_old = messages.get((m, n), np.zeros(z, int))
                qs.append(saturate(p - r_old))
                p_signs.append(p < 0)
            q = np.array(qs)
            mag = np.minimum(np.abs(q), MAG_MAX)
            order = np.argsort(mag, axis=0, kind="stable")
            min1 = np.take_along_axis(mag, order[:1], 0)[0]
            min2 = np.take_along_axis(mag, order[1:2], 0)[0] if len(edges) > 1 else np.full(z, MAG_MAX)
            first = order[0]
            parity = np.bitwise_xor.reduce(q < 0, axis=0)
            row_parity = np.zeros(z, bool)
            for e, (n, index) in enumerate(edges):
                magnitude = np.where(first == e, normalize(min2), normalize(min1))
                negative = parity ^ (q[e] < 0)
                r_new = np.where(negative, -magnitude, magnitude)
                p_new = saturate(q[e] + r_new)
                hard = p_new < 0
                if (hard != p_signs[e]).any():
                    ok = False
                row_parity ^= hard
                post[index] = p_new
                messages[(m, n)] = r_new
            if row_parity.any():
                ok = False
        if ok:
            iterations, passed = iteration, True
            break
    bits = (post[: code.kprime] < 0).astype(int)
    return bits, iterations, not passed


def words_of(bits):
    words = []
    for w in range(len(bits) // 64):
        value = 0
        for b in range(64):
            value |= int(bits[64 * w + b]) << b
        words.append(value)
    return words


def make_block(rng, rate, size, modulation, max_iter, snr_db, kind):
    kprime = SIZES[size]
    qm = 2 if modulation in (1, 3) else 1
    bits = rng.integers(0, 2, kprime)
    if rate == 0:
        sent = bits
    else:
        sent = encode(bits, rate, size, qm)
    if kind == "noise":
        llrs = rng.integers(-31, 32, sent.size)
    else:
        sigma = 10 ** (-snr_db / 20)
        y = (1 - 2 * sent) + sigma * rng.standard_normal(sent.size)
        llrs = np.clip(np.rint(8 * y), -31, 31).astype(int)
    if rate == 0:
        out, iterations, unc = (llrs < 0).astype(int), 0, False
    else:
        out, iterations, unc = decode(llrs, rate, size, qm, max(1, min(30, max_iter)))
    return dict(rate=rate, size=size, mod=modulation, max_iter=max_iter, llrs=llrs,
                sent=words_of(bits), words=words_of(out), iterations=iterations, unc=int(unc))


SCENARIOS = {
    # every class at high Es/N0, then at the waterfall, uncoded blocks between
    "smoke": lambda: [(r, s, m, 30, 8.0, "awgn") for r in (1, 2, 3) for s in (0, 1, 2) for m in (0, 1)]
    + [(0, s, m, 30, 8.0, "awgn") for s in (0, 1, 2) for m in (1, 2)]
    + [(r, s, 1, 30, {1: 1.0, 2: 3.0, 3: 5.0}[r], "awgn") for r in (1, 2, 3) for s in (0, 2)],
    # non-converging blocks at 30 iterations, one of every class
    "cycles": lambda: [(r, s, 1, 30, 0.0, "noise") for r in (1, 2, 3) for s in (0, 1, 2)],
    # rate 1/2 K' = 1024 at 30 iterations followed by uncoded K' = 512, twice
    "budget": lambda: [(1, 2, 1, 30, 0.0, "noise"), (0, 0, 1, 30, 8.0, "awgn")] * 2,
    # a long decode, then blocks for memory error injection
    "inject": lambda: [(1, 2, 1, 30, 0.0, "noise"), (1, 2, 1, 30, 8.0, "awgn"), (3, 2, 1, 30, 8.0, "awgn")],
    # more blocks than buffers while the output is held
    "busy": lambda: [(2, 0, 1, 30, 8.0, "awgn")] * 6,
    # mixed traffic for resets, backpressure and aborts
    "random": None,
    # a coded block stopped after 1 to 30 iterations, an uncoded block, and a
    # clean rate 4/5 block that fills the other buffer while the uncoded one
    # is read out
    "share": lambda: [block for rate in (1, 2, 3) for max_iter in range(1, 31)
                      for block in ((rate, 2, 0, max_iter, 0.0, "noise"), (0, 2, 0, 30, 8.0, "awgn"),
                                    (3, 2, 0, 30, 8.0, "awgn"))],
}


def random_scenario(rng, count):
    blocks = []
    for _ in range(count):
        rate = int(rng.integers(0, 4))
        size = int(rng.integers(0, 3))
        mod = int(rng.integers(0, 4))
        max_iter = int(rng.choice([1, 2, 5, 12, 30, 0, 31]))
        snr = float(rng.choice([0.5, 2.0, 4.0, 9.0]))
        blocks.append((rate, size, mod, max_iter, snr, "awgn"))
    return blocks


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--out", required=True)
    parser.add_argument("--scenario", default="smoke", choices=sorted(SCENARIOS))
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--count", type=int, default=24)
    args = parser.parse_args()
    rng = np.random.default_rng(args.seed)
    plan = random_scenario(rng, args.count) if args.scenario == "random" else SCENARIOS[args.scenario]()
    os.makedirs(args.out, exist_ok=True)
    path = os.path.join(args.out, "blocks.txt")
    with open(path, "w") as handle:
        handle.write(f"blocks {len(plan)}\n")
        for number, (rate, size, mod, max_iter, snr, kind) in enumerate(plan):
            block = make_block(rng, rate, size, mod, max_iter, snr, kind)
            handle.write(f"block {rate} {size} {mod} {max_iter} {len(block['llrs'])}\n")
            handle.write(" ".join(str(v) for v in block["llrs"]) + "\n")
            handle.write(f"expect {block['iterations']} {block['unc']} {len(block['words'])}\n")
            handle.write(" ".join(f"{w:016x}" for w in block["words"]) + "\n")
            handle.write(" ".join(f"{w:016x}" for w in block["sent"]) + "\n")
            print(f"block {number}: rate {rate} size {SIZES[size]} {MODULATIONS[mod]} max_iter {max_iter} "
                  f"{kind} {snr} dB: iterations {block['iterations']} uncorrectable {block['unc']} "
                  f"bit errors {sum(bin(a ^ b).count('1') for a, b in zip(block['words'], block['sent']))}",
                  flush=True)
    print(f"wrote {path}")


if __name__ == "__main__":
    main()
