#!/usr/bin/env python3
"""Print one sign-off line for each laid-out unit, failing on a missing figure."""

import json
import re
import subprocess
import sys
from pathlib import Path

PERIOD_PS = 2222
CORNERS = ("WC", "BC")
ASYNC_GROUP = "asynchronous"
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


def group_slacks(parts, key):
    if key not in parts:
        raise Missing(f"no section '{key}'")
    slacks = {}
    for line in parts[key]:
        if line.startswith("Group") or set(line.strip()) == {"-"}:
            continue
        match = re.fullmatch(r"\s*(\S+(?: \S+)*)\s+(-?[0-9.]+)\s*", line)
        if not match:
            raise Missing(f"line not understood in '{key}': {line.strip()}")
        slacks[match.group(1)] = float(match.group(2))
    return slacks


def worst_slack(parts, key):
    slacks = [slack for group, slack in group_slacks(parts, key).items() if group != ASYNC_GROUP]
    if not slacks:
        raise Missing(f"no path group in '{key}'")
    return min(slacks)


def async_slack(parts, key):
    slacks = group_slacks(parts, key)
    if list(slacks) != [ASYNC_GROUP]:
        raise Missing(f"'{key}' holds {', '.join(slacks) or 'no group'}, not the {ASYNC_GROUP} group alone")
    return slacks[ASYNC_GROUP]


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
    text = sdc.read_text()
    periods = re.findall(r"create_clock\b.*-period\s+([0-9.]+)", text)
    if not periods:
        raise Missing(f"no clock in {sdc.name}")
    for period in periods:
        if abs(float(period) - PERIOD_PS) > 0.5:
            raise Missing(f"clock of {period} ps in {sdc.name}, not {PERIOD_PS}")
    clocks = set()
    for line in text.splitlines():
        if re.match(r"set_(input|output)_delay\s", line):
            match = re.search(r"-clock \[get_clocks \{([^}]+)\}\]", line)
            if not match:
                raise Missing(f"port delay without a clock in {sdc.name}")
            clocks.add(match.group(1))
    return sorted(clocks)


def reference(parts, clock):
    key = f"reference {clock}"
    if key not in parts:
        raise Missing(f"no section '{key}'")
    counts = {}
    pins = []
    for line in parts[key]:
        word, _, value = line.strip().partition(" ")
        if word == "pin":
            pins.append(value)
        elif word in ("port_delays", "without_reference", "pins") and value.isdigit():
            counts[word] = int(value)
        else:
            raise Missing(f"line not understood in '{key}': {line.strip()}")
    if set(counts) != {"port_delays", "without_reference", "pins"}:
        raise Missing(f"'{key}' lacks its counts")
    if counts["without_reference"]:
        raise Missing(f"{counts['without_reference']} port delays of {clock} without a reference pin")
    if counts["pins"] != 1 or len(pins) != 1:
        raise Missing(f"{clock} has {len(pins)} reference pins, not one")
    return pins[0]


def insertion(parts, clock, corner):
    key = f"insertion {clock} {corner}"
    if key not in parts:
        raise Missing(f"no section '{key}'")
    for line in parts[key]:
        match = re.fullmatch(r"\s*\(" + re.escape(clock) + r" \^\) r (-?[0-9.]+):(-?[0-9.]+) f \S+\s*",
                             line)
        if match:
            return float(match.group(1)), float(match.group(2))
    raise Missing(f"no rising arrival of {clock} in '{key}'")


def summarize(layout):
    design = layout.name
    base = Path("asap7") / design / "base"
    clocks = check_clocks(layout / "results" / base / "6_final.sdc")
    parts = sections(layout / "reports" / base / "6_signoff.rpt")
    nets, unrouted = routing(parts)
    drc = drc_count(layout / "logs" / base)
    slacks = {}
    for check, reader in (("setup", worst_slack), ("hold", worst_slack),
                          ("recovery", async_slack), ("removal", async_slack)):
        for corner in CORNERS:
            slacks[check, corner] = reader(parts, f"{check} {corner}")
    references = []
    for clock in clocks:
        pin = reference(parts, clock)
        early_wc, late_wc = insertion(parts, clock, "WC")
        early_bc, late_bc = insertion(parts, clock, "BC")
        references.append(f"  {clock:8} reference {pin}, insertion WC {early_wc:.1f} to {late_wc:.1f}, "
                          f"BC {early_bc:.1f} to {late_bc:.1f}")
    met = unrouted == 0 and drc == 0 and min(slacks.values()) >= 0
    routed = "routed" if unrouted == 0 else f"{unrouted} of {nets} nets unrouted"
    line = (f"{design:28} {routed:>22}  drc {drc:<5} setup WC {slacks['setup', 'WC']:+8.1f}  "
            f"hold WC {slacks['hold', 'WC']:+7.1f}  hold BC {slacks['hold', 'BC']:+7.1f}  "
            f"{'met' if met else 'MISSED'}")
    checks = "  " + "  ".join(f"{check} {corner} {slacks[check, corner]:+.1f}"
                              for check, corner in (("setup", "BC"), ("recovery", "WC"), ("recovery", "BC"),
                                                    ("removal", "WC"), ("removal", "BC")))
    return "\n".join([line, checks] + references), met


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
    print(f"signoff: {len(layouts)} layouts at {PERIOD_PS} ps (450 MHz), slacks and clock insertion delays in ps")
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
