#!/usr/bin/env python3
"""Vectors for the sync windows through dsg_top at 21 dB."""

import functools
import pathlib
import sys

import numpy as np

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (acq_model, asperity_vectors, code, records, sync_reads,  # noqa: E402
                   top_21db_vectors, top_vectors, zone_vectors)

SEED = 9700
ZONE_INDEX = 9
SNR_DB = top_21db_vectors.SNR_DB
# Long enough that every read locks before SM1's window opens, also with the gate 12 bits late
# or SM1 13 bits early. With this gap the two gap bits before SM2 are the same when the gap is
# written 13 bits shorter or longer, so SM2's expected samples hold in the reads that move SM1.
WINDOW_PREAMBLE = 256
WINDOW_GAP = 96
SHORT_PREAMBLE = 64
LONG_GAP = 1024
SHORT_GAP = 32
# Shortest preamble_len at which SM1 can frame a read, from the acquisition chapter
SM1_SHORTEST = {8: 104, 4: 68}
# Clocks from the gate at the pin to the clock in which the sequencer takes it
GATE_TAKEN = acq_model.GATE_SYNC + acq_model.GATE_REGISTER
# Clocks from the eq clock of the last position of SM2's window to the close
CLOSE_AFTER_C2 = acq_model.DECISION_DELAY + 1


def window_zone(lanes, **fields):
    zone = zone_vectors.detector_on(top_vectors.corner_zone(lanes, WINDOW_PREAMBLE))
    zone.update(gap_len=WINDOW_GAP, **fields)
    return zone


def place_gate(read, d):
    """Let the preamble's first bit reach the port d bits after lane 0 of the gate's clock."""
    read.phase_offset = 128 * (read.start_bit - d)
    return read


def written(zone, sm1_shift):
    """The layout written on the medium: SM1 moved by sm1_shift bits, SM2 in its place."""
    return dict(zone, preamble_len=zone["preamble_len"] + sm1_shift,
                gap_len=zone["gap_len"] - sm1_shift)


class Case:
    """One read of a scenario with what it must show."""

    def __init__(self, name, read, framed=None, decoded=False, timeout=False):
        self.name, self.read = name, read
        self.framed, self.decoded, self.timeout = framed, decoded, timeout


def timeout_clock(read, zone, glb, cfg):
    """Clock of the close when SM2's window closes, from the model's sync windows."""
    windows = acq_model.Windows(zone, glb, cfg, read.gate_rise + GATE_TAKEN)
    return windows.c2 + CLOSE_AFTER_C2


def window_cases(cfg, seed):
    """Gate at both ends of its range, SM1 one bit beyond each window edge, both marks beyond."""
    lanes = cfg["lanes"]
    zone = window_zone(lanes)
    glb = top_vectors.default_glb()
    w = zone["sync_window"]
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    cases = []

    def add(name, d=0, sm1_shift=0, **want):
        layout = written(zone, sm1_shift) if sm1_shift else zone
        read = top_vectors.Read(cfg, layout, glb, ZONE_INDEX, seed + len(cases) + lanes,
                                snr_db=SNR_DB)
        read.layout, read.flipped, read.zone = layout, (), zone
        plan.read(place_gate(read, d))
        cases.append(Case(name, read, **want))

    # In the simulator the synchronizer never resolves late, so the gate may lie w bits either
    # side of the preamble's first bit
    add("gate at the latest place, SM1 at its window's first position", d=-w, framed=0)
    add("gate at the earliest place, SM1 at its window's last position", d=w, framed=0)
    add("SM1 one bit after its window", sm1_shift=w + 1, framed=1)
    add("SM1 one bit before its window", sm1_shift=-w - 1, framed=1)
    add("gate one bit beyond the earliest place, both marks after their windows", d=w + 1,
        timeout=True)
    add("gate one bit beyond the latest place, both marks before their windows", d=-w - 1,
        timeout=True)
    return plan, cases


def gap_cases(cfg, seed, gap_len, flipped, name):
    lanes = cfg["lanes"]
    zone = zone_vectors.detector_on(top_vectors.corner_zone(lanes))
    zone["gap_len"] = gap_len
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    read = top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + lanes, snr_db=SNR_DB,
                            marks_flipped=flipped)
    read.layout, read.flipped = zone, flipped
    plan.read(read)
    want = dict(framed=1, decoded=True) if flipped else dict(framed=0)
    return plan, [Case(name, read, **want)]


def short_cases(cfg, seed):
    """The shortest preamble that the zone allows."""
    lanes = cfg["lanes"]
    zone = zone_vectors.detector_on(top_vectors.corner_zone(lanes, SHORT_PREAMBLE))
    glb = top_vectors.default_glb()
    plan = top_vectors.Plan(cfg, zone, glb, ZONE_INDEX)
    read = top_vectors.Read(cfg, zone, glb, ZONE_INDEX, seed + lanes, snr_db=SNR_DB)
    read.layout, read.flipped = zone, ()
    plan.read(read)
    # Below the chapter's shortest preamble for SM1 the read must be framed by SM2
    framed = 1 if SHORT_PREAMBLE < SM1_SHORTEST[lanes] else None
    return plan, [Case(f"preamble_len {SHORT_PREAMBLE}", read, framed=framed, decoded=True)]


def placement(plan, case):
    """Shift of the captured data field against the written one, None without beats.

    The first 256 captured samples are compared with the written levels at shifts of up to
    six bits, as the sync reads do.
    """
    read = case.read
    beats, _ = top_vectors.read_capture(plan, read)
    if not beats:
        return None
    samples, _ = top_vectors.beat_samples(beats)
    bits = code.sector_bits(read.host_words, read.layout, read.glb).astype(np.uint8)
    for mark in read.flipped:
        where = read.sm1_at if mark == 1 else read.sm2_at
        bits[where:where + read.glb["sm_len"]] ^= 1
    levels = sync_reads.target_levels(read.zone, bits)
    count = sync_reads.CHECK_BITS
    shifts = range(-sync_reads.CHECK_SHIFTS, sync_reads.CHECK_SHIFTS + 1)
    cost = [np.mean(np.abs(samples[:count] - levels[read.data_at + k:read.data_at + k + count]))
            for k in shifts]
    if min(cost) > sync_reads.FAR_COST:
        return sync_reads.FAR
    return shifts[int(np.argmin(cost))]


def judge(plan, cases, outcomes, build_name, scenario):
    """Compare each read's outcome with its case; returns the failures."""
    cfg = plan.cfg
    failures = []
    for case, outcome in zip(cases, outcomes):
        problems = []
        if case.timeout:
            closes = [r["clock"] for r in plan.records[case.read.gate_rise:case.read.gate_fall]
                      if r["cap"]["close"]]
            want = timeout_clock(case.read, plan.zone, plan.glb, cfg)
            if outcome["reason"] != records.END_SYNC_TIMEOUT:
                problems.append(f"reason {outcome['reason']}, not END_SYNC_TIMEOUT")
            if closes[:1] != [want]:
                problems.append(f"close in clock {closes[:1]}, the model gives {want}")
        else:
            placed = placement(plan, case)
            if placed is None:
                problems.append(f"no data field captured (reason {outcome['reason']})")
            elif placed != 0:
                problems.append(f"data field placed {placed} bits off")
            if case.framed is not None and outcome["sm2_framed"] != case.framed:
                problems.append(f"sm2_framed {outcome['sm2_framed']}, want {case.framed}")
            if case.decoded and not outcome.get("decoded"):
                problems.append(f"not decoded ({outcome})")
        verdict = "; ".join(problems) if problems else "as required"
        print(f"sync_window_vectors: {scenario} {build_name}: {case.name}: {verdict}",
              flush=True)
        failures += [f"{scenario} {build_name}: {case.name}: {p}" for p in problems]
    return failures


def build(args):
    out, cfg = args
    lanes = cfg["lanes"]
    build_name = "large" if lanes == 8 else "small"
    lists = {"scenarios": [], "short": []}
    scenarios = [
        ("scenarios", "window", window_cases(cfg, SEED)),
        ("scenarios", "gap_long", gap_cases(cfg, SEED + 20, LONG_GAP, (1,),
                                            f"SM1 missed with a {LONG_GAP}-bit gap")),
        ("scenarios", "gap_short", gap_cases(cfg, SEED + 30, SHORT_GAP, (),
                                             f"{SHORT_GAP}-bit gap")),
        ("short", "preamble_short", short_cases(cfg, SEED + 40)),
    ]
    for list_name, scenario, (plan, cases) in scenarios:
        outcomes = top_vectors.write_plan_scenario(out, plan, scenario)
        problems = judge(plan, cases, outcomes, build_name, scenario)

        # The testbench still compares every clock with the model, then fails on these
        asperity_vectors.model_failures(out, plan, scenario, problems)
        lists[list_name].append(scenario)
    return build_name, lists


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    top_vectors.run_builds(out, functools.partial(build), [], "sync_window_vectors")


if __name__ == "__main__":
    main()
