#!/usr/bin/env python3
"""Collect the outcome of make pnr and fail on any run or gate-level check that did not pass."""

import sys
from pathlib import Path

OUT = Path(__file__).resolve().parent.parent.parent / "build" / "pnr"


def status(name):
    path = OUT / f"{name}.status"
    return path.read_text().strip() if path.exists() else "no status"


def main():
    if "--" not in sys.argv:
        sys.exit("usage: pnr_result.py [BUILD ..] -- RUN ..")
    split = sys.argv.index("--")
    builds, runs = sys.argv[1:split], sys.argv[split + 1:]
    failed = []

    # Each run by its place in the list
    for index, run in enumerate(runs, start=1):
        step = status(index)
        if step != "pass":
            failed.append(f"{run} at {step}")
    print(f"pnr: {len(runs) - len(failed)} of {len(runs)} runs met at both corners and proved equal")

    # Gate-level runs of the tops
    if not builds:
        print("pnr: no gate-level run of a top was asked for (PNR_GATE is empty)")
    for build in builds:
        if status(f"gate_{build}") != "pass":
            failed.append(f"dsg_top ({build}) gate-level runs, see build/pnr/gate_{build}.log")
        else:
            print(f"pnr: dsg_top ({build}) netlist left reset known and ran a wedge and a sector")
    if failed:
        print("pnr: FAILED: " + "; ".join(failed))
        return 1
    print("pnr: passed")
    return 0


if __name__ == "__main__":
    sys.exit(main())
