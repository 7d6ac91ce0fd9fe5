#!/usr/bin/env python3
"""Worst netlist endpoints of the top, timed in the unit layouts"""

import math
import re
import sys
from pathlib import Path


def top_endpoints(build_dir, build):
    report = Path(build_dir, "synth", build, "mg_modem", "report.txt")
    if not report.is_file():
        raise SystemExit(f"endpoints: {report} is missing, run make synth first")
    text = report.read_text()
    if "Worst endpoints of the netlist" not in text:
        raise SystemExit(f"endpoints: {report} has no worst endpoints")
    section = text.split("Worst endpoints of the netlist", 1)[1]
    rows = re.findall(r"^\s*(-?\d+)\s+(\d+)\s+(\S+) -> (\S+)", section, re.M)
    if not rows:
        raise SystemExit(f"endpoints: no endpoint rows in {report}")
    endpoints = []
    for slack, cells, start, end in rows:
        instance, _, inner = end.partition(".")
        if not instance.startswith("u_") or not inner:
            raise SystemExit(f"endpoints: {end} lies in no unit")
        endpoints.append((int(slack), int(cells), start, end, "mg_" + instance[2:], inner))
    return endpoints


def split(build_dir, build):
    units = {}
    for endpoint in top_endpoints(build_dir, build):
        units.setdefault(endpoint[4], []).append(endpoint[5])
    for unit, names in units.items():
        folder = Path(build_dir, "pnr", build, unit)
        if not (folder / "reports" / "asap7" / unit / "base" / "signoff.txt").is_file():
            raise SystemExit(f"endpoints: {unit} of the {build} build has no finished layout, run make pnr")
        (folder / "endpoints.in").write_text("\n".join(dict.fromkeys(names)) + "\n")
    print(" ".join(units))


def table(build_dir, build):
    failed = 0
    print(f"{'netlist':>8} {'routed':>8}  endpoint (unit layout)")
    for slack, cells, start, end, unit, inner in top_endpoints(build_dir, build):
        report = Path(build_dir, "pnr", build, unit, "reports", "asap7", unit, "base", "endpoints.txt")
        text = report.read_text() if report.is_file() else ""
        match = re.search(rf"^endpoint {re.escape(inner)} slack (-?[0-9.]+)", text, re.M)
        if not match:
            print(f"{slack:>8} {'none':>8}  {end} ({unit}): not timed in the layout")
            failed += 1
            continue
        routed = float(match.group(1))
        print(f"{slack:>8} {routed:>8.0f}  {end} ({unit})")
        # The layout prints one decimal, so a slack just under zero reads -0.0
        failed += math.copysign(1.0, routed) < 0
    return 1 if failed else 0


if __name__ == "__main__":
    if len(sys.argv) != 4 or sys.argv[1] not in ("split", "table"):
        raise SystemExit("usage: endpoints.py split|table BUILD_DIR BUILD")
    if sys.argv[1] == "split":
        split(sys.argv[2], sys.argv[3])
    else:
        sys.exit(table(sys.argv[2], sys.argv[3]))
