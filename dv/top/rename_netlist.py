#!/usr/bin/env python3
"""Netlist copy with its top module renamed"""

import argparse
import re
import sys


def declaration(name):
    return re.compile(r"^(\s*module\s+)" + re.escape(name) + r"\b", re.M)


parser = argparse.ArgumentParser()
parser.add_argument("netlist")
parser.add_argument("out")
parser.add_argument("--top", required=True, help="module name in the netlist")
parser.add_argument("--name", required=True, help="module name in the copy")
args = parser.parse_args()

with open(args.netlist) as handle:
    text = handle.read()

# Rename the declaration alone. The netlist is flat, so nothing instantiates
# the top, and a second declaration or an instance of it means another netlist.
if declaration(args.name).search(text):
    sys.exit(f"rename: {args.netlist} already declares {args.name}")
text, count = declaration(args.top).subn(r"\g<1>" + args.name, text)
if count != 1:
    sys.exit(f"rename: {count} declarations of {args.top} in {args.netlist}, expected 1")
if re.search(r"^\s*" + re.escape(args.top) + r"\s", text, re.M):
    sys.exit(f"rename: {args.netlist} instantiates {args.top}")

with open(args.out, "w") as handle:
    handle.write(text)
print(f"rename: {args.top} of {args.netlist} is {args.name} in {args.out}")
