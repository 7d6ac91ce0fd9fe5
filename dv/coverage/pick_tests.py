"""Coverage test set by a greedy cover"""

import argparse
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[2] / "tools"))
from coverage_report import SPAN, excluded_by, fields, read_exclusions, read_points, span_lines  # noqa: E402


def hit_items(paths, entries, listing=False):
    """Lines, branches and RTL cover points that coverage files hit, or list"""
    records = {}
    for path in paths:
        read_points(path, records)
    items = set()
    for key, count in records.items():
        if not count and not listing:
            continue
        item = fields(key)
        file = item["f"]
        if not file.startswith("rtl/"):
            continue
        line = int(item["l"])
        if excluded_by(entries, file, line):
            continue
        place = (file, line, item["n"], item["t"], item["o"])
        if item["t"] in ("branch", "user"):
            items.add(place)
        if item["t"] == "user":
            continue
        if "S" in item and SPAN.match(item["S"]):
            lines = span_lines(item["S"])
        else:
            lines = {line} if item["t"] == "line" else set()
        items.update(("line", file, number) for number in lines if not excluded_by(entries, file, number))
    return items


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, nargs="+", help="coverage build folders, later ones first")
    parser.add_argument("--tests", required=True, help="file of each coverage test and its model, one pair a line")
    parser.add_argument("--seconds", required=True, help="job seconds table")
    parser.add_argument("--keep", default="", help="tests kept whatever they add")
    parser.add_argument("--cut", type=float, default=0.0, help="fewest new points a second worth a run")
    parser.add_argument("--exclusions", default="dv/coverage/exclusions.txt")
    args = parser.parse_args()
    builds = [Path(folder) for folder in args.build]
    entries = read_exclusions(args.exclusions)

    # Read the processor seconds of every run and model, from the table where
    # it has them
    seconds = {}
    for build in builds:
        for path in build.glob("*/coverage_seconds"):
            seconds[f"coverage-run-{path.parent.name}"] = int(path.read_text().split()[1])
        for path in (build / "coverage" / "models").glob("*.seconds"):
            seconds[f"coverage-model-{path.stem}"] = int(path.read_text().split()[1])
    for line in Path(args.seconds).read_text().splitlines():
        if not line.startswith("#") and line.strip():
            name, value = line.split()
            seconds[name] = int(value)

    # Read what each test hits
    model_of, items, cost = {}, {}, {}
    missing = []
    for line in Path(args.tests).read_text().splitlines():
        test, model = line.split()
        model_of[test] = model
        cost[test] = seconds.get(f"coverage-run-{test}", 0)
        files = []
        for build in reversed(builds):
            files = files or sorted((build / test).glob("coverage_seed_*.dat"))
        if files:
            items[test] = hit_items(files, entries)
        else:
            missing.append(test)
    print(f"pick: {len(items)} tests with coverage files, {len(missing)} without, kept: {' '.join(missing)}")

    # Start from the kept tests, then add the most new points per second
    chosen = [test for test in model_of if test in missing or test in args.keep.split()]
    models = {model_of[test] for test in chosen}
    covered = set().union(*(items.get(test, set()) for test in chosen))
    everything = set().union(*items.values())
    spent = sum(cost[test] for test in chosen) + sum(seconds.get(f"coverage-model-{m}", 0) for m in models)
    print(f"pick: kept tests {len(chosen)}, {spent} s, {len(covered)} of {len(everything)} points")
    left = [test for test in items if test not in chosen]

    def price(test):
        extra = 0 if model_of[test] in models else seconds.get(f"coverage-model-{model_of[test]}", 0)
        return cost[test] + extra

    while left:
        best = max(left, key=lambda test: (len(items[test] - covered) / max(price(test), 1), -price(test)))
        gain = len(items[best] - covered)
        if not gain or gain / max(price(best), 1) < args.cut:
            break
        spent += price(best)
        chosen.append(best)
        models.add(model_of[best])
        covered |= items[best]
        left.remove(best)
        print(f"add {best:36} +{gain:5} points for {price(best):4} s, total {spent:5} s, "
              f"{len(covered)} of {len(everything)} points")

    # Give the figures of every run and of the chosen ones, over the listing
    # of both builds
    listing = hit_items(sorted(builds[-1].glob("coverage/design/*/coverage.dat")), entries, listing=True)

    def figures(hit):
        lines = [item for item in listing if item[0] == "line"]
        branches = [item for item in listing if len(item) == 5 and item[3] == "branch"]
        return (f"lines {sum(item in hit for item in lines)} of {len(lines)}, "
                f"branches {sum(item in hit for item in branches)} of {len(branches)}")

    print(f"pick: every run: {figures(everything)}")
    print(f"pick: chosen {len(chosen)} runs, {spent} s: {figures(covered)}")
    for test in sorted(left):
        print(f"leave {test} {len(items[test] - covered)} {price(test)}")


if __name__ == "__main__":
    main()
