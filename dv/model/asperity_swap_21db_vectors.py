#!/usr/bin/env python3
"""Vectors for an asperity at the end of a sector, then a zone swap and a clean sector."""

import functools
import multiprocessing
import pathlib
import sys

sys.path.insert(0, str(pathlib.Path(__file__).resolve().parents[1]))
from model import (asperity_vectors, eq_model, top_21db_vectors, top_vectors,  # noqa: E402
                   zone_vectors)

SEED = 9800
SCENARIO = "asperity_swap"
FROM_INDEX = 3
TO_INDEX = 4
SNR_DB = top_21db_vectors.SNR_DB
# The slow asperity, starting this many bits before the end of the sector
ASPERITY = asperity_vectors.SLOW
BITS_BEFORE_END = 900
TO_PPM = 250.0


def zones(lanes):
    """The asperity zone and a second zone with a timing offset, gain and pole code of its own."""
    first = zone_vectors.detector_on(asperity_vectors.asperity_zone(lanes))
    second = zone_vectors.detector_on(top_vectors.corner_zone(lanes))
    second.update(tim_freq=top_vectors.freq_code(TO_PPM, lanes), gain_init=136, pole_code=5,
                  pole_ta=11, ta_level=20, ta_clip_count=16, ta_release=12, ta_hold=6)
    return first, second


def check(plan, outcomes, build_name):
    """The asperity ends with the first gate, and the second read starts free and decodes."""
    records = plan.records
    first, second = plan.reads
    failures = []
    active = [t for t in range(first.gate_rise, first.gate_fall) if records[t]["ta_active"]]
    if not active:
        return [f"{build_name}: the asperity was not seen"]

    # Pole steps of one code from the gate fall to the commit, ending on the first zone's code
    fall = next(t for t in range(active[0], len(records)) if not records[t]["ctl"].gate)
    commit = plan.commits[0][0]
    if records[fall - 1]["fe_pole"] == first.zone["pole_code"]:
        failures.append(f"{build_name}: the asperity ends before the first gate falls")
    after = [t for t in range(fall + 1, commit) if records[t]["ta_active"]]
    if after:
        failures.append(f"{build_name}: ta_active high after the gate fall in clocks {after[:4]}")
    poles = asperity_vectors.pole_sequence(records, range(fall, commit))
    steps = [a - b for a, b in zip(poles, poles[1:])]
    if poles[-1] != first.zone["pole_code"] or any(step != 1 for step in steps):
        failures.append(f"{build_name}: pole codes {poles} in the gap")

    # The second gate rises with the loops free and the second zone's pole code
    rise = second.gate_rise
    if records[rise]["ta_active"] or records[rise]["fe_pole"] != second.zone["pole_code"]:
        failures.append(f"{build_name}: the second gate rises with ta_active "
                        f"{records[rise]['ta_active']} and pole code {records[rise]['fe_pole']}")
    if not outcomes[1].get("decoded"):
        failures.append(f"{build_name}: the clean sector does not decode ({outcomes[1]})")
    if outcomes[0]["reason"]:
        failures.append(f"{build_name}: the sector with the asperity closes with reason "
                        f"{outcomes[0]['reason']}")
    hold = [t for t in range(active[0], fall) if records[t]["ta_active"]
            and not records[t]["ta_erase"]]

    beats, _ = top_vectors.read_capture(plan, first)
    runs = asperity_vectors.erased_runs(top_vectors.beat_samples(beats)[1]) if beats else []
    print(f"asperity_swap_21db_vectors: {build_name}: ta_active from clock {active[0]}, "
          f"{len(hold)} clocks of unerased hold, ta_active {records[fall - 1]['ta_active']} "
          f"and pole code {records[fall - 1]['fe_pole']} in clock {fall - 1}, the last with "
          f"the gate high, pole codes {poles} to clock {commit}, "
          f"zone {TO_INDEX} gate rise in clock {rise} with pole code "
          f"{records[rise]['fe_pole']}, slot erasures "
          f"{outcomes[0].get('erasures')} in runs {runs[:6]}, first sector decoded "
          f"{outcomes[0].get('decoded')}, second sector decoded {outcomes[1].get('decoded')} "
          f"framed by SM{2 if outcomes[1]['sm2_framed'] else 1}", flush=True)
    return failures


def build(args):
    out, cfg = args
    lanes = cfg["lanes"]
    build_name = "large" if lanes == 8 else "small"
    glb = asperity_vectors.asperity_glb()
    first, second = zones(lanes)
    plan = top_vectors.Plan(cfg, first, glb, FROM_INDEX)
    layout = top_vectors.Read(cfg, first, glb, FROM_INDEX, SEED + lanes, snr_db=SNR_DB)
    start = layout.sector_bits - BITS_BEFORE_END
    print(f"asperity_swap_21db_vectors: {build_name}: {ASPERITY[0]} ranges at bit {start} of "
          f"{layout.sector_bits}, rise {ASPERITY[1]}, decay {ASPERITY[2]}, then zone "
          f"{TO_INDEX}, {SNR_DB} dB", flush=True)
    plan.read(top_vectors.Read(cfg, first, glb, FROM_INDEX, SEED + lanes, snr_db=SNR_DB,
                               asperities=[(start, *ASPERITY)]))
    plan.commit(second, glb, TO_INDEX, epoch=2)
    plan.read(top_vectors.Read(cfg, second, glb, TO_INDEX, SEED + 1 + lanes, snr_db=SNR_DB,
                               freq_ppm=TO_PPM))
    outcomes = top_vectors.write_plan_scenario(out, plan, SCENARIO)
    failures = check(plan, outcomes, build_name)
    asperity_vectors.model_failures(out, plan, SCENARIO, failures)
    top_vectors.write_list(out, build_name, [SCENARIO])
    return build_name, failures


def main():
    out = pathlib.Path(sys.argv[1]).resolve()
    out.mkdir(parents=True, exist_ok=True)
    with multiprocessing.Pool(2) as pool:
        for build_name, failures in pool.imap_unordered(
                functools.partial(build), [(out, eq_model.LARGE), (out, eq_model.SMALL)]):
            for failure in failures:
                print(f"asperity_swap_21db_vectors: FAILED {failure}", flush=True)
            print(f"asperity_swap_21db_vectors: {build_name}: {len(failures)} checks failed "
                  f"in the model", flush=True)
    print(f"asperity_swap_21db_vectors: wrote {out}")


if __name__ == "__main__":
    main()
