"""Coverage report per RTL unit from Verilator coverage files"""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

SPAN = re.compile(r"^\d+(-\d+)?(,\d+(-\d+)?)*$")


def read_points(path, records, zero=False):
    """Add the records of one coverage file, keyed by their full text"""
    for number, line in enumerate(Path(path).read_text(encoding="latin-1").splitlines(), 1):
        if line.startswith("#") or not line.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", line)
        if not match:
            sys.exit(f"coverage: {path}:{number}: unparsed line")
        count = 0 if zero else int(match.group(2))
        records[match.group(1)] = records.get(match.group(1), 0) + count


def fields(key):
    return dict(item.split("\x02", 1) for item in key.split("\x01")[1:])


def span_lines(span):
    lines = set()
    for part in span.split(","):
        first, _, last = part.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def span_text(lines):
    ranges = []
    for line in sorted(lines):
        if ranges and ranges[-1][1] == line - 1:
            ranges[-1][1] = line
        else:
            ranges.append([line, line])
    return ",".join(f"{first}-{last}" if last > first else f"{first}" for first, last in ranges)


def unit_of(path):
    parts = path.split("/")
    return parts[1] if len(parts) > 2 else "top"


def read_exclusions(path):
    """Each entry is a folder, a file, or file:line[-line], then its reason"""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#"):
            continue
        target, _, reason = line.partition(" ")
        if not reason.strip():
            sys.exit(f"coverage: {path}:{number}: exclusion without a reason")
        file, _, lines = target.partition(":")
        if lines and not re.fullmatch(r"\d+(-\d+)?", lines):
            sys.exit(f"coverage: {path}:{number}: unparsed line range {lines}")
        entries.append({"where": f"{path}:{number}", "file": file,
                        "lines": span_lines(lines) if lines else None, "points": 0, "hit": 0})
    return entries


def excluded_by(entries, file, line):
    for entry in entries:
        in_file = file.startswith(entry["file"]) if entry["file"].endswith("/") else file == entry["file"]
        if in_file and (entry["lines"] is None or line in entry["lines"]):
            return entry
    return None


def uncovered_runs(lines):
    """Runs of uncovered lines with no covered line between them"""
    runs, current = [], []
    for line in sorted(lines):
        if lines[line]:
            if current:
                runs.append(current)
            current = []
        else:
            current.append(line)
    if current:
        runs.append(current)
    return runs


def percent(hit, total):
    return f"{100.0 * hit / total:5.1f}" if total else "  n/a"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-failing", default="")
    args = parser.parse_args()
    out = Path(args.dir)
    known = set(args.known_failing.split())
    failures = []

    # Read the outcome of every test
    outcome = {"PASS": [], "FAIL": [], "NOBUILD": [], "known": []}
    data_files = []
    for name in args.tests.split():
        status_file = Path(args.build) / name / "coverage_status"
        status, message = "FAIL", "did not run"
        if status_file.is_file():
            status, _, message = status_file.read_text().strip().partition("\n")
        if status == "PASS":
            files = sorted((Path(args.build) / name).glob("coverage_seed_*.dat"))
            if not files:
                status, message = "FAIL", "passed but wrote no coverage file"
            data_files += files
        if status != "PASS" and name in known:
            outcome["known"].append((name, message))
        else:
            outcome[status].append((name, message))

    # Merge the passing runs onto every point of the shipped builds
    records = {}
    designs = sorted(out.glob("design/*/coverage.dat"))
    if not designs:
        sys.exit("coverage: no shipped build was listed")
    for path in designs:
        read_points(path, records, zero=True)
    for path in data_files:
        read_points(path, records)

    # Group the RTL points by source place, across instances and parameters
    entries = read_exclusions(args.exclusions)
    points = {}
    for key, count in records.items():
        item = fields(key)
        file = item["f"]
        if not file.startswith("rtl/"):
            continue
        line = int(item["l"])
        entry = excluded_by(entries, file, line)
        place = (file, line, item["n"], item["t"], item["o"])
        point = points.setdefault(place, {"count": 0, "lines": set(), "excluded": entry, "fields": item})
        point["count"] += count
        if "S" in item and SPAN.match(item["S"]):
            point["lines"] |= span_lines(item["S"])
        elif item["t"] == "line":
            point["lines"].add(line)

    # Count lines, branches and cover points per file
    file_lines = defaultdict(dict)
    branches = defaultdict(lambda: [0, 0])
    excluded_lines = defaultdict(set)
    covers = []
    for (file, line, _, kind, comment), point in points.items():
        entry = point["excluded"]
        if entry:
            entry["points"] += 1
            entry["hit"] += point["count"] > 0
            excluded_lines[file] |= point["lines"]
            continue
        if kind == "user":
            covers.append((file, line, comment, point["count"]))
            continue
        if kind == "branch":
            branches[file][0] += point["count"] > 0
            branches[file][1] += 1
        for number in point["lines"]:
            if excluded_by(entries, file, number):
                continue
            file_lines[file][number] = file_lines[file].get(number, False) or point["count"] > 0
    for file, numbers in excluded_lines.items():
        for number in numbers:
            file_lines[file].pop(number, None)

    # Count the misses that hold a return, because Verilator 5.052 never
    # counts a return inside a branch of a function, even when it runs
    sources = {}

    def has_return(file, numbers):
        if file not in sources:
            sources[file] = Path(file).read_text(encoding="latin-1").splitlines()
        return any(0 < number <= len(sources[file])
                   and re.search(r"\breturn\b", sources[file][number - 1]) for number in numbers)

    return_lines = sum(has_return(file, [number]) for file, lines in file_lines.items()
                       for number, hit in lines.items() if not hit)
    return_branches = sum(has_return(file, point["lines"] or [line])
                          for (file, line, _, kind, _), point in points.items()
                          if kind == "branch" and not point["excluded"] and not point["count"])

    # Sum per unit and for the whole RTL
    units = defaultdict(lambda: [0, 0, 0, 0])
    for file in set(file_lines) | set(branches):
        lines = file_lines[file]
        for unit in (unit_of(file), "RTL"):
            units[unit][0] += sum(lines.values())
            units[unit][1] += len(lines)
            units[unit][2] += branches[file][0]
            units[unit][3] += branches[file][1]

    passed = len(outcome["PASS"])
    report = [f"Line and branch coverage of the RTL from {passed} passing tests "
              f"({len(data_files)} seeds)", "",
              f"{'unit':8} {'lines':>13} {'%':>6} {'branches':>13} {'%':>6}"]
    order = sorted(unit for unit in units if unit not in ("top", "RTL")) + ["top", "RTL"]
    for unit in order:
        if unit not in units:
            continue
        line_hit, line_total, branch_hit, branch_total = units[unit]
        report.append(f"{unit:8} {line_hit:6}/{line_total:<6} {percent(line_hit, line_total):>6} "
                      f"{branch_hit:6}/{branch_total:<6} {percent(branch_hit, branch_total):>6}")
    line_hit, line_total, branch_hit, branch_total = units["RTL"]
    met = line_total and branch_total and \
        100.0 * line_hit >= args.goal * line_total and 100.0 * branch_hit >= args.goal * branch_total
    report += ["", f"Of the missed, {return_lines} lines and {return_branches} branches hold a return "
               "inside a function, which Verilator 5.052 counts as never run even when it runs. "
               "They stay missed here, so check them in the annotated sources.",
               "", f"Goal of {args.goal:g}% of lines and branches: {'met' if met else 'missed'}"]
    if not met:
        failures.append("the goal is missed")

    # Tests that did not count
    for status, title in (("NOBUILD", "Tests that do not build under Verilator"),
                          ("FAIL", "Tests that fail under Verilator"),
                          ("known", "Known failing tests, not counted")):
        if outcome[status]:
            report += ["", f"{title}:"] + [f"  {name}: {message}" for name, message in outcome[status]]
            if status != "known":
                failures.append(f"{len(outcome[status])} tests did not run ({status})")

    # Cover points
    report += [""]
    if covers:
        hit = sum(count > 0 for *_, count in covers)
        report.append(f"Cover points: {hit} of {len(covers)} hit")
        report += [f"  missed {file}:{line} {comment}" for file, line, comment, count in covers if not count]
        if hit < len(covers):
            failures.append("cover points are missed")
    else:
        report.append("Cover points: none declared in the RTL or the testbenches")
        failures.append("no cover points are declared")

    # Exclusions
    report += ["", f"Exclusions ({args.exclusions}):"]
    for entry in entries:
        state = f"{entry['points']} points"
        if not entry["points"]:
            state = "matches no point"
            failures.append(f"{entry['where']} matches no point")
        elif entry["hit"] and entry["lines"]:
            state += f", {entry['hit']} of them hit"
            failures.append(f"{entry['where']} excludes code that runs")
        report.append(f"  {entry['where']}: {state}")

    # Largest uncovered areas
    report += ["", "Largest uncovered runs of lines, three per unit:"]
    for unit in order[:-1]:
        runs = [(len(run), file, run[0], run[-1]) for file in file_lines if unit_of(file) == unit
                for run in uncovered_runs(file_lines[file])]
        for size, file, first, last in sorted(runs, key=lambda run: (-run[0], run[1], run[2]))[:3]:
            report.append(f"  {unit:7} {file}:{first}-{last} ({size} lines)")

    text = "\n".join(report) + "\n"
    (out / "coverage.txt").write_text(text)
    print(text, end="")

    # Write one record per place for the annotated sources
    with open(out / "rtl.dat", "w", encoding="latin-1") as merged:
        merged.write("# SystemC::Coverage-3\n")
        for point in points.values():
            if point["excluded"]:
                continue
            item = dict(point["fields"])
            item.pop("S", None)
            if point["lines"]:
                item["S"] = span_text(point["lines"])
            key = "".join(f"\x01{name}\x02{value}" for name, value in item.items())
            merged.write(f"C '{key}' {point['count']}\n")
    if failures:
        print("coverage: FAIL, " + "; ".join(failures))
        return 1
    print("coverage: PASS")
    return 0


if __name__ == "__main__":
    sys.exit(main())
