#!/usr/bin/env python3
"""Netlist copy with the resets of some flip-flops cut"""

import argparse
import re
import sys

parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("out")
parser.add_argument("--prefix", required=True, help="instance names that start with this lose their reset")
args = parser.parse_args()

# Tie RESETN of each matching flip-flop high, so it powers up unknown
pattern = re.compile(r"^(\s*DFFASR\w+ \\" + re.escape(args.prefix) + r"\S*\s+\()(.*?)(\);)", re.M | re.S)
count = 0


def cut(match):
    global count
    count += 1
    body = re.sub(r"\.RESETN\([^)]*\)", ".RESETN(1'b1)", match.group(2))
    return match.group(1) + body + match.group(3)


with open(args.netlist) as handle:
    text = handle.read()
text = pattern.sub(cut, text)
if count == 0:
    sys.exit(f"unreset: no flip-flop starts with {args.prefix}")
with open(args.out, "w") as handle:
    handle.write(text)
print(f"unreset: {count} flip-flops under {args.prefix} lost their reset")
