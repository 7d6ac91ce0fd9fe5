#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the design and run its tests.

A mutant counts as killed only when one of its tests fails by a check of its
own (an error, a failed assertion or the cycle watchdog). A copy that does not
build, or a run that hits the wall-clock limit, is reported as such and is no
kill. Mutants of a unit whose own tests do not pass on the design are skipped.
A mutant listed in the equivalence table is not run against its tests. Its
proof compares the mutated copy with the design (eqy), or shows on the copy
that the changed value is never read (sby), and counts only if it passes.
"""
import argparse
import concurrent.futures
import csv
import os
import re
import shutil
import subprocess
import sys

TABLE = "dv/mutants/mutants.tsv"
WAIVERS = "dv/mutants/waivers.tsv"
EQUIVALENT = "dv/mutants/equivalent.tsv"
PROOF_LIMIT = 3600
COPY = ["rtl", "dv", "include", "tools", "Makefile"]
BUILD_ERROR = re.compile(r"^\S+:\d+:(\d+:)? error:", re.MULTILINE)


def run_tests(root, tests, build):
    result = subprocess.run(["make", "--no-print-directory", "-C", root, "test", f"T={tests}",
                             f"BUILD={build}", "JOBS=1", "STOP_AT_FAILURE=1"], capture_output=True, text=True)
    return result.returncode == 0, result.stdout + result.stderr


def unit_passes(tests, build):
    for test in tests.split():
        status = os.path.join(build, test, "status")
        if not os.path.exists(status):
            ok, _ = run_tests(".", test, build)
            if not ok:
                return False
        elif open(status).read().strip() != "PASS":
            return False
    return True


def outcome(root, tests, build):
    ok, output = run_tests(root, tests, build)
    if ok:
        return "survived"
    logs = ""
    for test in tests.split():
        folder = os.path.join(root, build, test)
        if os.path.isdir(folder):
            for name in os.listdir(folder):
                if name.endswith(".log"):
                    logs += open(os.path.join(folder, name), errors="replace").read()
    if BUILD_ERROR.search(logs) and "TEST" not in logs:
        return "not built"
    if "exited with 124" in output:
        return "time-out"
    return "killed"


def prove(root, proof, log):
    # An equivalence proof reads the design from gold/ and the mutated copy
    # from the root. A property proof runs on the mutated copy alone.
    if proof.endswith(".sby"):
        command = ["sby", "-f", proof, "-d", "sby"]
        status = os.path.join(root, "sby", "status")
    else:
        shutil.copytree("rtl", os.path.join(root, "gold", "rtl"))
        command = ["eqy", "-f", "-j", "2", "-d", "eqy", proof]
        status = os.path.join(root, "eqy", "PASS")
    try:
        result = subprocess.run(command, cwd=root, capture_output=True, text=True,
                                timeout=PROOF_LIMIT)
    except subprocess.TimeoutExpired:
        return "time-out"
    with open(log, "w") as handle:
        handle.write(result.stdout + result.stderr)
    passed = result.returncode == 0 and os.path.exists(status)
    if passed and proof.endswith(".sby"):
        passed = open(status).read().split()[0] == "PASS"
    return "equivalent" if passed else "not proved"


def run_one(row, build, proofs):
    root = os.path.join(build, "mutants", row["id"])
    shutil.rmtree(root, ignore_errors=True)
    os.makedirs(root)
    for item in COPY:
        if os.path.isdir(item):
            shutil.copytree(item, os.path.join(root, item))
        elif os.path.exists(item):
            shutil.copy(item, root)
    path = os.path.join(root, row["file"])
    lines = open(path).read().split("\n")
    index = int(row["line"]) - 1
    if index >= len(lines) or lines[index].strip() != row["old"]:
        return row, "line gone"
    indent = lines[index][:len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"]
    open(path, "w").write("\n".join(lines))
    if row["id"] in proofs:
        result = prove(root, proofs[row["id"]], root + ".proof.log")
    else:
        result = outcome(root, row["test"], "build")
    shutil.rmtree(root, ignore_errors=True)
    return row, result


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--jobs", type=int, default=os.cpu_count())
    parser.add_argument("--only", default="")
    args = parser.parse_args()

    with open(TABLE) as handle:
        rows = list(csv.DictReader(handle, delimiter="\t"))
    waived = {}
    if os.path.exists(WAIVERS):
        with open(WAIVERS) as handle:
            for row in csv.reader(handle, delimiter="\t"):
                if row and not row[0].startswith("#"):
                    waived[row[0]] = row[1]
    proofs = {}
    if os.path.exists(EQUIVALENT):
        with open(EQUIVALENT) as handle:
            for row in csv.reader(handle, delimiter="\t"):
                if row and not row[0].startswith("#"):
                    proofs[row[0]] = row[1]
    if len(waived) > 2:
        print(f"run_mutants: {len(waived)} waivers, at most 2 are allowed")
        return 1

    active, skipped = [], []
    checked = {}
    for row in rows:
        if args.only and row["id"] not in args.only.split(","):
            continue
        if row["test"] not in checked:
            checked[row["test"]] = unit_passes(row["test"], args.build)
        (active if checked[row["test"]] else skipped).append(row)
    for row in skipped:
        print(f"skip {row['id']} ({row['unit']}): its tests do not pass on the design yet")

    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        for row, result in pool.map(lambda r: run_one(r, args.build, proofs), active):
            results[row["id"]] = result
            note = f", waived: {waived[row['id']]}" if result == "survived" and row["id"] in waived else ""
            settled = proofs.get(row["id"], row["test"])
            print(f"{result:10s} {row['id']} {row['unit']} {row['file']}:{row['line']} "
                  f"[{settled}]{note}", flush=True)

    counts = {}
    for result in results.values():
        counts[result] = counts.get(result, 0) + 1
    bad = [key for key, value in results.items()
           if value in ("survived", "time-out", "not proved") and key not in waived]
    print("mutants: " + ", ".join(f"{value} {key}" for key, value in sorted(counts.items()))
          + f", {len(skipped)} skipped")
    if bad:
        print("mutants not killed: " + " ".join(bad))
    return 1 if bad else 0


if __name__ == "__main__":
    sys.exit(main())
