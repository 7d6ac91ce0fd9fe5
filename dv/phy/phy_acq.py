#!/usr/bin/env python3
# Marker acquisition time of the model over seeded bursts
import argparse
import sys
from multiprocessing import Pool

import numpy as np

from mgphy.scenario import Scenario


def burst(job):
    seed, args = job
    scenario = Scenario(args.build, args.ratio, args.modulation, args.rolloff, args.rate,
                        data_blocks=1, seed=seed, esn0_db=args.esn0, cfo_hz=args.cfo,
                        ppm=args.ppm, pre_symbols=args.pre)
    return scenario.evaluate(scenario.receive(scenario.transmit()))["lock_symbols"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--bursts", type=int, default=200)
    parser.add_argument("--build", default="large")
    parser.add_argument("--ratio", type=int, default=25)
    parser.add_argument("--modulation", default="qpsk")
    parser.add_argument("--rolloff", type=float, default=0.35)
    parser.add_argument("--rate", type=int, default=1)
    parser.add_argument("--esn0", type=float, default=3.0)
    parser.add_argument("--cfo", type=float, default=1.0e6)
    parser.add_argument("--ppm", type=float, default=200.0)
    parser.add_argument("--limit", type=float, default=1500.0)
    parser.add_argument("--pre", type=int, default=256, help="symbols of noise before each burst")
    args = parser.parse_args()
    print(f"acquisition of the model: {args.bursts} bursts, R {args.ratio}, {args.modulation}, "
          f"Es/N0 {args.esn0} dB, {args.cfo / 1e3:.0f} kHz, {args.ppm:.0f} ppm")
    with Pool() as pool:
        locks = pool.map(burst, [(seed, args) for seed in range(1, args.bursts + 1)])
    times = np.array([np.inf if t is None else t for t in locks])
    within = np.mean(times <= args.limit)
    found = times[np.isfinite(times)]
    print(f"marker lock in {len(found)} of {args.bursts} bursts, within {args.limit:.0f} symbols "
          f"in {within:.3f}")
    if len(found):
        print("lock symbols: median %.0f, 90th percentile %.0f, worst %.0f" % (
            np.median(found), np.percentile(found, 90), found.max()))
    return 0


if __name__ == "__main__":
    sys.exit(main())
