#!/usr/bin/env python3
"""Throughput figures of both builds at the top zone, through dsg_top."""

import argparse
import concurrent.futures
import pathlib
import re
import subprocess
import sys
import time

ROOT = pathlib.Path(__file__).resolve().parent.parent
SIMULATORS = {
    "sim": ROOT / "tools" / "sim.sh",
    "verilator": ROOT / "dv" / "verilate.sh",
}
PREP = ROOT / "dv" / "model" / "throughput_vectors.py"

# Codeword period T in channel clocks and the result entries of each build
PERIOD = {"large": 4608, "small": 9216}
ENTRIES = {"large": 12, "small": 6}
# Host half periods in ps for 450 MHz and 125 MHz
HOST_CLOCKS = {450: 1111, 125: 4000}
# Drain of the ten-record backlog by host clock, from the buffer chapter, in T
DRAIN_REFERENCE = {125: 40, 450: 3}
# The hard sector is done about 10 T after its capture
HARD_DONE_REFERENCE = 10
HARD_GLOBAL = 6
# Records within this share of T of the steady latency count as caught up
CAUGHT_UP = 0.02

RECORD = re.compile(r"tb_throughput: record (\d+) seq (\d+) status ([0-9a-f]+) data (\d) "
                    r"tlast (-?\d+) latency (-?\d+) global (\d+) local (\d+) reason (\d) "
                    r"partial (\d)")
SCENARIO = re.compile(r"tb_throughput: scenario \d+ \(.*/(\w+)\): (\d+) records")


def say(text):
    print(f"throughput: {text}", flush=True)


def run_sim(sim, build, host_mhz, vec, scenarios, out):
    """One testbench run; returns its log path and whether it passed."""
    out.mkdir(parents=True, exist_ok=True)
    log = out / f"{sim}.log"
    cmd = ["bash", str(SIMULATORS[sim]), str(out / sim), "tb_throughput", "1",
           str(ROOT / "dv" / "tb" / f"tb_throughput_{build}.f"), f"+vec={vec}",
           f"+scenarios={scenarios}", f"+host_half_ps={HOST_CLOCKS[host_mhz]}"]
    start = time.time()
    with open(log, "w") as handle:
        code = subprocess.run(cmd, cwd=ROOT, stdout=handle, stderr=subprocess.STDOUT).returncode
    text = log.read_text(errors="replace")
    passed = code == 0 and "TEST PASSED" in text and "TEST FAILED" not in text
    say(f"{build} build, host {host_mhz} MHz: {'passed' if passed else 'FAILED'} in "
        f"{time.time() - start:.0f} s, log {log.relative_to(ROOT)}")
    return log, passed


def parse(log):
    """Records of each scenario, in the order they left."""
    cases = {}
    current = []
    for line in log.read_text(errors="replace").splitlines():
        match = RECORD.search(line)
        if match:
            fields = match.groups()
            current.append({"seq": int(fields[1]), "status": int(fields[2], 16),
                            "data": int(fields[3]), "tlast": int(fields[4]),
                            "latency": int(fields[5]), "global": int(fields[6]),
                            "local": int(fields[7]), "reason": int(fields[8]),
                            "partial": int(fields[9])})
            continue
        match = SCENARIO.search(line)
        if match and "last at clock" in line:
            cases[match.group(1)] = current
            current = []
    return cases


def read_schedule(vec, case, build):
    rows = []
    for line in (vec / case / f"schedule_{build}.txt").read_text().splitlines():
        start, pool, rise, fall, last, seq = (int(v) for v in line.split())
        rows.append({"rise": rise, "fall": fall, "last": last, "seq": seq})
    return rows


def read_figures(vec, case, build):
    path = vec / case / f"figures_{build}.txt"
    if not path.exists():
        return {}
    return {k: int(v) for k, v in (line.split() for line in path.read_text().splitlines())}


def figure(name, value, reference, verdict):
    say(f"  {name:44s} {value:>22s}   {reference:28s} {verdict}")


def report_stream(build, host_mhz, rows, schedule):
    period = PERIOD[build]
    rises = [s["rise"] for s in schedule]
    gate_period = (rises[-1] - rises[0]) / (len(rises) - 1)
    tlasts = [r["tlast"] for r in rows]
    intervals = [b - a for a, b in zip(tlasts, tlasts[1:])]
    latencies = [r["latency"] for r in rows]
    whole = (len(rows) == len(schedule) and all(r["data"] and r["global"] == 1 and not r["partial"]
                                                for r in rows)
             and [r["seq"] for r in rows] == list(range(len(rows))))
    steady = max(latencies) - min(latencies) <= CAUGHT_UP * period
    figure("sector period at the read gate", f"{gate_period:.0f} clocks",
           f"T = {period} clocks", "")
    figure("interval between records (min, mean, max)",
           f"{min(intervals)}, {sum(intervals) / len(intervals):.0f}, {max(intervals)}",
           "the gate period", "met" if abs(sum(intervals) / len(intervals) - gate_period) <= 2
           else "MISSED")
    figure("worst latency, last sample to TLAST", f"{max(latencies)} clocks",
           "steady, no growth", "met" if steady else "MISSED")
    figure("records with data, in order, one pass each", f"{len(rows)} of {len(schedule)}",
           "every sector", "met" if whole else "MISSED")
    return whole and steady


def report_hard(build, host_mhz, rows, schedule, figures):
    period = PERIOD[build]
    hard_seq = figures.get("hard_seq", -1)
    index = next((i for i, r in enumerate(rows) if r["seq"] == hard_seq), None)
    if index is None:
        figure("hard sector record", "missing", "one record", "MISSED")
        return False
    hard = rows[index]
    needed = figures.get("needed", HARD_GLOBAL)
    before = [r["latency"] for r in rows[:index]]
    baseline = max(before) if before else 0
    caught = next((r for r in rows[index + 1:]
                   if r["latency"] <= baseline + CAUGHT_UP * period), None)
    with_data = sum(1 for r in rows if r["data"])
    no_slot = sum(1 for r in rows if not r["data"] and r["reason"] == 5)
    reclaimed = sum(1 for r in rows if r["partial"] or r["reason"] == 6)
    figure("hard sector global iterations", f"{hard['global']} (converged "
           f"{(hard['status'] >> 26) & 1})", f"{needed}",
           "met" if hard["global"] == needed else "MISSED")
    figure("hard sector, last sample to TLAST", f"{hard['latency'] / period:.1f} T",
           f"about {HARD_DONE_REFERENCE} T + streaming", "")
    # The small build's case is measured against the large build's rule, not judged
    verdict = "met" if with_data == len(schedule) else "MISSED"
    if build == "small":
        verdict = "measured"
    figure("records with data, no slot, reclaimed", f"{with_data}, {no_slot}, {reclaimed}",
           f"{len(schedule)}, 0, 0", verdict)

    # Compare the sectors that ended without a slot with the schedule model's replay
    lost_seqs = {r["seq"] for r in rows if not r["data"] and r["reason"] == 5}
    lost = [i for i, s in enumerate(schedule) if s["seq"] in lost_seqs]
    model_mask = figures.get(f"lost_mask_{host_mhz}")
    if model_mask is None:
        figure("sectors without a slot, against the model", "no model figure", "", "MISSED")
        agrees = False
    else:
        model = [i for i in range(len(schedule)) if model_mask >> i & 1]
        agrees = lost == model
        figure("sectors without a slot, against the model",
               ", ".join(map(str, lost)) or "none", "model: " + (", ".join(map(str, model))
                                                          or "none"),
               "met" if agrees else "MISSED")
    if caught is None:
        figure("backlog drain after the hard record", "not drained", "", "MISSED")
        return False
    drain = (caught["tlast"] - hard["tlast"]) / period
    figure("backlog drain after the hard record", f"{drain:.1f} T (seq {caught['seq']})",
           f"about {DRAIN_REFERENCE[host_mhz]} T", "")
    figure("worst latency of any record", f"{max(r['latency'] for r in rows) / period:.1f} T",
           "", "")
    if build == "small":
        return agrees and hard["global"] == needed
    return agrees and with_data == len(schedule) and hard["global"] == needed


def report_counts(name, rows):
    with_data = sum(1 for r in rows if r["data"] and not r["partial"])
    partial = sum(1 for r in rows if r["partial"])
    reclaimed = sum(1 for r in rows if not r["data"] and r["reason"] == 6)
    no_slot = sum(1 for r in rows if not r["data"] and r["reason"] == 5)
    other = len(rows) - with_data - partial - reclaimed - no_slot
    figure(f"{name}: full, partial, reclaimed, no slot, other",
           f"{with_data}, {partial}, {reclaimed}, {no_slot}, {other}", "checked by the test", "")


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--sim", choices=list(SIMULATORS), default="sim")
    parser.add_argument("--build", default=str(ROOT / "build" / "throughput"))
    parser.add_argument("--builds", nargs="*", default=["large", "small"])
    parser.add_argument("--jobs", type=int, default=3)
    parser.add_argument("--reuse", action="store_true", help="keep the vectors of a former run")
    args = parser.parse_args()
    out = pathlib.Path(args.build).resolve()
    vec = out / "vec"

    # Prepare the full-length scenarios of every build
    if not (args.reuse and all((vec / f"scenarios_{b}.txt").exists() for b in args.builds)):
        say(f"preparing the full cases in {vec}")
        out.mkdir(parents=True, exist_ok=True)
        with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
            jobs = [pool.submit(subprocess.run, [sys.executable, str(PREP), str(vec), "--full",
                                                 "--builds", build],
                                stdout=open(out / f"prep_{build}.log", "w"),
                                stderr=subprocess.STDOUT)
                    for build in args.builds]
            if any(j.result().returncode != 0 for j in jobs):
                say("vector preparation failed, see prep_*.log")
                return 1

    # Every case at 450 MHz, and the latency and drain cases again at 125 MHz
    for build in args.builds:
        (vec / f"slow_{build}.txt").write_text("stream\nhard\n")
    runs = [(build, 450, f"scenarios_{build}.txt") for build in args.builds]
    runs += [(build, 125, f"slow_{build}.txt") for build in args.builds]
    results = {}
    with concurrent.futures.ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = {pool.submit(run_sim, args.sim, build, mhz, vec, scenarios,
                               out / f"{build}_{mhz}"): (build, mhz)
                   for build, mhz, scenarios in runs}
        for future in concurrent.futures.as_completed(futures):
            results[futures[future]] = future.result()

    # Print each figure against its requirement
    ok = True
    for build, mhz, _ in runs:
        log, passed = results[(build, mhz)]
        ok &= passed
        cases = parse(log)
        say(f"{build} build, channel 450 MHz, host {mhz} MHz, T = {PERIOD[build]} clocks, "
            f"{ENTRIES[build]} entries: test {'passed' if passed else 'FAILED'}")
        for case in ("stream", "hard", "hard4", "hard5", "exhaust", "backpressure"):
            if case not in cases:
                continue
            rows = cases[case]
            schedule = read_schedule(vec, case, build)
            say(f" {case}: {len(rows)} records")
            if case == "stream":
                ok &= report_stream(build, mhz, rows, schedule)
            elif case.startswith("hard"):
                ok &= report_hard(build, mhz, rows, schedule, read_figures(vec, case, build))
            else:
                report_counts(case, rows)
        missing = [c for c in ("stream", "hard") if c not in cases]
        if missing:
            say(f" cases with no result: {', '.join(missing)}")
            ok = False
    say("all figures met" if ok else "some figures or tests FAILED")
    return 0 if ok else 1


if __name__ == "__main__":
    sys.exit(main())
