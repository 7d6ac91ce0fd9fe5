#!/usr/bin/env python3
# Totals of a measurement run as parallel parts, against its target
import argparse
import os
import re
import sys

FIELDS = ("bursts", "locked", "false_locks", "in_time", "blocks", "errors", "survey_bursts",
          "markers", "found", "alarmed")


def read_part(build, name):
    """Totals of one part, or the reason it has none."""
    folder = os.path.join(build, name)
    try:
        with open(os.path.join(folder, "status")) as source:
            status = source.read().strip()
    except OSError:
        return None, "did not run"
    if status != "PASS":
        return None, f"ended with {status or 'no status'}, see {folder}"
    try:
        with open(os.path.join(folder, "seed_1.log")) as source:
            lines = [line for line in source if line.startswith("RESULT ")]
    except OSError:
        return None, "has no log"
    if len(lines) != 1:
        return None, f"printed {len(lines)} RESULT lines"
    values = dict(re.findall(r"(\w+)=(\d+)", lines[0]))
    if set(values) != set(FIELDS):
        return None, "printed a RESULT line with other fields"
    return {key: int(value) for key, value in values.items()}, None


def bound(text):
    numerator, denominator, value = text.split(":")
    if numerator not in FIELDS or denominator not in FIELDS:
        raise argparse.ArgumentTypeError(f"unknown field in {text}")
    return numerator, denominator, float(value)


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", default="build")
    parser.add_argument("--name", required=True, help="measurement, for the report")
    parser.add_argument("--parts", nargs="+", required=True, help="test names of the parts")
    parser.add_argument("--at-least", type=bound, action="append", default=[],
                        metavar="NUM:DEN:VALUE")
    parser.add_argument("--at-most", type=bound, action="append", default=[],
                        metavar="NUM:DEN:VALUE")
    args = parser.parse_args()

    # read every part, a missing or failed one fails the measurement
    totals = dict.fromkeys(FIELDS, 0)
    failed = False
    for part in args.parts:
        values, reason = read_part(args.build, part)
        if values is None:
            print(f"FAIL {args.name}: part {part} {reason}")
            failed = True
            continue
        print(f"  {part}: " + " ".join(f"{key}={values[key]}" for key in FIELDS if values[key]))
        for key in FIELDS:
            totals[key] += values[key]
    report = " ".join(f"{key}={value}" for key, value in totals.items())
    print(f"{args.name}: {len(args.parts)} parts, {report}")
    if failed:
        return 1

    # each bound on a ratio of the totals
    for numerator, denominator, value, at_least in \
            [b + (True,) for b in args.at_least] + [b + (False,) for b in args.at_most]:
        if totals[denominator] == 0:
            print(f"FAIL {args.name}: no {denominator} counted")
            failed = True
            continue
        ratio = totals[numerator] / totals[denominator]
        met = ratio >= value if at_least else ratio <= value
        relation = "at least" if at_least else "at most"
        print(f"{args.name}: {numerator} {totals[numerator]} of {denominator} "
              f"{totals[denominator]} ({ratio:.4f}), target {relation} {value}: "
              f"{'met' if met else 'FAIL'}")
        failed |= not met
    with open(os.path.join(args.build, f"{args.name}.summary"), "w") as out:
        out.write(f"{report} {'FAIL' if failed else 'PASS'}\n")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
