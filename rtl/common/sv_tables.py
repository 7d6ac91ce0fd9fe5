"""Helpers for the scripts that generate constant-table packages."""


def sv_array(name, width, values, signed=True, per_line=8):
    """Lines of a localparam array of the given element width."""
    kind = "logic signed" if signed else "logic"
    lines = [f"  localparam {kind} [{width - 1}:0] {name} [{len(values)}] = '{{"]
    for start in range(0, len(values), per_line):
        chunk = values[start : start + per_line]
        text = ", ".join(str(int(v)) for v in chunk)
        last = start + per_line >= len(values)
        lines.append(f"    {text}{'' if last else ','}")
    lines.append("  };")
    return lines
