#!/usr/bin/env python3
# Frame error rate of the model against Es/N0
import argparse
import sys
from multiprocessing import Pool

import numpy as np

from mgphy.scenario import Scenario

TARGET = 1e-2

# Every burst acquires at the test level on a lead-in of 4,000 symbols, and the blocks
# of a burst that never reaches marker lock count as lost.
LEAD_SYMBOLS = 4000


def burst(job):
    esn0, seed, args = job
    scenario = Scenario(args.build, args.ratio, args.modulation, args.rolloff, args.rate,
                        data_blocks=args.blocks, seed=seed, esn0_db=esn0, cfo_hz=args.cfo,
                        ppm=args.ppm, lead_symbols=LEAD_SYMBOLS)
    result = scenario.evaluate(scenario.receive(scenario.transmit()))
    return esn0, seed, result


def crossing(points, target=TARGET):
    """Es/N0 where the FER falls through the target, by log-linear interpolation.

    A point without errors is taken as half an error, so a steep fall stays inside
    the interval instead of snapping to its upper end.
    """
    for (x0, f0, n0), (x1, f1, n1) in zip(points[:-1], points[1:]):
        if f0 >= target > f1:
            f1 = max(f1, 0.5 / n1)
            slope = (x1 - x0) / (np.log10(f1) - np.log10(f0))
            return x0 + (np.log10(target) - np.log10(f0)) * slope
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--long", action="store_true", help="2,000 blocks per point")
    parser.add_argument("--start", type=float, default=None)
    parser.add_argument("--stop", type=float, default=3.5)
    parser.add_argument("--step", type=float, default=None)
    parser.add_argument("--build", default="large")
    parser.add_argument("--ratio", type=int, default=1)
    parser.add_argument("--modulation", default="qpsk")
    parser.add_argument("--rolloff", type=float, default=0.35)
    parser.add_argument("--rate", type=int, default=1)
    parser.add_argument("--cfo", type=float, default=1.0e6)
    parser.add_argument("--ppm", type=float, default=200.0)
    parser.add_argument("--processes", type=int, default=3)
    parser.add_argument("--out", help="file for the Es/N0 at FER 1e-2")
    args = parser.parse_args()
    bursts, args.blocks = (8, 250) if args.long else (4, 25)
    step = args.step or (0.25 if args.long else 0.5)
    start = args.start if args.start is not None else (2.0 if args.long else 2.5)
    grid = [float(v) for v in np.round(np.arange(start, args.stop + step / 2, step), 3)]
    print(f"FER of the model: {args.modulation} code rate {args.rate}, R {args.ratio}, "
          f"{args.cfo / 1e3:.0f} kHz, {args.ppm:.0f} ppm, {bursts} bursts of {args.blocks} blocks "
          f"per point, acquisition at the test level", flush=True)

    # run every burst of every point in parallel
    jobs = [(esn0, 100 * k + 1, args) for esn0 in grid for k in range(bursts)]
    totals = {esn0: [0, 0, 0] for esn0 in grid}
    with Pool(args.processes) as pool:
        for esn0, seed, result in pool.imap_unordered(burst, jobs):
            lock = result["lock_symbols"]
            state = f"{result['errors']} of {result['blocks']} lost, marker lock " + \
                ("never" if lock is None else f"at {lock:.0f} symbols")
            print(f"  Es/N0 {esn0:5.2f} dB, seed {seed}: {state}", flush=True)
            totals[esn0][0] += result["errors"]
            totals[esn0][1] += result["blocks"]
            totals[esn0][2] += lock is None

    # every sent block counts, also those of a burst that never locked
    points = []
    for esn0 in grid:
        errors, blocks, unlocked = totals[esn0]
        points.append((esn0, errors / blocks, blocks))
        print(f"Es/N0 {esn0:5.2f} dB: FER {errors / blocks:.4f} ({errors} of {blocks}, "
              f"{unlocked} of {bursts} bursts never locked)")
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
