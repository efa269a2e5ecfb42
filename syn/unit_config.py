#!/usr/bin/env python3
"""Name one synthesis run of a unit, at the build's size or a reduced one."""

import re
import sys
from pathlib import Path

PACKAGE = Path(__file__).resolve().parent.parent / "rtl" / "dsg_pkg.sv"
BASES = {"large": "DSG_LARGE", "small": "DSG_SMALL"}


def base_fields(build):
    text = PACKAGE.read_text()
    match = re.search(r"localparam\s+dsg_cfg_t\s+%s\s*=\s*'\{(.*?)\};" % BASES[build], text, re.S)
    if not match:
        sys.exit(f"unit_config: {BASES[build]} not found in the package")
    fields = {}
    for item in match.group(1).split(","):
        if item.strip():
            name, value = item.split(":", 1)
            fields[name.strip()] = value.strip()
    return fields


def main():
    if len(sys.argv) != 3 or sys.argv[2] not in BASES:
        sys.exit("usage: unit_config.py UNIT[+FIELD=VALUE..] large|small")
    parts = sys.argv[1].split("+")
    top, overrides = parts[0], parts[1:]
    if not overrides:
        print(f"{top}\t{top}\t-")
        return

    # Replace the named fields of the build's configuration
    fields = base_fields(sys.argv[2])
    folder = top
    for override in overrides:
        name, _, value = override.partition("=")
        if name not in fields or not re.fullmatch(r"[0-9]+", value):
            sys.exit(f"unit_config: cannot set {override!r}, fields are {', '.join(fields)}")
        fields[name] = value
        folder += f"_{name}{value}"
    for name, value in fields.items():
        if re.fullmatch(r"[A-Z_][A-Z0-9_]*", value):
            fields[name] = f"dsg_pkg::{value}"
    literal = "'{" + ",".join(f"{name}:{value}" for name, value in fields.items()) + "}"
    print(f"{top}\t{folder}\t{literal}")


if __name__ == "__main__":
    main()
