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


def read_skipped(path):
    """Tests that cannot run under the coverage simulator, as test:NAME and a reason"""
    skipped = {}
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        target, _, reason = line.partition(" ")
        if target.startswith("test:"):
            if not reason.strip():
                sys.exit(f"coverage: {path}:{number}: skipped test without a reason")
            skipped[target[len("test:"):]] = reason.strip()
    return skipped


def read_exclusions(path):
    """Each entry is a folder, a file, or file:line[-line], then its reason"""
    entries = []
    for number, line in enumerate(Path(path).read_text().splitlines(), 1):
        if not line.strip() or line.startswith("#") or line.startswith("test:"):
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


def read_plan(path):
    """Rows of the plan's table: the tests and the cover points of each"""
    rows, row, cells = [], None, []
    in_table = False
    for line in Path(path).read_text().splitlines():
        if line.startswith(".. list-table:: Features and corner cases"):
            in_table = True
            continue
        if not in_table:
            continue
        if line and not line.startswith(" "):
            break
        if line.startswith("   * - "):
            if cells:
                rows.append(cells)
            cells = [line[7:]]
        elif line.startswith("     - "):
            cells.append(line[7:])
        elif line.startswith("       ") and cells:
            cells[-1] += " " + line.strip()
    if cells:
        rows.append(cells)
    plan = []
    for cells in rows[1:]:
        if len(cells) != 3:
            sys.exit(f"coverage: {path}: a row of the plan's table has {len(cells)} cells, not 3")
        tests = re.findall(r"``([A-Za-z0-9_]+)``", cells[1])
        names = re.findall(r"``([A-Za-z0-9_]+\.[A-Za-z0-9_.]+)``", cells[2])
        if not names:
            plan.append({"name": None, "feature": cells[0], "tests": tests})
        for name in names:
            plan.append({"name": name, "feature": cells[0], "tests": tests})
    if not plan:
        sys.exit(f"coverage: {path} lists no cover points")
    return plan


def cover_bins(path, bins):
    """Add the testbench cover points of one coverage file, by name and bin"""
    records = {}
    read_points(path, records)
    for key, count in records.items():
        item = fields(key)
        if item.get("t") == "user" and item.get("page", "").startswith("v_user/"):
            name = item["page"][len("v_user/"):] + "." + item["o"]
            group = bins.setdefault(name, {"any": True, "bins": {}})
            group["bins"][item.get("h", name)] = group["bins"].get(item.get("h", name), 0) + count
        elif item.get("t") == "covergroup":
            name, _, bin_name = item["h"].rpartition(".")
            group = bins.setdefault(name, {"any": False, "bins": {}})
            group["bins"][bin_name] = group["bins"].get(bin_name, 0) + count


def log_covers(path):
    """Cover points that a test printed as 'cover point NAME PERCENT'"""
    found = {}
    for line in Path(path).read_text(encoding="latin-1").splitlines():
        match = re.fullmatch(r"\s*cover point ([A-Za-z0-9_.]+) ([0-9.]+)\s*", line)
        if match:
            found[match.group(1)] = max(found.get(match.group(1), 0.0), float(match.group(2)))
    return found


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--dir", required=True)
    parser.add_argument("--build", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--goal", type=float, required=True)
    parser.add_argument("--tests", required=True)
    parser.add_argument("--known-failing", default="")
    parser.add_argument("--plan", required=True)
    parser.add_argument("--results", required=True)
    parser.add_argument("--declared", required=True)
    parser.add_argument("--sources", default="rtl dv")
    args = parser.parse_args()
    out = Path(args.dir)
    known = set(args.known_failing.split())
    failures = []

    # Read the outcome of every test
    outcome = {"PASS": [], "FAIL": [], "NOBUILD": [], "known": []}
    data_files = []
    test_files = {}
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
            test_files[name] = files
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

    # Tests left out of the run, with their reasons
    skipped = read_skipped(args.exclusions)
    if skipped:
        report += ["", f"Tests not run under Verilator ({args.exclusions}):"]
        report += [f"  {name}: {reason}" for name, reason in skipped.items()]

    # Tests that did not count
    for status, title in (("NOBUILD", "Tests that do not build under Verilator"),
                          ("FAIL", "Tests that fail under Verilator"),
                          ("known", "Known failing tests, not counted")):
        if outcome[status]:
            report += ["", f"{title}:"] + [f"  {name}: {message}" for name, message in outcome[status]]
            if status != "known":
                failures.append(f"{len(outcome[status])} tests did not run ({status})")

    # Cover points in the RTL
    if covers:
        hit = sum(count > 0 for *_, count in covers)
        report += ["", f"Cover points of the RTL: {hit} of {len(covers)} hit"]
        report += [f"  missed {file}:{line} {comment}" for file, line, comment, count in covers if not count]
        if hit < len(covers):
            failures.append("cover points of the RTL are missed")

    # Cover points of the plan: from this run's coverage files for the tests
    # it runs, and from the passing logs of the main simulator for the others,
    # where those logs are newer than every source
    plan = read_plan(args.plan)
    declared = set(args.declared.split())
    for entry in plan:
        for name in entry["tests"]:
            if name not in declared:
                failures.append(f"{args.plan} names {name}, which no tests.mk declares")
    newest = max((path.stat().st_mtime for folder in args.sources.split()
                  for path in Path(folder).rglob("*")
                  if path.is_file() and "__pycache__" not in path.parts), default=0.0)
    run_here = {name for name, _ in outcome["PASS"]}
    test_bins, test_logs, not_counted = {}, {}, {}
    for entry in plan:
        if entry["name"] is None:
            continue
        for name in entry["tests"]:
            if name in test_bins or name in test_logs or name in not_counted:
                continue
            if name in run_here:
                test_bins[name] = {}
                for path in test_files[name]:
                    cover_bins(path, test_bins[name])
                continue
            if name in args.tests.split() and name not in skipped:
                not_counted[name] = "failed in this run" if name not in known else "known failing"
                continue
            folder = Path(args.results) / name
            status = folder / "status"
            logs = sorted(folder.glob("seed_*.log"))
            if not status.is_file() or not logs:
                not_counted[name] = f"{'not run under Verilator and ' if name in skipped else ''}" \
                    f"no result in {args.results}"
            elif status.read_text().strip() != "PASS":
                not_counted[name] = "failed in the last run of the simulator"
            elif min(path.stat().st_mtime for path in logs) < newest:
                not_counted[name] = "its last run is older than the sources"
            else:
                test_logs[name] = {}
                for path in logs:
                    for point, value in log_covers(path).items():
                        test_logs[name][point] = max(test_logs[name].get(point, 0.0), value)

    counts = {"hit": 0, "missed": 0, "not run": 0, "no point": 0}
    lines = []
    for entry in plan:
        name, tests = entry["name"], entry["tests"]
        if name is None:
            feature = re.sub(r"[`*]", "", entry["feature"])
            lines.append(f"  no point {feature}")
            counts["no point"] += 1
            continue
        counted = [test for test in tests if test in test_bins or test in test_logs]
        missing = [test for test in tests if test not in counted]
        why = "; ".join(f"{test} {not_counted.get(test, 'not run')}" for test in missing) or "no test"

        # Merge the bins of the counted tests that declare the point
        merged, any_bin, best, declaring, logged = {}, False, 0.0, [], False
        for test in counted:
            if name in test_bins.get(test, {}):
                declaring.append(test)
                group = test_bins[test][name]
                any_bin = group["any"]
                for bin_name, count in group["bins"].items():
                    merged[bin_name] = merged.get(bin_name, 0) + count
            if name in test_logs.get(test, {}):
                declaring.append(test)
                logged = True
                best = max(best, test_logs[test][name])
        bins_hit = sum(count > 0 for count in merged.values())
        hit = bool(merged) and (bins_hit > 0 if any_bin else bins_hit == len(merged))
        hit = hit or best >= 100.0
        details = []
        if merged:
            details.append(f"{bins_hit} of {len(merged)} {'instances' if any_bin else 'bins'}")
        if logged:
            details.append(f"{best:.1f}% in the log")
        detail = ", ".join(details)

        # A point that tests which did not run may still hit is not run, never missed
        if hit:
            counts["hit"] += 1
            lines.append(f"  hit      {name} ({detail}; {', '.join(declaring)})")
        elif missing:
            counts["not run"] += 1
            so_far = f"{detail} in {', '.join(declaring)}; " if declaring else ""
            lines.append(f"  not run  {name} ({so_far}{why})")
        elif not declaring:
            counts["missed"] += 1
            lines.append(f"  missed   {name} (not declared in {', '.join(counted)})")
            failures.append(f"cover point {name} is not declared in its tests")
        else:
            counts["missed"] += 1
            lines.append(f"  missed   {name} ({detail}; {', '.join(declaring)})")
            failures.append(f"cover point {name} is missed")
    report += ["", f"Cover points of the plan ({args.plan}): {counts['hit']} hit, {counts['missed']} missed, "
               f"{counts['not run']} not run, and {counts['no point']} rows without a cover point"] + lines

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
