#!/usr/bin/env python3
# Frame error rate of the model against Es/N0
import argparse
import sys
from multiprocessing import Pool

import numpy as np

from mgphy.scenario import Scenario

TARGET = 1e-2


def burst(job):
    esn0, seed, args = job
    scenario = Scenario(args.build, args.ratio, args.modulation, args.rolloff, args.rate,
                        data_blocks=args.blocks, seed=seed, esn0_db=esn0, cfo_hz=args.cfo,
                        ppm=args.ppm)
    result = scenario.evaluate(scenario.receive(scenario.transmit()))
    return esn0, result["errors"], result["blocks"]


def crossing(points, target=TARGET):
    """Es/N0 where the FER falls through the target, by log-linear interpolation."""
    for (x0, f0), (x1, f1) in zip(points[:-1], points[1:]):
        if f0 >= target > f1:
            if f1 == 0:
                return x1
            return x0 + (np.log10(target) - np.log10(f0)) / (np.log10(f1) - np.log10(f0)) * (x1 - x0)
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--long", action="store_true", help="2,000 blocks per point")
    parser.add_argument("--start", type=float, default=1.0)
    parser.add_argument("--stop", type=float, default=3.0)
    parser.add_argument("--step", type=float, default=None)
    parser.add_argument("--build", default="large")
    parser.add_argument("--ratio", type=int, default=1)
    parser.add_argument("--modulation", default="qpsk")
    parser.add_argument("--rolloff", type=float, default=0.35)
    parser.add_argument("--rate", type=int, default=1)
    parser.add_argument("--cfo", type=float, default=1.0e6)
    parser.add_argument("--ppm", type=float, default=200.0)
    parser.add_argument("--out", help="file for the Es/N0 at FER 1e-2")
    args = parser.parse_args()
    bursts, args.blocks = (8, 250) if args.long else (4, 25)
    step = args.step or (0.25 if args.long else 0.5)
    grid = np.round(np.arange(args.start, args.stop + step / 2, step), 3)
    print(f"FER of the model: {args.modulation} rate code {args.rate}, R {args.ratio}, "
          f"{args.cfo / 1e3:.0f} kHz, {args.ppm:.0f} ppm, {bursts * args.blocks} blocks per point")

    # run every burst of every point in parallel
    jobs = [(esn0, 100 * k + 1, args) for esn0 in grid for k in range(bursts)]
    totals = {esn0: [0, 0] for esn0 in grid}
    with Pool() as pool:
        for esn0, errors, blocks in pool.imap_unordered(burst, jobs):
            totals[esn0][0] += errors
            totals[esn0][1] += blocks
    points = []
    for esn0 in grid:
        errors, blocks = totals[esn0]
        points.append((float(esn0), errors / blocks))
        print(f"Es/N0 {esn0:5.2f} dB: FER {errors / blocks:.4f} ({errors} of {blocks})")
    point = crossing(points)
    if point is None:
        print("FER does not cross 1e-2 in the range")
        return 1
    print(f"FER 1e-2 at Es/N0 {point:.2f} dB")
    if args.out:
        with open(args.out, "w") as out:
            out.write(f"{point:.3f}\n")
    return 0


if __name__ == "__main__":
    sys.exit(main())
