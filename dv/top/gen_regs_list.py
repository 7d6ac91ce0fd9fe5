#!/usr/bin/env python3
"""Evaluate every macro of the register header with the C compiler."""
import argparse
import os
import re
import subprocess
import sys

OBJECT = re.compile(r"^\s*#define\s+(\w+)\s+(.+?)\s*$")
FUNCTION = re.compile(r"^\s*#define\s+(\w+)\(([^)]*)\)")

# Arguments that reach every field bit and some beyond it
SAMPLES = [0x0, 0x1, 0x3, 0x5A5A5A5A, 0xA5A5A5A5, 0xFFFFFFFF, 0x12345678, 0x7]


def read_macros(path):
    objects, functions = [], []
    with open(path) as header:
        lines = header.read().replace("\\\n", " ").splitlines()
    for line in lines:
        match = FUNCTION.match(line)
        if match:
            params = [p.strip() for p in match.group(2).split(",") if p.strip()]
            functions.append((match.group(1), len(params)))
            continue
        match = OBJECT.match(line)
        if match:
            objects.append(match.group(1))
    return objects, functions


def program(header, objects, functions):
    text = ['#include <stdio.h>', '#include <stddef.h>', f'#include "{header}"', "",
            "int main(void) {"]
    for name in objects:
        text.append(f'  printf("{name} - %llu\\n", (unsigned long long)({name}));')
    for name, count in functions:
        for index, sample in enumerate(SAMPLES):
            args = [SAMPLES[(index + k) % len(SAMPLES)] for k in range(count)]
            call = ", ".join(f"0x{a:X}u" for a in args)
            shown = ",".join(f"{a:X}" for a in args)
            text.append(f'  printf("{name} {shown} %llu\\n", '
                        f'(unsigned long long)({name}({call})));')
    text.append('  printf("sizeof(struct_mg_desc) - %zu\\n", sizeof(struct mg_desc));')
    for field in ("addr", "ctrl", "reserved"):
        text.append(f'  printf("offsetof(mg_desc.{field}) - %zu\\n", '
                    f'offsetof(struct mg_desc, {field}));')
    text += ["  return 0;", "}"]
    return "\n".join(text) + "\n"


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--header", default="include/mg_regs.h")
    parser.add_argument("--out", required=True)
    options = parser.parse_args()

    os.makedirs(options.out, exist_ok=True)
    objects, functions = read_macros(options.header)
    guard = os.path.basename(options.header).upper().replace(".", "_")
    objects = [name for name in objects if name != guard]
    print(f"header {options.header}: {len(objects)} constants, {len(functions)} field macros")

    source = os.path.join(options.out, "regs_list.c")
    binary = os.path.join(options.out, "regs_list")
    with open(source, "w") as handle:
        handle.write(program(os.path.abspath(options.header), objects, functions))
    subprocess.run(["cc", "-std=c11", "-O1", "-Wall", "-Werror", "-o", binary, source],
                   check=True)
    result = subprocess.run([binary], check=True, capture_output=True, text=True)

    listing = os.path.join(options.out, "regs_list.txt")
    with open(listing, "w") as handle:
        handle.write(result.stdout)
    print(f"wrote {len(result.stdout.splitlines())} values to {listing}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
