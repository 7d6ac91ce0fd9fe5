#!/usr/bin/env python3
# LDPC decoder model frame error rate

import argparse
import sys
import time

import numpy as np
from py3gpp.nrLDPCDecode import nrLDPCDecode

import ldpc_model as model


def crossing(points, blocks, target=1e-2):
    """Interpolate the Es/N0 at which the FER falls through the target, taking no errors as half of one."""
    for (x0, y0), (x1, y1) in zip(points, points[1:]):
        if y0 >= target > y1:
            y1 = max(y1, 0.5 / blocks)
            return x0 + (x1 - x0) * (np.log(y0) - np.log(target)) / (np.log(y0) - np.log(y1))
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--esn0", default="0.75:2.01:0.25", help="start:stop:step in dB")
    parser.add_argument("--blocks", type=int, default=400)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--rate", type=int, default=1)
    parser.add_argument("--size", type=int, default=2)
    parser.add_argument("--qm", type=int, default=2)
    parser.add_argument("--scale", type=float, default=model.LLR_SCALE)
    parser.add_argument("--iterations", type=int, default=30)
    parser.add_argument("--posterior-bits", type=int, default=8)
    parser.add_argument("--magnitude-bits", type=int, default=6)
    parser.add_argument("--norm-offset", type=int, default=0, help="rounding term of floor((3m + offset) / 4)")
    parser.add_argument("--crosscheck", type=int, default=0, help="blocks per point also decoded by py3gpp")
    args = parser.parse_args()

    start, stop, step = (float(v) for v in args.esn0.split(":"))
    points = np.arange(start, stop, step)
    block = model.Block(args.rate, args.size, args.qm)
    rng = np.random.default_rng(args.seed)
    decoders = {
        "float": (model.Decoder(iterations=args.iterations), False),
        "float 6-bit in": (model.Decoder(iterations=args.iterations), True),
        "fixed": (model.Decoder(fixed=True, iterations=args.iterations, posterior_bits=args.posterior_bits,
                                magnitude_bits=args.magnitude_bits, norm_offset=args.norm_offset), True),
    }
    print(f"fer: rate {args.rate} K' {block.kprime} Qm {args.qm} E {block.e}, {args.blocks} blocks per point, "
          f"LLR scale {args.scale}, {args.iterations} iterations, "
          f"{args.posterior_bits}-bit posteriors, {args.magnitude_bits}-bit magnitudes, norm offset {args.norm_offset}")

    # Encode once and reuse the codewords at every point
    info = rng.integers(0, 2, (args.blocks, block.kprime))
    sent = model.encode(info, args.rate, args.qm)

    curves = {name: [] for name in decoders}
    print(f"{'Es/N0':>6} " + " ".join(f"{name + ' FER':>18} {'iter':>5}" for name in decoders)
          + f" {'fixed flagged':>13} {'seconds':>7}")
    for esn0 in points:
        began = time.time()
        llr = model.channel_llr(sent, args.qm, esn0, rng, args.scale, quantize=False)
        quantized = np.clip(np.rint(llr), -model.LLR_MAX, model.LLR_MAX)
        row = f"{esn0:6.2f} "
        for name, (decoder, six_bit) in decoders.items():
            bits, iterations, uncorrectable = decoder.decode(quantized if six_bit else llr, block)
            wrong = (bits != info).any(axis=1)
            failed = wrong | uncorrectable
            curves[name].append((esn0, failed.mean()))
            row += f"{failed.mean():18.4f} {iterations.mean():5.2f} "

        # Count blocks flagged by the fixed-point decoder although their bits are right
        flagged = int(np.count_nonzero(uncorrectable & ~wrong))
        print(row + f"{flagged:13d} {time.time() - began:7.1f}", flush=True)

        # Decode the first blocks again with py3gpp as an independent float reference
        if args.crosscheck:
            c = block.code
            mismatches = 0
            reference, _ = decoders["float 6-bit in"]
            ours = reference.decode(quantized[: args.crosscheck], block)[0]
            for i in range(args.crosscheck):
                full = np.zeros(c.cols * c.zc)
                full[block.position] = quantized[i]
                full[block.filler] = np.inf
                theirs, _ = nrLDPCDecode(full[2 * c.zc :, None], c.bgn, args.iterations, Algorithm="Normalized min-sum")
                mismatches += int(not np.array_equal(theirs[: block.kprime, 0], ours[i]))
            print(f"fer: py3gpp decoder differs from float 6-bit in on {mismatches} of {args.crosscheck} blocks")

    for name, curve in curves.items():
        at = crossing(curve, args.blocks)
        print(f"fer: {name}: FER 1e-2 at Es/N0 " + (f"{at:.2f} dB" if at is not None else "outside the range"))
    return 0


if __name__ == "__main__":
    sys.exit(main())
