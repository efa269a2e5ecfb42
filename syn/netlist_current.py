#!/usr/bin/env python3
"""Exit 0 if a run's synthesized netlist is newer than every file that it is made from."""

import subprocess
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
SOURCES = ["rtl", "syn/dsg_unit.sdc", "syn/dsg_top.sdc", "syn/unit_config.py", "tools/synth.tcl",
           "tools/synth.sh"]


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: netlist_current.py UNIT[+FIELD=VALUE..] large|small")
    name, build = sys.argv[1:]
    result = subprocess.run([sys.executable, str(ROOT / "syn" / "unit_config.py"), name, build],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(result.stderr.strip())
    top, folder, _ = result.stdout.rstrip("\n").split("\t")
    out = ROOT / "build" / "syn" / build / folder
    netlist = out / f"{top}.v"
    if not netlist.is_file() or netlist.stat().st_size == 0:
        print(f"netlist: {name} ({build}) has no netlist {netlist.relative_to(ROOT)}")
        return 1
    if not (out / "stages").is_dir():
        print(f"netlist: {name} ({build}) has no synthesis stages beside its netlist")
        return 1

    # Compare with every source file
    made = netlist.stat().st_mtime
    for source in SOURCES:
        path = ROOT / source
        files = [path] if path.is_file() else sorted(p for p in path.rglob("*") if p.is_file())
        if not files:
            print(f"netlist: {source} not found")
            return 1
        for file in files:
            if file.stat().st_mtime > made:
                print(f"netlist: {name} ({build}) is older than {file.relative_to(ROOT)}")
                return 1
    print(f"netlist: {name} ({build}) is current, {netlist.relative_to(ROOT)}")
    return 0


if __name__ == "__main__":
    sys.exit(main())
