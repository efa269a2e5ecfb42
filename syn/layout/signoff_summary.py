#!/usr/bin/env python3
"""Print one sign-off line for each laid-out unit, failing on a missing figure."""

import json
import re
import subprocess
import sys
from pathlib import Path

PERIOD_PS = 2222
ROOT = Path(__file__).resolve().parent.parent.parent
LAYOUTS = ROOT / "build" / "syn" / "layout"


class Missing(Exception):
    pass


def sections(report):
    if not report.exists():
        raise Missing(f"no {report.name}")
    parts = {}
    name = None
    for line in report.read_text().splitlines():
        if line.startswith("== "):
            name = line[3:].strip()
            parts[name] = []
        elif name is not None and line.strip():
            parts[name].append(line)
    return parts


def worst_slack(parts, key):
    if key not in parts:
        raise Missing(f"no section '{key}'")
    slacks = []
    for line in parts[key]:
        if line.startswith("Group") or set(line.strip()) == {"-"}:
            continue
        match = re.fullmatch(r"\s*(\S+)\s+(-?[0-9.]+)\s*", line)
        if not match:
            raise Missing(f"line not understood in '{key}': {line.strip()}")
        slacks.append(float(match.group(2)))
    if not slacks:
        raise Missing(f"no path group in '{key}'")
    return min(slacks)


def routing(parts):
    if "routing" not in parts:
        raise Missing("no section 'routing'")
    figures = dict(line.split() for line in parts["routing"])
    if "unrouted_nets" not in figures or "signal_nets" not in figures:
        raise Missing("routing section lacks its counts")
    return int(figures["signal_nets"]), int(figures["unrouted_nets"])


def drc_count(logs):
    route = logs / "5_2_route.json"
    if not route.exists():
        raise Missing("no 5_2_route.json")
    metrics = json.loads(route.read_text())
    if "detailedroute__route__drc_errors" not in metrics:
        raise Missing("router DRC count not in 5_2_route.json")
    return int(metrics["detailedroute__route__drc_errors"])


def check_clocks(sdc):
    if not sdc.exists():
        raise Missing(f"no {sdc.name}")
    periods = re.findall(r"create_clock\b.*-period\s+([0-9.]+)", sdc.read_text())
    if not periods:
        raise Missing(f"no clock in {sdc.name}")
    for period in periods:
        if abs(float(period) - PERIOD_PS) > 0.5:
            raise Missing(f"clock of {period} ps in {sdc.name}, not {PERIOD_PS}")


def summarize(layout):
    design = layout.name
    base = Path("asap7") / design / "base"
    check_clocks(layout / "results" / base / "6_final.sdc")
    parts = sections(layout / "reports" / base / "6_signoff.rpt")
    nets, unrouted = routing(parts)
    drc = drc_count(layout / "logs" / base)
    setup_wc = worst_slack(parts, "setup WC")
    hold_wc = worst_slack(parts, "hold WC")
    hold_bc = worst_slack(parts, "hold BC")
    met = unrouted == 0 and drc == 0 and min(setup_wc, hold_wc, hold_bc) >= 0
    routed = "routed" if unrouted == 0 else f"{unrouted} of {nets} nets unrouted"
    line = (f"{design:28} {routed:>22}  drc {drc:<5} setup WC {setup_wc:+8.1f}  "
            f"hold WC {hold_wc:+7.1f}  hold BC {hold_bc:+7.1f}  {'met' if met else 'MISSED'}")
    return line, met


def layout_folder(run):
    build, _, name = run.partition(":")
    result = subprocess.run([sys.executable, str(ROOT / "syn" / "unit_config.py"), name, build],
                            capture_output=True, text=True, check=False)
    if result.returncode != 0:
        sys.exit(f"signoff: {run}: {result.stderr.strip()}")
    folder = result.stdout.split("\t")[1]
    return LAYOUTS / f"{folder}_{build}"


def main():
    runs = sys.argv[1:]
    if runs:
        layouts = [layout_folder(run) for run in runs]
    else:
        layouts = sorted(path for path in LAYOUTS.iterdir() if path.is_dir()) if LAYOUTS.exists() else []
    if not layouts:
        print("signoff: no layout found")
        return 1
    print(f"signoff: {len(layouts)} layouts at {PERIOD_PS} ps (450 MHz), slacks in ps")
    failed = 0
    for layout in layouts:
        try:
            if not layout.is_dir():
                raise Missing("not laid out")
            line, met = summarize(layout)
        except (Missing, OSError, ValueError) as error:
            line, met = f"{layout.name:28} FAILED, {error}", False
        print(line)
        failed += not met
    print(f"signoff: {len(layouts) - failed} met, {failed} missed or failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
