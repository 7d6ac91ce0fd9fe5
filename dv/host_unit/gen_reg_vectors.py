#!/usr/bin/env python3
"""Write the register vectors of the interface document for the register test.

Each line holds an address, a name, the access type, the reset value and the
mask of the bits a write can set, all taken from doc/interface.rst.
"""
import argparse
import re
import sys

FIELD = re.compile(r"\[(\d+)(?::(\d+))?\]([^\[]*)")


def list_tables(text):
    """Yield every list-table as a list of rows of cell strings."""
    lines = text.splitlines()
    index = 0
    while index < len(lines):
        if lines[index].strip().startswith(".. list-table::"):
            title = lines[index].split("::", 1)[1].strip()
            index += 1
            rows = []
            while index < len(lines) and (lines[index].startswith("   :") or not lines[index].strip()):
                index += 1
            while index < len(lines) and (lines[index].startswith("   ") or not lines[index].strip()):
                line = lines[index]
                if line.startswith("   * - ") or line.rstrip() == "   * -":
                    rows.append([line[7:].strip()])
                elif line.startswith("     - ") or line.rstrip() == "     -":
                    rows[-1].append(line[7:].strip())
                elif line.strip() and rows:
                    rows[-1][-1] += " " + line.strip()
                index += 1
            yield title, rows
        else:
            index += 1


def number(text):
    return int(text.replace("_", ""), 0)


def reset_value(text, build):
    """Reset column: a number, or one number per build."""
    text = text.strip()
    if text == "build":
        return None
    per_build = re.findall(r"(0x[0-9A-Fa-f_]+|\d+) \((large|small)\)", text)
    if per_build:
        for value, name in per_build:
            if name == build:
                return number(value)
        raise ValueError(f"no {build} reset value in {text!r}")
    return number(text.split()[0].rstrip(","))


def write_mask(fields):
    """Bits named by the fields column, read-only fields left out."""
    mask = 0
    found = False
    for high, low, rest in FIELD.findall(fields):
        found = True
        if rest.strip().startswith("(RO)") or " (RO)" in rest.split(",")[0]:
            continue
        high = int(high)
        low = int(low) if low else high
        mask |= ((1 << (high - low + 1)) - 1) << low
    return mask if found else 0xFFFFFFFF


def name_of(cell):
    match = re.search(r"``(\w+)``", cell)
    return match.group(1) if match else cell


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--doc", default="doc/interface.rst")
    parser.add_argument("--build", choices=["large", "small"], default="large")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    with open(args.doc) as handle:
        text = handle.read()

    tables = list(list_tables(text))
    register_map = next(rows for title, rows in tables if title == "Register map")
    ring_rows = next(rows for title, rows in tables
                     if rows and rows[0][:2] == ["Offset in ring", "Name"])
    counter_rows = next(rows for title, rows in tables
                        if rows and rows[0][:2] == ["Offset", "Counter"])
    interrupt_rows = next(rows for title, rows in tables
                          if rows and rows[0][:2] == ["Bit", "Name"])
    snapshot_rows = next(rows for title, rows in tables
                         if rows and rows[0] == ["Offset", "Name", "Fields"])

    vectors = []
    config = []
    masks = {}
    for offset, name, access, reset, fields in register_map[1:]:
        name = name_of(name)
        if "to" in offset:
            continue
        address = number(offset)
        # "as CFG_FWD_PHY" takes the fields of that register
        same = re.match(r"as ``(\w+)``", fields)
        if same:
            fields = masks[same.group(1)]
        if access == "RW/RO":
            base = address
            for ring_offset, ring_name, ring_access, ring_fields in ring_rows[1:]:
                vectors.append((base + number(ring_offset), f"{name}_{name_of(ring_name)}",
                                ring_access, 0, write_mask(ring_fields)))
            continue
        masks[name] = fields
        mask = write_mask(fields)
        if name == "IRQ_ENABLE":
            mask = sum(1 << int(bit) for bit, *_ in interrupt_rows[1:])
        value = reset_value(reset, args.build)
        vectors.append((address, name, access, 0 if value is None else value, mask))
        if name.startswith("CFG_"):
            config.append((address, name, value))

    # Live copies sit 0x100 above their configuration registers
    live = re.search(r"at\s+offset\s+``0x(\w+)``", text)
    live_offset = int(live.group(1), 16) if live else 0x100
    for address, name, value in config:
        vectors.append((address + live_offset, "LIVE_" + name[4:], "RO", value, 0))

    for offset, name, *_ in counter_rows[1:]:
        vectors.append((number(offset), "CNT_" + name_of(name), "RO", 0, 0))

    for offset, name, *_ in snapshot_rows[1:]:
        if "+ 4 k" in offset:
            base = number(offset.split()[0])
            for k in range(64):
                vectors.append((base + 4 * k, f"SNAP_SYM{k}", "RO", 0, 0))
        elif " to " in offset:
            first, last = (number(part) for part in offset.split(" to "))
            for k, address in enumerate(range(first, last + 4, 4)):
                vectors.append((address, f"SNAP_TAP{k}", "RO", 0, 0))
        else:
            vectors.append((number(offset), name_of(name), "RO", 0, 0))

    vectors.sort()
    addresses = [entry[0] for entry in vectors]
    if len(set(addresses)) != len(addresses):
        sys.exit("gen_reg_vectors: an address appears twice in the register tables")

    with open(args.out, "w") as out:
        for address, name, access, value, mask in vectors:
            out.write(f"{address:04x} {name} {access} {value:08x} {mask:08x}\n")
    print(f"gen_reg_vectors: {len(vectors)} registers of the {args.build} build "
          f"written to {args.out}")


if __name__ == "__main__":
    main()
