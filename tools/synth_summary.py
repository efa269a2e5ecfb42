#!/usr/bin/env python3
"""Summarize the gatesyn runs of one build into summary.txt."""

import re
import sys
from pathlib import Path

MEMORY_LIMIT_BITS = 4096


def first_endpoint(path):
    """Return (endpoint, slack, startpoint) of the first path in a report_checks file."""
    if not path.exists():
        return None
    text = path.read_text()
    match = re.search(r"^Endpoint (\S+), slack (-?[\d.]+)(?:, from (\S+))?", text, re.M)
    if not match:
        return None
    start = match.group(3)
    if start is None:
        found = re.search(r"^Startpoint ([^,\s]+)", text[match.end():], re.M)
        start = found.group(1) if found else "?"
    return match.group(1), float(match.group(2)), start


def summarize(run):
    """Read one run folder and return a dict of results and a list of problems."""
    row = {"name": run.name}
    problems = []
    log = run / "synth.log"
    if not log.exists():
        return row, ["no log"]
    log_text = log.read_text(errors="replace")
    errors = [line for line in log_text.splitlines() if line.startswith("ERROR")]
    results = run / "results.txt"
    if errors or not results.exists():
        problems.append("synthesis failed: " + (errors[0] if errors else "no results"))
        return row, problems

    # Cells, registers, area and the slack by ideal clocks
    fields = {}
    for line in results.read_text().splitlines():
        parts = line.split()
        if len(parts) >= 2 and parts[0] in ("cells", "registers", "area"):
            fields[parts[0]] = parts[1]
        elif line.startswith("worst slack"):
            fields["ideal_slack"] = parts[2]
    for key in ("cells", "registers", "area", "ideal_slack"):
        if key not in fields:
            problems.append(f"results.txt has no {key}")
    row.update(fields)

    # Slack by the estimate of the layout
    note = re.search(r"\[FLOW-040\] (.*)", log_text)
    if not note:
        problems.append("no FLOW-040 note in the log")
    else:
        text = note.group(1)
        met = re.search(r"met with (-?\d+) ps to spare", text)
        if met:
            row["estimate_slack"] = met.group(1)
        else:
            row["estimate_slack"] = "missed"
            problems.append("clock missed: " + text)

    # Macros among the cells
    cells = run / "cells.txt"
    macros = 0
    if cells.exists():
        for line in cells.read_text().splitlines():
            parts = line.split()
            if len(parts) == 3 and re.match(r"fake(ram|regfile)", parts[2]):
                macros += int(parts[0])
    else:
        problems.append("no cells.txt")
    row["macros"] = str(macros)

    # Memories over the limit that are not macros
    unmapped = []
    memories = run / "memories.txt"
    if memories.exists():
        for line in memories.read_text().splitlines():
            match = re.search(r"(\d+) x (\d+) = (\d+) bits", line)
            if match and int(match.group(3)) > MEMORY_LIMIT_BITS:
                unmapped.append(f"{match.group(1)}x{match.group(2)}")
    else:
        problems.append("no memories.txt")
    row["unmapped"] = ",".join(unmapped) if unmapped else "none"
    if unmapped:
        problems.append("memories over 4096 bits not mapped to macros: " + ", ".join(unmapped))

    # Worst path of each clock
    for clock in ("clk", "host_clk"):
        worst = first_endpoint(run / f"paths_{clock}.txt")
        if worst:
            row[f"{clock}_slack"] = f"{worst[1]:.0f}"
            row[f"{clock}_path"] = f"{worst[2]} -> {worst[0]}"
        else:
            row[f"{clock}_slack"] = "-"
    return row, problems


def main():
    out = Path(sys.argv[1])
    runs = sorted(p for p in out.iterdir() if p.is_dir() and (p / "synth.log").exists())
    if not runs:
        print(f"synth: no runs in {out}")
        return 1
    columns = ["name", "cells", "registers", "area", "macros", "unmapped",
               "estimate_slack", "ideal_slack", "clk_slack", "host_clk_slack"]
    lines = ["\t".join(columns)]
    paths = []
    failed = False
    for run in runs:
        row, problems = summarize(run)
        lines.append("\t".join(str(row.get(c, "-")) for c in columns))
        for clock in ("clk", "host_clk"):
            if f"{clock}_path" in row:
                paths.append(f"{run.name} {clock}: {row[clock + '_path']} ({row[clock + '_slack']} ps)")
        for problem in problems:
            paths.append(f"{run.name} FAIL: {problem}")
            failed = True
    text = "\n".join(lines) + "\n\n" + "\n".join(paths) + "\n"
    (out / "summary.txt").write_text(text)
    print(text, end="")
    print("synth: " + ("FAILED" if failed else "passed") + f", summary in {out / 'summary.txt'}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
