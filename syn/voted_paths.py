#!/usr/bin/env python3
"""Routed paths between copies of voted registers"""

import math
import re
import sys
from pathlib import Path

PEERS = re.compile(
    r"^register (\S+) copy ([0-2]) bits (\d+) reached (\d+)(?: slack (-?[0-9.]+) from (\S+) to (\S+)"
    r" same_bit (?:none|(-?[0-9.]+) from \S+ to \S+))?$"
)
VOTER = re.compile(
    r"^voter (\S+) copy ([0-2]) bits (\d+) reached (\d+) other_bit (\d+) slack (-?[0-9.]+) from (\S+) to (\S+)$"
)


def read_report(path):
    if not path.is_file():
        raise SystemExit(f"voted paths: {path} is missing")
    lines = path.read_text().splitlines()
    if not lines or not re.match(r"^registers \d+$", lines[0]):
        raise SystemExit(f"voted paths: {path} has no register count")
    registers = int(lines[0].split()[1])
    peers, voters, faults, unreached = [], [], [], []
    ties = None
    for line in lines[1:]:
        if match := PEERS.match(line):
            register, copy, bits, reached, slack, start, end, same = match.groups()
            if slack is None and reached != "0":
                faults.append(line)
                continue
            peers.append({"register": register, "copy": int(copy), "bits": int(bits),
                          "reached": int(reached), "slack": None if slack is None else float(slack),
                          "start": start, "end": end, "same": None if same is None else float(same)})
        elif match := VOTER.match(line):
            register, copy, bits, reached, other, slack, start, end = match.groups()
            voters.append({"register": register, "copy": int(copy), "bits": int(bits),
                           "reached": int(reached), "other": int(other), "slack": float(slack),
                           "start": start, "end": end})
        elif match := re.match(r"^voter ties (\d+)$", line):
            ties = int(match.group(1))
        elif match := re.match(r"^unreached (\S+) copy ([0-2]) bit (\d+) (\S+)$", line):
            unreached.append(match.group(4))
        else:
            faults.append(line)
    if registers == 0:
        faults.append("no voted register found")
    if ties is None:
        faults.append("the report has no voter pass")
    for name, rows in (("peer", peers), ("voter", voters)):
        if len(rows) != 3 * registers:
            faults.append(f"{len(rows)} copies have a {name} path of {3 * registers}")
    return peers, voters, ties, unreached, faults


def print_rows(title, rows, same_column):
    rows.sort(key=lambda row: float("inf") if row["slack"] is None else row["slack"])
    print(title)
    heading = f"  {'slack':>7} {'same bit' if same_column else 'other':>8} {'bits':>5} {'reached':>7}  register, copy"
    print(heading)
    for row in rows:
        if row["slack"] is None:
            print(f"  {'none':>7} {'-':>8} {row['bits']:5} {row['reached']:7}  "
                  f"{row['register']}, copy {row['copy']}")
            continue
        if same_column:
            extra = "-" if row["same"] is None else f"{row['same']:.0f}"
        else:
            extra = str(row["other"])
        print(f"  {row['slack']:7.0f} {extra:>8} {row['bits']:5} {row['reached']:7}  "
              f"{row['register']}, copy {row['copy']}")
    if rows:
        print(f"  latest: {rows[0]['start']} -> {rows[0]['end']}")
        bits = sum(row["bits"] for row in rows)
        reached = sum(row["reached"] for row in rows)
        print(f"  {reached} of {bits} copy bits reached from their peers")


def main():
    if len(sys.argv) != 3:
        print("usage: voted_paths.py PNR_FOLDER TOP")
        return 2
    folder, top = Path(sys.argv[1]), sys.argv[2]
    peers, voters, ties, unreached, faults = read_report(folder / "reports" / "asap7" / top / "base" / "voted_paths.txt")
    print_rows(f"voted paths of {top}, setup slack at WC in ps, from the peer copies as laid out:", peers, True)
    print_rows(f"voted paths of {top}, through the voters with {ties} enable pins inverted:", voters, False)
    faults += [f"no voter path reaches {name}" for name in unreached]
    for fault in faults:
        print(f"voted paths: {top}: {fault}")
    # The layout prints one decimal, so a slack just under zero reads -0.0
    late = [row for row in peers + voters
            if row["slack"] is not None and math.copysign(1.0, row["slack"]) < 0]
    if late:
        print(f"voted paths: {top}: {len(late)} rows miss the clock")
    return 1 if faults or late else 0


if __name__ == "__main__":
    sys.exit(main())
