#!/usr/bin/env python3
"""Reference scenario summary over its jobs."""

import argparse
import pathlib
import re
import sys

ROW_NAMES = ["EXP Tx", "SEQ Tx", "SEQ Re-Tx", "Total Tx", "EXP Rx-ok", "SEQ Rx-ok", "SEQ Rx-Gap", "SEQ Rx-Rep",
             "Total Rx", "PLCW Tx", "PLCW Rx"]
ROWS = len(ROW_NAMES)
SLICE = re.compile(r"^Scenario (SEQ|EXP) ([AB]) to ([AB]): frames (\d+) to (\d+) of (\d+), "
                   r"(\d+) arrived, (\d+) delivered once$")
AHEAD = re.compile(r"^Scenario EXP ([AB]) to ([AB]): (\d+) SEQ frames arrived ahead of the last of (\d+) EXP frames, "
                   r"at most (\d+) allowed$")
TABLE = re.compile(r"^Reference scenario counters, modulation (\d+), code rate (\d+), window (\d+)$")
ROW = re.compile(r"^(\S.*?)\s+(\d+)\s+(\d+)$")
PROGRESS = re.compile(r"^\[(\d+)\] .*\(([\d.]+) us simulated, (\d+) s wall\)$")
TRANSFER = re.compile(r"^\[\d+\] scenario: transfer done in (\d+) clocks")
RUN_LINE = re.compile(r"^(PASS|FAIL) (\S+): (.*)$")
RUN_TIME = re.compile(r" in (\d+) s$")


class Job:
    def __init__(self, name):
        self.name = name
        self.status = "missing"
        self.slices = []
        self.ahead = {}
        self.rate = None
        self.counters = []
        self.clocks = None
        self.transfer = None
        self.sim_wall = None
        self.job_wall = None
        self.problems = []


def read_job(build, name, run_times):
    job = Job(name)
    folder = build / name
    status = folder / "status"
    log = folder / "seed_1.log"
    if status.exists():
        job.status = status.read_text().strip()
    job.job_wall = run_times.get(name)
    if not log.exists():
        job.problems.append(f"no log {log}")
        return job

    lines = log.read_text(errors="replace").splitlines()
    for number, line in enumerate(lines):
        match = SLICE.match(line)
        if match:
            service, source, sink, first, last, total, arrived, once = match.groups()
            job.slices.append((service, source, sink, int(first), int(last), int(total), int(arrived),
                               int(once)))
            continue
        match = AHEAD.match(line)
        if match:
            source, sink, earlier, exp_arrived, allowed = match.groups()
            job.ahead[(source, sink)] = (int(earlier), int(exp_arrived), int(allowed))
            continue
        match = PROGRESS.match(line)
        if match:
            job.clocks = int(match.group(1))
            job.sim_wall = int(match.group(3))
        match = TRANSFER.match(line)
        if match:
            job.transfer = int(match.group(1))
            continue
        match = TABLE.match(line)
        if match:
            job.rate = int(match.group(2))
            rows = lines[number + 2:number + 2 + ROWS]
            for row in rows:
                cells = ROW.match(row)
                if not cells:
                    job.problems.append(f"unreadable counter row '{row}' in {log}")
                    break
                job.counters.append((cells.group(1), int(cells.group(2)), int(cells.group(3))))
    names = [row[0] for row in job.counters]
    if names != ROW_NAMES:
        missing = [name for name in ROW_NAMES if name not in names]
        job.problems.append(f"counter rows {names} in {log}, missing {missing}")
    for source, sink in (("A", "B"), ("B", "A")):
        if (source, sink) not in job.ahead:
            job.problems.append(f"no EXP priority line from {source} to {sink} in {log}")
        elif job.ahead[(source, sink)][0] > job.ahead[(source, sink)][2]:
            job.problems.append(f"EXP {source} to {sink}: {job.ahead[(source, sink)][0]} SEQ frames ahead of "
                                f"the last EXP frame, at most {job.ahead[(source, sink)][2]} allowed")
    if not job.slices:
        job.problems.append(f"no frame slices in {log}")
    if job.transfer is None:
        job.problems.append(f"no transfer time in {log}")
    return job


def read_run_times(path):
    times = {}
    if path is None or not path.exists():
        return times
    for line in path.read_text(errors="replace").splitlines():
        match = RUN_LINE.match(line)
        if match:
            seconds = RUN_TIME.search(match.group(3))
            if seconds:
                times[match.group(2)] = int(seconds.group(1))
    return times


def check_group(label, jobs):
    """Print one group's jobs, coverage and summed rows, and return its problems."""
    problems = []
    print(f"\n{label}")
    print(f"  {'Job':40} {'Result':6} {'Clocks':>11} {'Transfer':>11} {'Sim s':>6} {'Job s':>6}")
    for job in jobs:
        wall = "-" if job.job_wall is None else str(job.job_wall)
        sim = "-" if job.sim_wall is None else str(job.sim_wall)
        print(f"  {job.name:40} {job.status:6} {job.clocks or 0:>11} {job.transfer or 0:>11} {sim:>6} {wall:>6}")
        if job.status != "PASS":
            problems.append(f"{job.name} did not pass")
        problems.extend(job.problems)

    # Check that the slices of each service tile the image once each way
    totals = {slice[5] for job in jobs for slice in job.slices}
    if len(totals) != 1:
        problems.append(f"jobs disagree on the frames in the image: {sorted(totals)}")
        return problems
    total = totals.pop()
    for service in ("SEQ", "EXP"):
        for source, sink in (("A", "B"), ("B", "A")):
            covered = [0] * total
            arrived = 0
            once = 0
            for job in jobs:
                for slice in job.slices:
                    if slice[:3] != (service, source, sink):
                        continue
                    for index in range(slice[3], slice[4] + 1):
                        covered[index] += 1
                    arrived += slice[6]
                    once += slice[7]
            missing = covered.count(0)
            repeated = sum(1 for count in covered if count > 1)
            if missing or repeated:
                problems.append(f"{service} {source} to {sink}: {missing} frames in no job, "
                                f"{repeated} in more than one")
            if service == "SEQ":
                print(f"  SEQ {source} to {sink}: {once} of {total} frames delivered exactly once")
                if once != total:
                    problems.append(f"SEQ {source} to {sink}: {once} of {total} frames delivered exactly once")
            else:
                ahead = [job.ahead[(source, sink)] for job in jobs if (source, sink) in job.ahead]
                print(f"  EXP {source} to {sink}: {arrived} of {total} frames arrived, "
                      f"{sum(entry[0] for entry in ahead)} SEQ frames ahead of the last in its job")

    # Sum the counter rows over the jobs
    if any([row[0] for row in job.counters] != ROW_NAMES for job in jobs):
        problems.append("counter rows missing or named differently")
        return problems
    names = ROW_NAMES
    heading = "one session" if len(jobs) == 1 else f"summed over {len(jobs)} jobs"
    print(f"\n  {'Counter':22} {'A':>10} {'B':>10}   {heading}")
    for k, name in enumerate(names):
        a = sum(job.counters[k][1] for job in jobs)
        b = sum(job.counters[k][2] for job in jobs)
        print(f"  {name:22} {a:>10} {b:>10}")
    return problems


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=pathlib.Path, default=pathlib.Path("build"))
    parser.add_argument("--run-log", type=pathlib.Path, help="output of make test, for job times")
    parser.add_argument("groups", nargs="+", help="LABEL=TEST,TEST,... for each code rate")
    options = parser.parse_args()

    run_times = read_run_times(options.run_log)
    problems = []
    for group in options.groups:
        label, _, names = group.partition("=")
        if not names:
            print(f"scenario: group '{group}' names no jobs")
            return 1
        jobs = [read_job(options.build, name, run_times) for name in names.split(",")]
        problems.extend(f"{label}: {problem}" for problem in check_group(label, jobs))

    print()
    for problem in problems:
        print(f"FAIL {problem}")
    print("scenario: " + ("every check passed" if not problems else f"{len(problems)} problems"))
    return 1 if problems else 0


if __name__ == "__main__":
    sys.exit(main())
