#!/usr/bin/env python3
"""Layout results of the routed units"""

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
COLUMNS = {
    "cells": "Cells",
    "WC setup": "Setup WC",
    "WC hold": "Hold WC",
    "BC setup": "Setup BC",
    "BC hold": "Hold BC",
    "WC recovery": "Recovery WC",
    "WC removal": "Removal WC",
    "BC recovery": "Recovery BC",
    "BC removal": "Removal BC",
    "unrouted": "Unrouted nets",
    "DRC": "DRC violations",
    "equivalence": "Equivalence",
    "commit": "Commit",
}
SLACKS = ("WC setup", "WC hold", "BC setup", "BC hold",
          "WC recovery", "WC removal", "BC recovery", "BC removal")


class Missing(Exception):
    pass


def read_json(path, key):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    data = json.loads(path.read_text())
    if key not in data:
        raise Missing(f"{path} has no {key}")
    return data[key]


def read_signoff(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    text = path.read_text()
    slacks = {}
    for corner in CORNERS:
        for delay in ("max", "min"):
            match = re.search(rf"^slack {corner} {delay} (-?[0-9.]+)$", text, re.M)
            if not match:
                raise Missing(f"{path} has no {delay} slack at {corner}")
            slacks[corner, delay] = float(match.group(1))
        for check in ("recovery", "removal"):
            match = re.search(rf"^{check} {corner} (-?[0-9.]+)$", text, re.M)
            if not match:
                raise Missing(f"{path} has no {check} slack at {corner}")
            slacks[corner, check] = float(match.group(1))
    match = re.search(r"^nets (\d+) unrouted (\d+)$", text, re.M)
    if not match:
        raise Missing(f"{path} has no net count")
    return slacks, int(match.group(1)), int(match.group(2))


def read_equivalence(path):
    if not path.is_file():
        raise Missing(f"{path} is missing")
    words = path.read_text().split()
    if not words or words[0] not in ("pass", "fail"):
        raise Missing(f"{path} has no verdict")
    return words


def unit_row(folder, top):
    folder = Path(folder)
    logs = folder / "logs" / "asap7" / top / "base"
    reports = folder / "reports" / "asap7" / top / "base"
    drc = int(read_json(logs / "5_2_route.json", "detailedroute__route__drc_errors"))
    cells = int(read_json(logs / "6_report.json", "finish__design__instance__count__stdcell"))
    slacks, nets, unrouted = read_signoff(reports / "signoff.txt")
    equivalence = read_equivalence(folder / "equiv" / "result.txt")
    commit = folder / "commit.txt"
    commit = " ".join(commit.read_text().split()) if commit.is_file() else "not recorded"
    row = {
        "cells": cells,
        "WC setup": slacks["WC", "max"],
        "WC hold": slacks["WC", "min"],
        "BC setup": slacks["BC", "max"],
        "BC hold": slacks["BC", "min"],
        "WC recovery": slacks["WC", "recovery"],
        "WC removal": slacks["WC", "removal"],
        "BC recovery": slacks["BC", "recovery"],
        "BC removal": slacks["BC", "removal"],
        "nets": nets,
        "unrouted": unrouted,
        "DRC": drc,
        "commit": commit,
        "equivalence": "proved" if equivalence[0] == "pass" else f"not proved (exit {equivalence[1]})",
    }
    if equivalence[0] == "pass":
        row["equivalence"] += f" in {int(equivalence[1]):,} s"
    # Sign-off prints one decimal, so a slack just under zero reads -0.0
    failures = [name for name in SLACKS if math.copysign(1.0, row[name]) < 0]
    if unrouted:
        failures.append("unrouted nets")
    if drc:
        failures.append("DRC")
    if equivalence[0] != "pass":
        failures.append("equivalence")
    return row, failures


def main():
    if len(sys.argv) == 4 and sys.argv[1] == "row":
        folder, top = sys.argv[2], sys.argv[3]
        print(f"pnr: {top}: reading the reports")
        try:
            row, failures = unit_row(folder, top)
        except Missing as error:
            print(f"pnr: {top}: {error}")
            return 1
        Path(folder, "row.json").write_text(json.dumps(row) + "\n")
        print(f"pnr: {top}: {row['cells']} cells, slack in ps: "
              f"WC setup {row['WC setup']:.1f}, WC hold {row['WC hold']:.1f}, "
              f"BC setup {row['BC setup']:.1f}, BC hold {row['BC hold']:.1f}, "
              f"WC recovery {row['WC recovery']:.1f}, WC removal {row['WC removal']:.1f}, "
              f"BC recovery {row['BC recovery']:.1f}, BC removal {row['BC removal']:.1f}; "
              f"{row['unrouted']} of {row['nets']} nets unrouted, {row['DRC']} DRC violations, "
              f"equivalence {row['equivalence']}")
        if failures:
            print(f"pnr: {top}: failed on {', '.join(failures)}")
            return 1
        return 0
    if len(sys.argv) == 3 and sys.argv[1] == "table":
        print_table(Path(sys.argv[2]))
        return 0
    print("usage: pnr_result.py row FOLDER TOP | table PNR_FOLDER")
    return 2


def print_table(root):
    rows = sorted(root.glob("*/*/row.json"))
    print(".. list-table::\n   :header-rows: 1\n")
    print("   * - Build\n     - Unit")
    for title in COLUMNS.values():
        print(f"     - {title}")
    for path in rows:
        row = json.loads(path.read_text())
        print(f"   * - {path.parent.parent.name}\n     - ``{path.parent.name}``")
        for column in COLUMNS:
            value = row.get(column, "not recorded")
            if isinstance(value, float):
                value = f"{value:,.0f} ps"
            elif column == "cells":
                value = f"{value:,}"
            elif column == "commit" and value != "not recorded":
                commit, _, note = value.partition(" ")
                value = f"``{commit}`` {note}".strip()
            print(f"     - {value}")


if __name__ == "__main__":
    sys.exit(main())
