#!/usr/bin/env python3
# Marker acquisition of the model over seeded bursts
import argparse
import sys
from multiprocessing import Pool

import numpy as np

from mgphy import onair
from mgphy.acquisition import BLIND, LOCATE, POWER_BLOCK, PULL, SEARCH, TRACK, Acquisition
from mgphy.demapper import Demapper
from mgphy.scenario import Scenario

PROCESSES = 3
FOUND_TARGET = 0.995
FALSE_TARGET = 0.01


def scenario_for(seed, args, trace=False):
    return Scenario(args.build, args.ratio, args.modulation, args.rolloff, args.rate,
                    data_blocks=0, seed=seed, esn0_db=args.esn0, cfo_hz=args.cfo,
                    ppm=args.ppm, pre_symbols=args.pre, lead_symbols=args.lead,
                    receiver={"demapper": {"survey": args.survey, "trace": trace},
                              "acquisition": dict(args.acquisition, trace=trace)})


def burst(job):
    """One burst: first lock, whether it is at a sent marker, and the coarse error."""
    seed, args = job
    scenario = scenario_for(seed, args)
    scenario.receive(scenario.transmit())
    result = {"seed": seed, "error": scenario.carrier_error(), "lock": None, "true": False}
    if args.survey:
        hits = [scenario.symbols_from_start(time) for _, time, _ in scenario.receiver.demapper.hits]
        start = next((scenario.symbols_from_start(e[1]) for e in scenario.events
                      if e[0] == "start"), None)
        result["hits"] = hits
        result["start"] = start
        result["starts"] = [scenario.symbols_from_start(e[1]) for e in scenario.events
                            if e[0] == "start"]
        return result
    result["marker_error"], result["refined_error"] = scenario.estimate_errors()
    lock = scenario.first_lock()
    if lock is not None:
        result["lock"] = lock[0]
        result["true"] = scenario.true_marker(lock[0], lock[1])
    return result


def survey(results, args):
    """Per-marker detection and false alarms, from searches that never stop."""
    markers = found = false = alarmed = 0
    by_age = {}
    misses = []
    restarts = []
    qm = onair.bits_per_symbol(args.modulation)
    per_block = onair.block_symbols(args.modulation, onair.UNCODED, 0)
    for result in results:
        if result["start"] is None:
            continue
        scenario = scenario_for(result["seed"], args)
        ends = scenario.burst.block_start + 64 // qm - 1
        # count the markers that pass once the symbols have settled
        settled = result["start"] + args.settle
        for end in ends:
            if settled <= end + 12.5 <= args.limit + per_block:
                markers += 1
                hit = any(abs(h - end - 12.5) <= 2.5 for h in result["hits"])
                found += hit
                late = int((end + 12.5 - result["start"]) // per_block)
                by_age.setdefault(late, [0, 0])
                by_age[late][0] += 1
                by_age[late][1] += hit
                if not hit:
                    misses.append((result["seed"], float(end)))
                restarts.append((since_restart(result["starts"], end, qm), hit))
        wrong = sum(1 for h in result["hits"] if h >= settled and
                    not any(abs(h - end - 12.5) <= 2.5 for end in ends))
        false += wrong
        alarmed += wrong > 0
    print("  found by blocks since tracking started: " + ", ".join(
        f"{age}: {hits} of {count}" for age, (count, hits) in sorted(by_age.items())))
    if args.trace:
        print_restarts(restarts)
    rate = found / max(markers, 1)
    alarm_rate = alarmed / max(len(results), 1)
    print(f"marker search, never stopping: {found} of {markers} markers found ({rate:.4f}), "
          f"{false} false alarms, in {alarmed} of {len(results)} lead-ins ({alarm_rate:.4f})")
    return rate, alarm_rate, misses


def since_restart(starts, end, qm):
    """Symbols from the last start of tracking after the first to the marker's first symbol,
    -1 for a start within the marker or its search, None without a later start."""
    first = end - 64 // qm + 1
    if any(first < t <= end + 15 for t in starts[1:]):
        return -1
    later = [t for t in starts[1:] if t <= first]
    return first - later[-1] if later else None


def print_restarts(restarts):
    """Counted markers found, split by the start of tracking that they follow."""
    groups = [("no later start", lambda s: s is None),
              ("a start within the marker", lambda s: s == -1)]
    groups += [(f"{low} to {high - 1} symbols after a later start",
                lambda s, low=low, high=high: s is not None and low <= s < high)
               for low, high in ((0, 100), (100, 200), (200, 400))]
    groups.append(("400 or more symbols after a later start", lambda s: s is not None and s >= 400))
    parts = []
    for name, test in groups:
        hits = [hit for since, hit in restarts if test(since)]
        if hits:
            parts.append(f"{name}: {sum(hits)} of {len(hits)}")
    print("  found by the start of tracking before them: " + ", ".join(parts))


STATE_NAMES = {SEARCH: "search", PULL: "pull", BLIND: "blind", TRACK: "track", LOCATE: "locate"}


def start_causes(scenario, records):
    """Starts of tracking in symbols from burst start, each with the rule that began its
    hand-off and whether the start was blind."""
    by_sample = {r["sample"]: r for r in records}
    causes = []
    cause = "?"
    for name, sample, *_ in scenario.receiver.acquisition.events:
        record = by_sample.get(sample)
        if name == "loss":
            cause = "loss of lock"
        elif name == "blind":
            cause = "lead-in over"
        elif name == "detect" and record is not None:
            if record["again"] and record["blind_again"]:
                cause = "gap rule and detection after a blind start"
            elif record["again"]:
                cause = "gap rule"
            elif record["blind_again"]:
                cause = "detection after a blind start"
            elif record["before"] == BLIND:
                cause = "detection in blind"
            else:
                cause = "detection in " + STATE_NAMES[record["before"]]
        elif name == "start":
            blind = record is not None and record["blind"]
            causes.append((scenario.symbols_from_start(sample),
                           cause + (", blind start" if blind else "")))
    return causes


def trace_miss(job):
    """The model's state around one missed marker, as lines of text."""
    seed, end, args = job
    scenario = scenario_for(seed, args, trace=True)
    scenario.receive(scenario.transmit())
    receiver = scenario.receiver
    acquisition = receiver.acquisition
    records = acquisition.trace
    symbols = scenario.symbols_from_start
    expected = end + 12.5
    first = end - 64 // onair.bits_per_symbol(args.modulation) + 1
    lines = [f"burst {seed}: marker at symbols {first:.0f} to {end:.0f}, searched near "
             f"{expected:.1f}"]

    # starts of tracking and the rule behind each
    starts = start_causes(scenario, records)
    lines.append("  starts of tracking: " + ", ".join(f"{t:.0f} ({c})" for t, c in starts))
    before = [t for t, _ in starts if t <= first]
    inside = [t for t, _ in starts if first < t <= expected + 2.5]
    if before:
        lines.append(f"  tracking running since symbol {before[-1]:.0f}, "
                     f"{first - before[-1]:.0f} symbols before the marker")
    else:
        lines.append("  tracking not running at the start of the marker")
    if inside:
        lines.append("  tracking started again within the marker or its search window at "
                     + ", ".join(f"{t:.0f}" for t in inside))

    # acquisition state and locks over the power blocks of the marker
    near = [r for r in records if first - 40 <= symbols(r["sample"]) <= expected + 10]
    if not near:
        lines.append("  no power block traced near the marker")
        return "\n".join(lines)
    pattern = "".join("D" if r["detect"] else "." for r in near)
    lines.append(f"  detection per power block from symbol {symbols(near[0]['sample']):.0f}: "
                 f"{pattern}")
    at = min(records, key=lambda r: abs(symbols(r["sample"]) - expected))
    states = sorted({STATE_NAMES[r["state"]] + (" wait" if r["waiting"] else "") for r in near})
    lines.append(f"  state {', '.join(states)}; marker lock {any(r['marker_lock'] for r in near)}, "
                 f"carrier lock seen {any(r['lock_seen'] for r in near)}, run locked "
                 f"{any(r['run_locked'] for r in near)}, gap count at the search "
                 f"{at['quiet']}")
    locks = [e for e in receiver.events if e[0] in ("lock", "loss") and e[1] <= at["sample"]]
    carrier = bool(locks) and locks[-1][0] == "lock"
    true = scenario.channel.cfo_hz / scenario.fs * 2 ** 32
    errors = [(true - r["frequency"]) / acquisition.symbol_rate for r in records
              if first <= symbols(r["sample"]) <= expected]
    error = (true - at["frequency"]) / acquisition.symbol_rate
    lines.append(f"  carrier loop locked {carrier}, carrier error after FR {error:+.4f} Rs at the "
                 f"search, {min(errors, default=error):+.4f} to {max(errors, default=error):+.4f} "
                 f"Rs over the marker")

    # segment metric near the expected place against the threshold
    threshold = receiver.demapper.marker_threshold / 64
    window = [(symbols(t), m, b, held) for _, t, m, b, held in receiver.demapper.trace
              if abs(symbols(t) - expected) <= 2.5]
    if window:
        best = max(window, key=lambda w: w[1])
        lines.append(f"  best segment metric within 2.5 symbols {best[1]:.3f} at "
                     f"{best[0]:.1f} (bin {best[2]}), threshold {threshold:.3f}, "
                     f"carrier loop held {best[3]}")
    else:
        lines.append("  no search within 2.5 symbols of the marker")
    hits = [symbols(t) for _, t, _ in receiver.demapper.hits]
    if hits:
        nearest = min(hits, key=lambda h: abs(h - expected))
        lines.append(f"  nearest find at {nearest:.1f} ({nearest - expected:+.1f} symbols)")
    return "\n".join(lines)


def detector_on_noise(args, blocks=20000):
    """Fraction of power blocks on noise alone in which the burst detector fires."""
    rng = np.random.default_rng(8)
    acquisition = Acquisition(args.build, args.ratio, args.rolloff, leadin_symbols=0,
                              **dict(args.acquisition))
    fired = 0
    for b in range(blocks):
        noise = rng.standard_normal(POWER_BLOCK) + 1j * rng.standard_normal(POWER_BLOCK)
        acquisition.block(noise, b * POWER_BLOCK, False)
        if acquisition.state != SEARCH:
            fired += 1
            acquisition.enter_search()
    return fired / blocks


def noise_search(args, symbols=1600, trials=1000):
    """Framer on noise alone at the matched-filter level: runs with a marker found by the
    search, and runs where the framer also read a header, which is a false marker lock."""
    rng = np.random.default_rng(7)
    alarms = locks = 0
    for _ in range(trials):
        demapper = Demapper(args.modulation)
        noise = 2048 * (rng.standard_normal(symbols) + 1j * rng.standard_normal(symbols))
        for k, z in enumerate(noise):
            demapper.push(z, k)
        kinds = [e[0] for e in demapper.events]
        alarms += "marker lock" in kinds
        locks += "header" in kinds
    detections = detector_on_noise(args)
    print(f"power detector on noise: detection in {detections:.4f} of power blocks")
    print(f"framer on noise, {trials} runs of {symbols} symbols: a marker found in {alarms} "
          f"({alarms / trials:.4f}), a false marker lock in {locks} ({locks / trials:.4f})")
    return locks / trials


def setting(text):
    name, value = text.split("=")
    return name, float(value) if "." in value else int(value)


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
    parser.add_argument("--lead", type=int, default=1500)
    parser.add_argument("--pre", type=int, default=256, help="symbols of noise before each burst")
    parser.add_argument("--target", type=float, default=0.97,
                        help="fraction of bursts that must lock at a sent marker in time")
    parser.add_argument("--survey", action="store_true",
                        help="keep searching after every marker, for the per-marker rates")
    parser.add_argument("--settle", type=float, default=400.0,
                        help="symbols after tracking starts before markers count (survey)")
    parser.add_argument("--noise", action="store_true", help="also search on noise alone")
    parser.add_argument("--trace", action="store_true",
                        help="print the model's state around each missed marker (survey)")
    parser.add_argument("--acquisition", nargs="*", default=[], type=setting,
                        help="acquisition settings as name=value")
    args = parser.parse_args()
    print(f"acquisition of the model: {args.bursts} bursts, {args.build} build, R {args.ratio}, "
          f"{args.modulation}, Es/N0 {args.esn0} dB, {args.cfo / 1e3:.0f} kHz, "
          f"{args.ppm:.0f} ppm", flush=True)
    with Pool(PROCESSES) as pool:
        results = []
        for result in pool.imap(burst, [(seed, args) for seed in range(1, args.bursts + 1)]):
            results.append(result)
            if len(results) % 20 == 0:
                print(f"  {len(results)} bursts done", flush=True)

    errors = np.array([r["error"] for r in results if r["error"] is not None])
    if len(errors):
        print(f"coarse error at hand-off ({len(errors)} bursts): mean {errors.mean():+.4f} Rs, "
              f"std {errors.std():.4f} Rs, 99th percentile of magnitude "
              f"{np.percentile(np.abs(errors), 99):.4f} Rs, within 0.05 Rs in "
              f"{np.mean(np.abs(errors) <= 0.05):.3f}")
    if args.survey:
        rate, alarm_rate, misses = survey(results, args)
        if args.trace and misses:
            with Pool(PROCESSES) as pool:
                for text in pool.imap(trace_miss, [(seed, end, args) for seed, end in misses]):
                    print(text, flush=True)
        passed = rate >= FOUND_TARGET and alarm_rate <= FALSE_TARGET
        if args.noise:
            passed &= noise_search(args) <= FALSE_TARGET
        print(f"targets: at least {FOUND_TARGET} of markers found, false alarms in at most "
              f"{FALSE_TARGET} of lead-ins: {'pass' if passed else 'FAIL'}")
        return 0 if passed else 1

    for key, name in (("marker_error", "marker"), ("refined_error", "idle-block")):
        values = np.array([r[key] for r in results if r[key] is not None])
        if len(values):
            print(f"frequency error of the {name} estimate ({len(values)} bursts): mean "
                  f"{values.mean():+.5f} Rs, std {values.std():.5f} Rs, largest "
                  f"{np.abs(values).max():.5f} Rs")

    locks = np.array([np.inf if r["lock"] is None else r["lock"] for r in results])
    true = np.array([r["true"] for r in results])
    good = true & (locks <= args.limit)
    wrong = np.sum(np.isfinite(locks) & ~true)
    print(f"first lock at a wrong position: {wrong} of {args.bursts} bursts")
    found = locks[true]
    if len(found):
        print("symbol of lock at a sent marker: " + ", ".join(
            f"{p}th percentile {np.percentile(found, p):.0f}" for p in (10, 50, 90, 99))
            + f", worst {found.max():.0f}")
        edges = np.arange(0, max(args.limit, found.max()) + 150, 150)
        counts, _ = np.histogram(found, edges)
        print("  histogram: " + ", ".join(f"{int(a)}-{int(b)}: {c}"
                                          for a, b, c in zip(edges[:-1], edges[1:], counts) if c))
    missed = [r["seed"] for r, g in zip(results, good) if not g]
    if missed:
        print("seeds without a lock at a sent marker in time: " + " ".join(map(str, missed)))
    fraction = np.mean(good)
    passed = fraction >= args.target
    print(f"marker lock at a sent marker within {args.limit:.0f} symbols in {int(np.sum(good))} "
          f"of {args.bursts} bursts ({fraction:.3f}), target {args.target:.2f}: "
          f"{'pass' if passed else 'FAIL'}")
    if args.noise:
        noise_search(args)
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
