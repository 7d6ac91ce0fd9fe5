#!/usr/bin/env python3
"""Compare the register header with the register map of the RTL.

Every macro of include/mg_regs.h is evaluated and compared with its
counterpart in rtl/host/mg_host_pkg.sv (addresses, bit positions and field
ranges) or in rtl/mg_pkg.sv (enumerations), and every register address of
the RTL must appear in the header. The result file holds the counts.
"""
import argparse
import re
import sys

# Header names whose RTL counterpart is spelled differently
ALIASES = {
    "END_REFETCH_ERROR": "END_REFETCH_ERR",
    "TXS_ACKED": "TXD_ACKED",
    "TXS_SENT": "TXD_SENT",
    "TXS_UNCONFIRMED": "TXD_UNCONFIRMED",
    "TXS_DROPPED": "TXD_DROPPED",
}

C_TYPES = {"uint64_t": 8, "uint32_t": 4, "uint16_t": 2, "uint8_t": 1}


def c_to_python(expression):
    expression = re.sub(r"\b(0x[0-9A-Fa-f]+|\d+)[uU]\b", r"\1", expression)
    return expression.replace("/*", "#").split("#")[0]


def read_header(path):
    objects, functions, structs = {}, {}, {}
    with open(path) as handle:
        text = handle.read().replace("\\\n", " ")
    for line in text.splitlines():
        match = re.match(r"\s*#define\s+(\w+)\(([^)]*)\)\s+(.+)$", line)
        if match:
            params = [p.strip() for p in match.group(2).split(",")]
            functions[match.group(1)] = (params, c_to_python(match.group(3)))
            continue
        match = re.match(r"\s*#define\s+(\w+)\s+(.+)$", line)
        if match:
            objects[match.group(1)] = eval(c_to_python(match.group(2)))
    for name, body in re.findall(r"struct\s+(\w+)\s*\{([^}]*)\}", text):
        offset, fields = 0, {}
        for ctype, field in re.findall(r"(\w+)\s+(\w+);", body):
            size = C_TYPES[ctype]
            offset = (offset + size - 1) // size * size
            fields[field] = offset
            offset += size
        structs[name] = (fields, offset)
    return objects, functions, structs


def sv_number(text, known):
    text = text.strip().replace("_", "")
    match = re.fullmatch(r"(\d+)?'([hdb])([0-9A-Fa-f]+)", text)
    if match:
        return int(match.group(3), {"h": 16, "d": 10, "b": 2}[match.group(2)])
    if re.fullmatch(r"\d+", text):
        return int(text)
    if text in known:
        return known[text]
    return None


def read_package(path, known=None):
    values = dict(known or {})
    with open(path) as handle:
        text = handle.read()
    for name, value in re.findall(r"localparam\s+[\w\s\[\]:\-]*?\b(\w+)\s*=\s*([^;]+);", text):
        number = sv_number(value, values)
        if number is not None:
            values[name] = number
    for body in re.findall(r"typedef\s+enum[^{]*\{([^}]*)\}", text):
        for name, value in re.findall(r"(\w+)\s*=\s*([^,\s]+)", body):
            number = sv_number(value, values)
            if number is not None:
                values[name] = number
    return values


class Checker:
    def __init__(self):
        self.compared = 0
        self.errors = 0

    def expect(self, what, header_value, rtl_value):
        self.compared += 1
        if rtl_value is None:
            self.errors += 1
            print(f"MISMATCH {what}: header {header_value:#x}, no counterpart in the RTL")
        elif header_value != rtl_value:
            self.errors += 1
            print(f"MISMATCH {what}: header {header_value:#x}, RTL {rtl_value:#x}")


def field_of(function, params, argument):
    """Least significant bit and width of the field a macro extracts or places."""
    def call(value):
        args = {p: (value if p == argument else 0) for p in params}
        return eval(function, {}, args)

    full = call(0xFFFFFFFF)
    width = bin(full).count("1")
    if call(1) != 0:
        low = (full & -full).bit_length() - 1
    else:
        low = next(k for k in range(32) if call(1 << k) != 0)
    return low, width


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--header", default="include/mg_regs.h")
    parser.add_argument("--package", default="rtl/mg_pkg.sv")
    parser.add_argument("--host-package", default="rtl/host/mg_host_pkg.sv")
    parser.add_argument("--out", required=True)
    args = parser.parse_args()

    objects, functions, structs = read_header(args.header)
    base = read_package(args.package)
    rtl = read_package(args.host_package, base)
    check = Checker()
    print(f"check_regs_header: {len(objects)} constants and {len(functions)} macros in "
          f"{args.header}")

    # Constants: addresses, single bits, values and enumerations
    seen_addresses = set()
    for macro, value in sorted(objects.items()):
        if not macro.startswith("MG_") or macro.endswith("_H"):
            continue
        name = ALIASES.get(macro[3:], macro[3:])
        if "REG_" + name in rtl:
            check.expect(macro, value, rtl["REG_" + name])
            seen_addresses.add("REG_" + name)
        elif name + "_BIT" in rtl and value and value & (value - 1) == 0:
            check.expect(macro + " bit", value.bit_length() - 1, rtl[name + "_BIT"])
        else:
            check.expect(macro, value, rtl.get(name))

    # Macros: fields, the live offset and the indexed windows
    for macro, (params, body) in sorted(functions.items()):
        name = macro[3:]
        if name == "LIVE":
            check.expect(macro + " offset", eval(body, {}, {params[0]: 0}), rtl.get("LIVE_OFFSET"))
            check.expect(macro + " of 0x40", eval(body, {}, {params[0]: 0x40}) - 0x40,
                         rtl.get("LIVE_OFFSET"))
        elif name in ("SNAP_TAP", "SNAP_SYM"):
            first = eval(body, {}, {params[0]: 0})
            check.expect(macro + " base", first, rtl.get("REG_" + name))
            check.expect(macro + " stride", eval(body, {}, {params[0]: 1}) - first, 4)
            seen_addresses.add("REG_" + name)
        elif len(params) > 1:
            for param in params:
                low, width = field_of(body, params, param)
                field = name + "_" + param.upper()
                check.expect(f"{macro} {param} position", low, rtl.get(field + "_LSB"))
                check.expect(f"{macro} {param} width", width, rtl.get(field + "_W"))
        else:
            low, width = field_of(body, params, params[0])
            check.expect(macro + " position", low, rtl.get(name + "_LSB"))
            check.expect(macro + " width", width, rtl.get(name + "_W"))

    # Descriptor layout
    fields, size = structs["mg_desc"]
    check.expect("mg_desc size", size, rtl.get("DESC_BYTES"))
    check.expect("mg_desc.addr offset", fields["addr"], rtl.get("DESC_ADDR_OFFSET"))
    check.expect("mg_desc.ctrl offset", fields["ctrl"], rtl.get("DESC_CTRL_OFFSET"))

    # Every register address of the RTL has its macro
    with open(args.host_package) as handle:
        literal = set(re.findall(r"localparam\s+mg_reg_addr_t\s+(REG_\w+)\s*=\s*\d+'h", handle.read()))
    for name in sorted(literal - seen_addresses):
        check.errors += 1
        print(f"MISMATCH {name}: address {rtl[name]:#x} of the RTL is not in the header")
    check.compared += len(literal)

    summary = f"compared {check.compared} items, {check.errors} mismatches"
    print("check_regs_header: " + summary)
    with open(args.out, "w") as out:
        out.write(summary + "\n")
    sys.exit(1 if check.errors else 0)


if __name__ == "__main__":
    main()
