#!/usr/bin/env python3
"""Draw one-line mutants across the units and append them to the mutant table.

Lines are drawn with shuf from a fixed random source, half from control logic
and half from datapath logic, and each drawn line gets the first fault of the
fixed operator list that applies to it. Rows already in the table are kept, so
a later draw only adds rows.
"""
import argparse
import csv
import os
import re
import subprocess
import sys

UNITS = ["dfe", "acq", "trk", "dmp", "ldd", "tx", "cs", "arq", "mac", "buf", "host"]
TABLE = "dv/mutants/mutants.tsv"
FIELDS = ["id", "unit", "file", "line", "kind", "old", "new", "test"]

# Fixed operator list, tried in this order on each drawn line
OPERATORS = [
    ("eq_to_ne", r"==", "!="),
    ("ne_to_eq", r"!=", "=="),
    ("and_to_or", r"&&", "||"),
    ("or_to_and", r"\|\|", "&&"),
    ("inc_to_dec", r"\+ 1'b1", "- 1'b1"),
    ("add_to_sub", r"(?<=\w|\)) \+ (?=\w|\()", " - "),
    ("sub_to_add", r"(?<=\w|\)) - (?=\w|\()", " + "),
    ("lt_to_le", r"(?<=\w|\)) < (?=\w|\()", " <= "),
    ("gt_to_ge", r"(?<=\w|\)) > (?=\w|\()", " >= "),
    ("one_to_zero", r"1'b1", "1'b0"),
    ("zero_to_one", r"1'b0", "1'b1"),
    ("drop_not", r"!(?=[\w(])", ""),
    ("drop_invert", r"~(?=[\w(])", ""),
    ("fill_to_ones", r"'0", "'1"),
    ("shift_left_to_right", r"(?<![<'])<<(?![<=])", ">>"),
    ("shift_right_to_left", r"(?<!>)>>(?![>=])", "<<"),
    ("xor_to_or", r"\^", "|"),
]

CONTROL_WORDS = re.compile(
    r"\b(if|case|state\w*|\w*valid\w*|\w*ready\w*|\w*grant\w*|\w*last\w*|\w*done\w*|"
    r"\w*busy\w*|\w*abort\w*|\w*owner\w*|\w*start\w*|\w*enable\w*|\w*lock\w*|\w*_en\w*)\b")
RESET = re.compile(r"^if \(!\w*rst\w*\)")
SKIP = re.compile(r"^\s*(//|`|import|module|endmodule|logic|input|output|localparam|parameter|"
                  r"typedef|function|endfunction|end|begin|else\s*begin|default|genvar|assert|"
                  r"\)|\(|\.|\w+\s*:\s*assert)")


def candidates():
    rows = []
    for unit in UNITS:
        folder = os.path.join("rtl", unit)
        if not os.path.isdir(folder):
            continue
        for name in sorted(os.listdir(folder)):
            if not name.endswith(".sv") or name.endswith("_pkg.sv"):
                continue
            path = os.path.join(folder, name)
            in_assert = False
            in_reset = False
            with open(path) as handle:
                for number, text in enumerate(handle, 1):
                    stripped = text.strip()
                    if "MG_ASSERT" in stripped:
                        in_assert = True
                    if in_assert:
                        in_assert = not stripped.endswith(")")
                        continue
                    # Reset branches only load constants, so a fault there says little
                    if RESET.search(stripped):
                        in_reset = True
                        continue
                    if in_reset:
                        in_reset = not stripped.startswith("end")
                        continue
                    if not stripped or SKIP.match(stripped):
                        continue
                    if not any(re.search(pattern, text) for _, pattern, _ in OPERATORS):
                        continue
                    kind = "control" if CONTROL_WORDS.search(text) else "data"
                    rows.append((unit, path, number, kind, text.rstrip("\n")))
    return rows


def shuf(lines, count, seed):
    source = f"/tmp/mutant_seed_{seed}"
    with open(source, "wb") as handle:
        handle.write((f"mangaia-isl mutants {seed}\n" * 4096).encode())
    result = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"],
                            input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    os.remove(source)
    return [line for line in result.stdout.splitlines() if line]


def mutate(text):
    for _, pattern, replacement in OPERATORS:
        new, count = re.subn(pattern, replacement, text, count=1)
        if count and new != text:
            return new
    return None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--tests", default="dv/mutants/unit_tests.tsv")
    args = parser.parse_args()

    tests = {}
    with open(args.tests) as handle:
        for row in csv.reader(handle, delimiter="\t"):
            if row and not row[0].startswith("#"):
                tests[row[0]] = row[1]

    rows = []
    if os.path.exists(TABLE):
        with open(TABLE) as handle:
            rows = list(csv.DictReader(handle, delimiter="\t"))
    taken = {(row["file"], row["line"]) for row in rows}

    pool = [c for c in candidates() if (c[1], str(c[2])) not in taken and c[0] in tests]
    keys = {f"{unit}|{path}|{number}": (unit, path, number, kind, text)
            for unit, path, number, kind, text in pool}
    control = [key for key, value in keys.items() if value[3] == "control"]
    data = [key for key, value in keys.items() if value[3] == "data"]
    half = args.count // 2
    drawn = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)

    next_id = 1 + max([int(row["id"][1:]) for row in rows] or [0])
    for key in drawn:
        unit, path, number, kind, text = keys[key]
        new = mutate(text)
        rows.append({"id": f"M{next_id:02d}", "unit": unit, "file": path, "line": str(number),
                     "kind": kind, "old": text.strip(), "new": new.strip(), "test": tests[unit]})
        next_id += 1

    with open(TABLE, "w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=FIELDS, delimiter="\t", lineterminator="\n")
        writer.writeheader()
        writer.writerows(rows)
    print(f"draw_mutants: {len(drawn)} rows added, {len(rows)} in {TABLE}")


if __name__ == "__main__":
    sys.exit(main())
