#!/usr/bin/env python3
"""Symbol streams in the on-air format and the expected mg_dmp outputs."""
import argparse
import math
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1] / "phy"))
from mgphy.demapper import Demapper  # noqa: E402

MARKER = 0xFF8C9CDA3708A7AD
HDR_MASK = 0x9E3779B9
SYM_RADIUS = 2896
QPSK_LEVEL = 2048
LLR_UNIT = 0.375
HEADER_CLOCKS = 48
MODS = {"bpsk": (1, False), "qpsk": (2, False), "dbpsk": (1, True), "dqpsk": (2, True)}
MOD_CODE = {"bpsk": 0, "qpsk": 1, "dbpsk": 2, "dqpsk": 3}


# Tables, built from their rules in the specification
def mean_abs_ratio(gamma):
    return math.sqrt(2 / (math.pi * gamma)) * math.exp(-gamma / 2) + math.erf(math.sqrt(gamma / 2))


def raw_ratio(gamma):
    h = mean_abs_ratio(gamma)
    rho = h * h / (1 + 1 / gamma)
    return rho / (1 - rho)


def corr_entry(code):
    target = 10 ** ((code / 4 - 8) / 10)
    if target <= raw_ratio(1e-6):
        return 0
    low, high = 1e-6, 1e7
    for _ in range(200):
        mid = math.sqrt(low * high)
        low, high = (mid, high) if raw_ratio(mid) < target else (low, mid)
    return min(max(round(4 * (10 * math.log10(low) + 8)), 0), 255)


def scale_entry(code):
    gamma = 10 ** ((code / 4 - 8) / 10)
    return min(round(64 * 2 * gamma * mean_abs_ratio(gamma) / LLR_UNIT), 65535)


LOG2 = [round(256 * math.log2(1 + (i + 0.5) / 128)) for i in range(128)]
RECIP = [round(2 ** 24 / (128 + i + 0.5)) for i in range(128)]
CORR = [corr_entry(c) for c in range(256)]
FSCALE = [scale_entry(c) for c in range(256)]


def block_length(hdr):
    rate, size = hdr & 3, (hdr >> 4) & 3
    k = [512, 768, 1024, 1024][size]
    return [k, 2 * k, k + k // 2, k + k // 4][rate]


def header_bits(hdr):
    u = [(hdr >> i) & 1 for i in range(6)]
    bits = []
    for j in range(32):
        c = u[0]
        for i in range(5):
            c ^= u[i + 1] & ((j >> i) & 1)
        bits.append(c ^ ((HDR_MASK >> j) & 1))
    return bits


def scrambler(n):
    s = 0x7FFF
    out = []
    for _ in range(n):
        f = ((s >> 14) ^ (s >> 13)) & 1
        out.append(f)
        s = ((s << 1) | f) & 0x7FFF
    return out


def estimate(sum1, sum2, full, bpsk):
    """Es/N0 code, scale and shift from the component sums."""
    if sum1 == 0:
        return 0, 0, 1
    log_n = 9 if full else 5
    k1 = sum1.bit_length() - 1
    a = (sum1 << (47 - k1)) >> 32
    big_a = a * a
    e = 2 * (k1 - 15)
    power = (sum2 << (log_n + 4)) & ((1 << 48) - 1)
    aligned = (power >> e) if e >= 0 else ((power << -e) & ((1 << 48) - 1))
    aligned &= (1 << 34) - 1
    d = aligned - big_a if aligned > big_a else 1
    la, ld = big_a.bit_length() - 1, d.bit_length() - 1
    ia = ((big_a << (47 - la)) >> 40) & 127
    idd = ((d << (47 - ld)) >> 40) & 127
    log_ratio = (la - ld) * 256 + LOG2[ia] - LOG2[idd]
    code_raw = ((log_ratio * 3083 + 32768) >> 16) + 32
    code = CORR[min(max(code_raw, 0), 255)]
    esn0 = max(code - 12, 0) if bpsk else code
    p = FSCALE[code] * RECIP[(a >> 8) & 127]
    ls = p.bit_length() - 1
    p16 = (p << (47 - ls)) >> 32
    shift = k1 + 23 - log_n - (ls - 15)
    return esn0, p16, min(max(shift, 1), 34)


def sat(v, lo, hi):
    return min(max(v, lo), hi)


def soft_values(mod, cur, prev, rotation):
    """Soft values of one symbol, one per bit."""
    qm, diff = MODS[mod]
    if diff:
        if qm == 2:
            p, q = cur[0] + cur[1], cur[1] - cur[0]
            pp, qp = prev[0] + prev[1], prev[1] - prev[0]
            m0 = max(abs(pp + p), abs(qp + q))
            m1 = max(abs(pp + q), abs(qp - p))
            m2 = max(abs(pp - p), abs(qp - q))
            m3 = max(abs(pp - q), abs(qp + p))
            return [sat((max(m0, m1) - max(m2, m3)) >> 1, -32768, 32767),
                    sat((max(m0, m3) - max(m1, m2)) >> 1, -32768, 32767)]
        m0, m2 = abs(prev[0] + cur[0]), abs(prev[0] - cur[0])
        return [sat((m0 - m2) >> 1, -32768, 32767)]

    def neg(v):
        return 32767 if v == -32768 else -v
    i, q = cur
    if qm == 2:
        return [(i, q), (q, neg(i)), (neg(i), neg(q)), (neg(q), i)][rotation]
    return [i if rotation % 2 == 0 else neg(i)]


ROT_COS = [round(16384 * math.cos(2 * math.pi * i / 32)) for i in range(32)]
ROT_SIN = [round(16384 * math.sin(2 * math.pi * i / 32)) for i in range(32)]


def marker_reference(mod):
    """Marker reference c_k, oldest first, as (re, im) of +-1 (im 0 for one bit per symbol)."""
    m = [(MARKER >> j) & 1 for j in range(64)]
    if mod == "bpsk":
        return [(1 - 2 * b, 0) for b in m]
    if mod == "qpsk":
        return [(1 - 2 * m[2 * k], 1 - 2 * m[2 * k + 1]) for k in range(32)]
    if mod == "dbpsk":
        return [(1 - 2 * (sum(m[:k + 1]) & 1), 0) for k in range(64)]
    step = {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}
    points, q = [], 0
    for k in range(32):
        q = (q + step[(m[2 * k], m[2 * k + 1])]) % 4
        points.append([(1, 1), (-1, 1), (-1, -1), (1, -1)][q])
    return points


def turn(x, n, b):
    """Symbol turned by frequency bin b (0, +1, -1) at the free-running index n."""
    if b == 0:
        return x
    c, s = ROT_COS[n % 32], ROT_SIN[n % 32]
    if b == 1:
        re, im = x[0] * c + x[1] * s, x[1] * c - x[0] * s
    else:
        re, im = x[0] * c - x[1] * s, x[1] * c + x[0] * s
    return sat((re + 8192) >> 14, -32768, 32767), sat((im + 8192) >> 14, -32768, 32767)


def search(turned, reference, pair, threshold):
    """Segment metric of one window: found, rotation from bin 0, bin, metric and power."""
    cr = np.array([c[0] for c in reference], dtype=np.int64)
    ci = np.array([c[1] for c in reference], dtype=np.int64)
    metrics = []
    coherent = None
    for b in range(3):
        ur = np.array([u[0] for u in turned[b]], dtype=np.int64)
        ui = np.array([u[1] for u in turned[b]], dtype=np.int64)
        pr = ur * cr + ui * ci
        pi = ui * cr - ur * ci
        sr = np.abs(pr.reshape(-1, 8).sum(axis=1))
        si = np.abs(pi.reshape(-1, 8).sum(axis=1))
        larger, smaller = np.maximum(sr, si), np.minimum(sr, si)
        metrics.append(int(np.sum(larger + (smaller >> 2) + (smaller >> 3))))
        if b == 0:
            coherent = (int(pr.sum()), int(pi.sum()))
    x = turned[0]
    power = sum(v[0] * v[0] + v[1] * v[1] for v in x)
    best = max(metrics)
    found = best * best >= threshold * power and best > 0
    re, im = coherent
    if not pair:
        rotation = 1 if re < 0 else 0
    elif abs(re) >= abs(im):
        rotation = 2 if re < 0 else 0
    else:
        rotation = 3 if im < 0 else 1
    return found, rotation, metrics.index(best), best, power


def model(mod, symbols, threshold, flywheel, lock_drop, header_early=False, trk_slip_at=None):
    """Expected event stream of mg_dmp for a symbol list."""
    qm, diff = MODS[mod]
    events = []
    depth = 64 // qm
    reference = marker_reference(mod)
    turned = [[], [], []]
    state, rotation, count, misses = "search", 0, 0, 0
    locked = False
    trk_slipped = False
    prev = (0, 0)
    prev_valid = False
    use = (0, 0, 1)
    esn0_out = 0
    block = None
    for index, cur in enumerate(symbols):
        decided_header = False
        diff_soft = soft_values(mod, cur, prev, 0) if diff else None
        prev = cur
        for b, step in enumerate((0, 1, -1)):
            turned[b] = (turned[b] + [turn(cur, index, step)])[-depth:]

        if state in ("header", "body"):
            values = diff_soft if diff else soft_values(mod, cur, None, rotation)
            comps = [cur[0], cur[1]][:qm]
            for c in comps:
                if block["n"] < 512:
                    mag = min(abs(c), 16383)
                    block["s1"] += mag
                    block["s2"] += (mag * mag) >> 4
                    block["n"] += 1
                    if block["n"] == 32 and not prev_valid:
                        use = estimate(block["s1"], block["s2"], False, qm == 1)
                    if block["n"] == 512:
                        est = estimate(block["s1"], block["s2"], True, qm == 1)
                        esn0_out = est[0]
                        prev_valid = True
                        use = est
            if state == "header":
                for v in values:
                    quarter = sat(v >> 2, -8191, 8191)
                    if (HDR_MASK >> len(block["hdr_soft"])) & 1:
                        quarter = -quarter
                    block["hdr_soft"].append(quarter)
                count += qm
                if count == 32:
                    r = np.array(block["hdr_soft"], dtype=np.int64)
                    x = r.copy()
                    for _ in range(5):
                        x = np.concatenate([x[0::2] + x[1::2], x[0::2] - x[1::2]])
                    mags = np.abs(x)
                    best = int(np.argmax(mags))
                    hdr = (best << 1) | (1 if x[best] < 0 else 0)
                    total = int(np.sum(np.abs(r)))
                    readable = total > 0 and 2 * int(mags[best]) >= total and (hdr >> 4) != 3
                    block.update(hdr=hdr, readable=readable, esn0=use[0], scale=use[1],
                                 shift=use[2], length=block_length(hdr), bits=0)
                    state, count = "body", 0
                    block["decode_at"] = index
                    if header_early:
                        # Decide at once when the decoder finishes before the next symbol
                        if block["readable"]:
                            events.append(("H", block["hdr"], block["esn0"]))
                        else:
                            locked = False
                            events.append(("M", 0))
                            state, count = "search", 0
                            prev_valid = False
                            decided_header = True
            elif state == "body":
                if block["bits"] == 0 and block.get("decode_at") is not None:
                    # header decision lands before the first body LLR leaves
                    if block["readable"] and not header_early:
                        events.append(("H", block["hdr"], block["esn0"]))
                    if block["readable"]:
                        if (block["hdr"] >> 2) & 3 != 3:
                            events.append(("B", block["hdr"], block["esn0"], block["length"]))
                            block["announced"] = True
                    else:
                        locked = False
                        events.append(("M", 0))
                        state, count = "search", 0
                        prev_valid = False
                    block["decode_at"] = None
                if state == "body":
                    for v in values:
                        if block.get("announced"):
                            f = block["scrambler"][block["bits"]]
                            product = v * block["scale"]
                            llr = sat((product + (1 << (block["shift"] - 1))) >> block["shift"], -31, 31)
                            events.append(("L", -llr if f else llr))
                        block["bits"] += 1
                    if block["bits"] == block["length"]:
                        if block.get("announced"):
                            events.append(("E",))
                        state, count = "marker", 0
        elif state == "marker":
            count += qm

        # A slip of the carrier loop after this symbol is seen before its marker decision
        if trk_slip_at is not None and index == trk_slip_at:
            trk_slipped = True

        # Marker decision at this symbol
        if state in ("search", "marker") and not decided_header:
            if len(turned[0]) == depth:
                hit, best_rot = search(turned, reference, qm == 2, threshold)[:2]
            else:
                hit, best_rot = False, 0
            start_block = False
            if state == "search" and hit:
                start_block = True
                rotation = 0 if diff else best_rot
                misses = 0
                trk_slipped = False
                if not locked:
                    locked = True
                    events.append(("M", 1))
            elif state == "marker" and count == 64:
                slipped_before = trk_slipped
                trk_slipped = False
                if hit:
                    # A new rotation at the marker is a slip unless mg_trk reported one
                    if not diff and best_rot != rotation and not slipped_before:
                        events.append(("S",))
                    start_block = True
                    rotation = 0 if diff else best_rot
                    misses = 0
                elif misses + 1 >= max(flywheel, 1):
                    state, count, misses = "search", 0, 0
                    prev_valid = False
                    locked = False
                    events.append(("M", 0))
                else:
                    start_block = True
                    misses += 1
            if start_block:
                state, count = "header", 0
                block = {"s1": 0, "s2": 0, "n": 0, "hdr_soft": [], "decode_at": None,
                         "announced": False, "scrambler": scrambler(2048)}

        # Loss of tracker lock after this symbol
        if lock_drop is not None and index == lock_drop:
            if state == "body" and block is not None and block.get("announced"):
                events.append(("A",))
            if locked:
                events.append(("M", 0))
                locked = False
            state, count = "search", 0
            prev_valid = False
            trk_slipped = False
    return events, esn0_out


def write_loads(args, ints, headers, marker_ends):
    """Expected carrier load of every marker, from the demapper of the floating-point model.

    The bin is the one the segment metric picks, the estimate is the model's over the
    same window. The tolerances cover the angle unit and the 2^-16 turn resolution.
    """
    qm = MODS[args.mod][0]
    depth = 64 // qm
    header_symbols = 32 // qm
    reference = marker_reference(args.mod)
    model = Demapper(args.mod)
    steps = 2 if qm == 1 else 4
    freq_tolerance = 2.0e-5
    phase_tolerance = 2.0e-3
    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    lines = []
    worst_truth = 0.0
    for end, hdr in zip(marker_ends, headers):
        window = ints[end - depth + 1:end + 1]
        turned = [[turn(x, end - depth + 1 + k, b) for k, x in enumerate(window)]
                  for b in (0, 1, -1)]
        found, _, b, metric, power = search(turned, reference, qm == 2, args.threshold)
        model.history = [complex(x[0], x[1]) for x in window]
        frequency, phase = model.estimate(b)
        rotation = int(np.round(phase / (2 * np.pi) * steps)) % steps
        worst_truth = max(worst_truth, abs(frequency - args.freq))
        refine = 1 if hdr == 0x0C else 0
        lines.append(f"{end + header_symbols + 5} {round(frequency * 2 ** 32)} "
                     f"{round((phase / (2 * np.pi)) % 1.0 * 2 ** 32)} {rotation} {refine} {hdr} "
                     f"{int(found)}")
        print(f"marker at {end}: bin {b}, metric {metric * metric / (64 * power):.3f}, "
              f"model frequency {frequency:+.6f}, phase {phase / (2 * np.pi):+.4f} turn, "
              f"rotation {rotation}")
    with open(out / "symbols.txt", "w") as f:
        for i, q in ints:
            f.write(f"{i} {q}\n")
    with open(out / "loads.txt", "w") as f:
        f.write(f"{len(lines)} {round(freq_tolerance * 2 ** 32)} "
                f"{round(phase_tolerance * 2 ** 32)}\n")
        f.write("\n".join(lines) + "\n")
    with open(out / "info.txt", "w") as f:
        f.write(f"{len(ints)} 0 {MOD_CODE[args.mod]} {args.threshold} {args.flywheel} -1 -1 -1 0\n")
    with open(out / "events.txt", "w"):
        pass
    with open(out / "events_after_reset.txt", "w"):
        pass
    print(f"gen_dmp_vectors: {args.mod}, {len(headers)} markers, {len(ints)} symbols, "
          f"offset {args.freq} cycle per symbol, worst model error {worst_truth:.6f}")
    # The model spreads 0.0019 cycle per symbol over one marker at 3 dB
    if worst_truth > 5 * 0.0019:
        sys.exit(f"model estimate {worst_truth:.4f} cycle per symbol off the offset")


def main():
    p = argparse.ArgumentParser()
    p.add_argument("--out", required=True)
    p.add_argument("--mod", choices=list(MODS), default="qpsk")
    p.add_argument("--blocks", type=int, default=6)
    p.add_argument("--headers", default="", help="comma-separated 6-bit header values")
    p.add_argument("--esn0", type=float, default=20.0)
    p.add_argument("--rotation", type=int, default=0,
                   help="phase ambiguity at the start, in quarter turns (half turns in BPSK)")
    p.add_argument("--turn-at", type=int, default=-1, help="symbol of one more ambiguity step")
    p.add_argument("--trk-slip-at", type=int, default=-1,
                   help="symbol after which mg_trk reports a slip of its own")
    p.add_argument("--lead", type=int, default=40, help="random symbols before the first marker")
    p.add_argument("--spoil-marker", type=int, default=-1, help="block whose marker is garbled")
    p.add_argument("--reset-at", type=int, default=-1, help="symbol after which the DUT is reset")
    p.add_argument("--spoil-header", type=int, default=-1, help="block whose header is zeroed")
    p.add_argument("--threshold", type=int, default=32)
    p.add_argument("--flywheel", type=int, default=2)
    p.add_argument("--lock-drop", type=int, default=-1, help="symbol after which lock drops")
    p.add_argument("--lock-drop-header", type=int, default=-1,
                   help="block after whose last header symbol lock drops")
    p.add_argument("--gap", type=int, default=19, help="clocks per symbol in the testbench")
    p.add_argument("--seed", type=int, default=1)
    p.add_argument("--held", action="store_true",
                   help="carrier loop held: expect a load from every marker found by the search")
    p.add_argument("--freq", type=float, default=0.0, help="carrier offset, cycles per symbol")
    p.add_argument("--phase", type=float, default=0.0, help="carrier phase at symbol 0, turns")
    p.add_argument("--zeros", default="",
                   help="comma-separated START:LENGTH runs of symbols replaced by exact zeros")
    args = p.parse_args()
    header_early = args.gap > HEADER_CLOCKS

    rng = np.random.default_rng(args.seed)
    qm, diff = MODS[args.mod]
    if args.headers:
        headers = [int(h, 0) for h in args.headers.split(",")]
    else:
        headers = []
        for _ in range(args.blocks):
            btype = int(rng.integers(0, 4))
            rate = 0 if btype == 3 else int(rng.integers(0, 4))
            size = 0 if btype == 3 else int(rng.integers(0, 3))
            headers.append((size << 4) | (btype << 2) | rate)

    # Bits on air
    air = [int(b) for b in rng.integers(0, 2, args.lead * qm)]
    info = []
    marker_ends = []
    for k, hdr in enumerate(headers):
        marker_ends.append((len(air) + 64) // qm - 1)
        if k == args.lock_drop_header:
            args.lock_drop = (len(air) + 64 + 32) // qm - 1
        marker = [(MARKER >> j) & 1 for j in range(64)]
        if k == args.spoil_marker:
            marker = [b ^ int(r) for b, r in zip(marker, rng.integers(0, 2, 64))]
        hbits = header_bits(hdr)
        if k == args.spoil_header:
            hbits = [int(b) for b in rng.integers(0, 2, 32)]
            hbits[:16] = [0] * 16
        length = block_length(hdr) if (hdr >> 4) != 3 else 512
        data = [0] * length if (hdr >> 2) & 3 == 3 else [int(b) for b in rng.integers(0, 2, length)]
        info.append(data)
        scr = scrambler(length)
        air += marker + hbits + [d ^ s for d, s in zip(data, scr)]
    air += [int(b) for b in rng.integers(0, 2, 64 * qm)]

    # Map
    symbols = []
    d, m = 0, 0
    for i in range(0, len(air), qm):
        b = air[i:i + qm]
        if args.mod == "bpsk":
            z = complex(SYM_RADIUS * (1 - 2 * b[0]), 0)
        elif args.mod == "qpsk":
            z = complex(QPSK_LEVEL * (1 - 2 * b[0]), QPSK_LEVEL * (1 - 2 * b[1]))
        elif args.mod == "dbpsk":
            d ^= b[0]
            z = complex(SYM_RADIUS * (1 - 2 * d), 0)
        else:
            m = (m + {(0, 0): 0, (0, 1): 1, (1, 1): 2, (1, 0): 3}[(b[0], b[1])]) % 4
            z = SYM_RADIUS * np.exp(1j * (np.pi / 4 + np.pi / 2 * m))
        symbols.append(z)
    symbols = np.array(symbols)
    quarter = 1 if qm == 2 else 2
    turns = np.full(len(symbols), args.rotation * quarter)
    if args.turn_at >= 0:
        turns[args.turn_at:] += quarter
    symbols = symbols * (1j ** turns)
    index = np.arange(len(symbols))
    symbols = symbols * np.exp(2j * np.pi * (args.freq * index + args.phase))
    n0 = SYM_RADIUS ** 2 * 10 ** (-args.esn0 / 10)
    symbols = symbols + np.sqrt(n0 / 2) * (rng.standard_normal(len(symbols))
                                           + 1j * rng.standard_normal(len(symbols)))
    ints = [(int(sat(round(z.real), -32768, 32767)), int(sat(round(z.imag), -32768, 32767)))
            for z in symbols]

    # Cut the channel, which delivers exact zeros
    for run in filter(None, args.zeros.split(",")):
        start, length = (int(v, 0) for v in run.split(":"))
        if start + length > len(ints):
            sys.exit(f"zero run {run} ends past the {len(ints)} symbols")
        ints[start:start + length] = [(0, 0)] * length
        print(f"gen_dmp_vectors: exact zeros at symbols {start} to {start + length - 1}")

    if args.held:
        write_loads(args, ints, headers, marker_ends)
        return

    lock_drop = args.lock_drop if args.lock_drop >= 0 else None
    trk_slip_at = args.trk_slip_at if args.trk_slip_at >= 0 else None
    events, esn0_out = model(args.mod, ints, args.threshold, args.flywheel, lock_drop, header_early,
                             trk_slip_at)
    if args.reset_at >= 0:
        # After a reset the unit starts afresh on the remaining symbols
        after, esn0_out = model(args.mod, ints[args.reset_at + 1:], args.threshold, args.flywheel,
                                None, header_early)
    else:
        after = []

    out = pathlib.Path(args.out)
    out.mkdir(parents=True, exist_ok=True)
    with open(out / "symbols.txt", "w") as f:
        for i, q in ints:
            f.write(f"{i} {q}\n")
    with open(out / "events.txt", "w") as f:
        for e in events:
            f.write(" ".join(str(x) for x in e) + "\n")
    with open(out / "events_after_reset.txt", "w") as f:
        for e in after:
            f.write(" ".join(str(x) for x in e) + "\n")
    with open(out / "info.txt", "w") as f:
        f.write(f"{len(ints)} {len(events)} {MOD_CODE[args.mod]} {args.threshold} {args.flywheel} "
                f"{lock_drop if lock_drop is not None else -1} {esn0_out} {args.reset_at} "
                f"{len(after)} {args.trk_slip_at}\n")

    # Check the model's slips against the turn applied
    slips = sum(1 for e in events if e[0] == "S")
    if args.turn_at >= 0 and trk_slip_at is None and not diff and args.reset_at < 0 and slips != 1:
        sys.exit(f"model gives {slips} slips for the turn at symbol {args.turn_at}")

    # The model must reproduce the sent bits where the noise allows it
    wrong = 0
    llrs = [e[1] for e in events if e[0] == "L"]
    sent = [b for k, hdr in enumerate(headers) if (hdr >> 2) & 3 != 3 for b in info[k]]
    if args.esn0 >= 15 and lock_drop is None and args.reset_at < 0 and args.spoil_marker < 0 and args.spoil_header < 0 \
            and args.turn_at < 0:
        # Trailing filler may pass for one more block after the last one
        if len(llrs) < len(sent):
            sys.exit(f"model gave {len(llrs)} LLRs for {len(sent)} sent bits")
        wrong = sum((l < 0) != bool(b) for l, b in zip(llrs, sent))
        if wrong:
            sys.exit(f"model decodes {wrong} bits wrong at {args.esn0} dB")
    print(f"gen_dmp_vectors: {args.mod}, {len(headers)} blocks, {len(ints)} symbols, "
          f"{len(events)} events, {len(llrs)} LLRs, {slips} slips, Es/N0 {args.esn0} dB, "
          f"esn0 code {esn0_out}")


if __name__ == "__main__":
    main()
